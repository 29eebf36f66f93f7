#!/usr/bin/env python3
"""Design, quantize and check the measurement filter bank.

Writes rtl/include/gdf_chz_meas_coef.vh and dv/tests/cases/meas_coef.json.
Run from the repository root: python3 scripts/gen_meas_coef.py
"""

import json
import os
import sys

import numpy as np
from scipy import signal

FS = 320.0
BRANCHES = 16
TAPS = 192
PER_BRANCH = TAPS // BRANCHES
PASS_EDGE = 7.5
STOP_EDGE = 10.47
STOP_WEIGHT = 4.0
COEF_W = 11
COEF_SCALE_LOG2 = 14

# rotation and twiddle tables
ROT_W = 13
ROT_FRAC = 11
TWIDDLE_W = 12
TWIDDLE_FRAC = 10

# word widths
SAMPLE_W = 12
ROTATED_W = 13
BRANCH_SHIFT = 8
OUT_SHIFT = 3
LEG_MAX = 32767

# targets (dB)
REJECTION_DB = 35.0
OCCUPIED_HALF = 9.53
LSTF_HALF = 7.5

READING_SETS = [
    ("L-STF", np.array([1.25 * i for i in range(-6, 7) if i])),
    ("HE-STF", np.array([1.25 * i for i in range(-7, 8) if i])),
    ("legacy", np.array([0.3125 * i for i in range(-26, 27) if i])),
    ("occupied", np.linspace(-OCCUPIED_HALF, OCCUPIED_HALF, 1001)),
]


def response(h, freqs):
    n = np.arange(len(h))
    return np.abs(np.exp(-2j * np.pi * np.outer(freqs, n) / FS) @ h)


def design():
    h = signal.remez(TAPS, [0.0, PASS_EDGE, STOP_EDGE, FS / 2], [1.0, 0.0],
                     weight=[1.0, STOP_WEIGHT], fs=FS)
    # Unit gain over the legacy OFDM tones, where the power units read a leg as gain 8.
    legacy = dict(READING_SETS)["legacy"]
    h = h / np.sqrt(np.mean(response(h, legacy)**2))
    coef = np.round(h * 2**COEF_SCALE_LOG2).astype(np.int64)
    limit = 2**(COEF_W - 1) - 1
    if np.abs(coef).max() > limit:
        sys.exit("coefficient exceeds %d bits" % COEF_W)
    return h, coef


def rotation_table():
    n = np.arange(32)
    cos = np.round(np.cos(np.pi * n / 16) * 2**ROT_FRAC).astype(np.int64)
    sin = np.round(np.sin(np.pi * n / 16) * 2**ROT_FRAC).astype(np.int64)
    return cos, sin


def twiddle_table():
    e = np.arange(16)
    cos = np.round(np.cos(2 * np.pi * e / 16) * 2**TWIDDLE_FRAC).astype(np.int64)
    sin = np.round(np.sin(2 * np.pi * e / 16) * 2**TWIDDLE_FRAC).astype(np.int64)
    return cos, sin


def figures(coef):
    hq = coef / 2.0**COEF_SCALE_LOG2
    f = np.linspace(0.0, FS / 2, 16001)
    mag = response(hq, f)
    passband = mag[f <= PASS_EDGE]
    stop = mag[f >= STOP_EDGE].max()
    # Rejection as the interface specification defines it: own L-STF band against a filled 20 MHz slot
    inside = np.linspace(-LSTF_HALF, LSTF_HALF, 2001)
    p_inside = np.mean(response(hq, inside)**2)
    # A 20 MHz neighbour filling its occupied band, and the worst 20 MHz slot anywhere beyond it
    worst = 0.0
    for centre in np.arange(20.0, 160.0 + 1e-9, 2.5):
        band = np.linspace(centre - OCCUPIED_HALF, centre + OCCUPIED_HALF, 801)
        worst = max(worst, np.mean(response(hq, band)**2))
    adjacent = np.linspace(20.0 - OCCUPIED_HALF, 20.0 + OCCUPIED_HALF, 2001)
    readings = {}
    for name, tones in READING_SETS:
        readings[name] = 10 * np.log10(np.mean(response(hq, tones)**2))
    return {
        "ripple_db": float(20 * np.log10(passband.max() / passband.min())),
        "stopband_db": float(-20 * np.log10(stop)),
        "adjacent_db": float(10 * np.log10(p_inside / np.mean(response(hq, adjacent)**2))),
        "worst_slot_db": float(10 * np.log10(p_inside / worst)),
        "readings_db": {k: float(v) for k, v in readings.items()},
    }


def branch_bound(coef):
    """Largest branch sum magnitude of one rail, in rotated-sample LSBs times coefficient units."""
    rot_max = 2**(ROTATED_W - 1) - 1
    worst = 0
    for b in range(BRANCHES):
        worst = max(worst, int(np.abs(coef[b::BRANCHES]).sum()) * rot_max * 2)
    return worst


def check_bins(coef):
    """A tone at each subchannel centre must land in its own bin, arithmetic as in the notes."""
    rc, rs = rotation_table()
    tc, ts = twiddle_table()
    n_samples = TAPS + 16 * 8
    errors = []
    for width, offset in ((20, 0), (40, 1), (80, 2), (160, 4)):
        for leg in range(8):
            d = (leg - offset) % 8
            centre = 20.0 * (d if d < 4 else d - 8) + (10.0 if width != 20 else 0.0)
            t = np.arange(n_samples)
            x = 1000 * np.exp(2j * np.pi * centre * t / FS)
            xi = np.round(x.real).astype(np.int64)
            xq = np.round(x.imag).astype(np.int64)
            legs = bank(xi, xq, t, coef, width, rc, rs, tc, ts, n_samples - 16)
            power = np.abs(legs)**2
            if np.argmax(power) != leg or abs(abs(legs[leg]) / 8000.0 - 1.0) > 0.1:
                errors.append((width, leg, np.argmax(power), abs(legs[leg])))
    return errors


def bank(xi, xq, t, coef, width, rc, rs, tc, ts, tau):
    """Integer model of one beat at timestamp tau (used only for the bin check here)."""
    idx = (t % 32) if width != 20 else np.zeros_like(t)
    c = rc[idx]
    s = rs[idx]
    half = 1 << (ROT_FRAC - 1)
    ri = (xi * c + xq * s + half) >> ROT_FRAC
    rq = (xq * c - xi * s + half) >> ROT_FRAC
    v = np.zeros(BRANCHES, dtype=complex)
    for b in range(BRANCHES):
        acc_i = 0
        acc_q = 0
        for j in range(PER_BRANCH):
            k = tau - 16 * j - b
            acc_i += int(coef[16 * j + b]) * int(ri[k])
            acc_q += int(coef[16 * j + b]) * int(rq[k])
        bh = 1 << (BRANCH_SHIFT - 1)
        v[b] = ((acc_i + bh) >> BRANCH_SHIFT) + 1j * ((acc_q + bh) >> BRANCH_SHIFT)
    z = np.zeros((4, 4), dtype=complex)
    for n3 in range(4):
        for kp in range(4):
            u = sum(v[4 * n + n3] * (1j**(n * kp)) for n in range(4))
            e = n3 * kp
            ui, uq = int(u.real), int(u.imag)
            th = 1 << (TWIDDLE_FRAC - 1)
            zi = (ui * int(tc[e]) - uq * int(ts[e]) + th) >> TWIDDLE_FRAC
            zq = (ui * int(ts[e]) + uq * int(tc[e]) + th) >> TWIDDLE_FRAC
            z[n3][kp] = zi + 1j * zq
    offset = {20: 0, 40: 1, 80: 2, 160: 4}[width]
    legs = np.zeros(8, dtype=complex)
    for leg in range(8):
        d = (leg - offset) % 8
        k = d if d < 4 else d + 8
        kp, k3 = k % 4, k // 4
        y = sum(z[n3][kp] * (1j**(n3 * k3)) for n3 in range(4))
        oh = 1 << (OUT_SHIFT - 1)
        yi = min(max((int(y.real) + oh) >> OUT_SHIFT, -LEG_MAX), LEG_MAX)
        yq = min(max((int(y.imag) + oh) >> OUT_SHIFT, -LEG_MAX), LEG_MAX)
        legs[leg] = yi + 1j * yq
    return legs


def pack(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (int(v) & ((1 << width) - 1)) << (width * i)
    return word


def main():
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    h, coef = design()
    fig = figures(coef)
    rc, rs = rotation_table()
    tc, ts = twiddle_table()
    bound = branch_bound(coef)
    branch_max = (bound + (1 << (BRANCH_SHIFT - 1))) >> BRANCH_SHIFT

    print("prototype: %d taps, %d-bit coefficients, sum %d" % (TAPS, COEF_W, coef.sum()))
    print("ripple %.3f dB p-p, stopband %.2f dB" % (fig["ripple_db"], fig["stopband_db"]))
    print("rejection of the adjacent subchannel %.2f dB, of the worst 20 MHz slot beyond the leg %.2f dB"
          % (fig["adjacent_db"], fig["worst_slot_db"]))
    for name, value in fig["readings_db"].items():
        print("reading %-8s %+.3f dB" % (name, value))
    print("branch sum bound %d, after the shift %d (%d bits signed)"
          % (bound, branch_max, int(branch_max).bit_length() + 1))

    errors = check_bins(coef)
    failed = False
    for e in errors:
        print("bin check failed: width %d leg %d peak in %d, magnitude %.1f" % e)
        failed = True
    if fig["stopband_db"] < REJECTION_DB or fig["worst_slot_db"] < REJECTION_DB:
        print("rejection target missed")
        failed = True

    with open(os.path.join(root, "rtl/include/gdf_chz_meas_coef.vh"), "w") as vh:
        vh.write("// Generated by scripts/gen_meas_coef.py, do not edit.\n")
        vh.write("// Included inside module bodies, so it carries no include guard.\n\n")
        vh.write("// PROTOTYPE, tap n at bits [%d*n+%d:%d*n]\n" % (COEF_W, COEF_W - 1, COEF_W))
        vh.write("localparam integer GDF_MEAS_TAPS = %d;\n" % TAPS)
        vh.write("localparam integer GDF_MEAS_BRANCHES = %d;\n" % BRANCHES)
        vh.write("localparam integer GDF_MEAS_BRANCH_TAPS = %d;\n" % PER_BRANCH)
        vh.write("localparam integer GDF_MEAS_COEF_W = %d;\n" % COEF_W)
        vh.write("localparam [%d:0] GDF_MEAS_COEF = %d'h%0*x;\n\n"
                 % (TAPS * COEF_W - 1, TAPS * COEF_W, (TAPS * COEF_W + 3) // 4, pack(coef, COEF_W)))
        vh.write("// HALF-SUBCHANNEL ROTATION, entry n at bits [%d*n+%d:%d*n]\n" % (ROT_W, ROT_W - 1, ROT_W))
        vh.write("localparam integer GDF_MEAS_ROT_W = %d;\n" % ROT_W)
        vh.write("localparam integer GDF_MEAS_ROT_FRAC = %d;\n" % ROT_FRAC)
        vh.write("localparam [%d:0] GDF_MEAS_ROT_COS = %d'h%0*x;\n"
                 % (32 * ROT_W - 1, 32 * ROT_W, (32 * ROT_W + 3) // 4, pack(rc, ROT_W)))
        vh.write("localparam [%d:0] GDF_MEAS_ROT_SIN = %d'h%0*x;\n\n"
                 % (32 * ROT_W - 1, 32 * ROT_W, (32 * ROT_W + 3) // 4, pack(rs, ROT_W)))
        vh.write("// DFT TWIDDLES, entry e at bits [%d*e+%d:%d*e]\n" % (TWIDDLE_W, TWIDDLE_W - 1, TWIDDLE_W))
        vh.write("localparam integer GDF_MEAS_TWIDDLE_W = %d;\n" % TWIDDLE_W)
        vh.write("localparam integer GDF_MEAS_TWIDDLE_FRAC = %d;\n" % TWIDDLE_FRAC)
        vh.write("localparam [%d:0] GDF_MEAS_TWIDDLE_COS = %d'h%0*x;\n"
                 % (16 * TWIDDLE_W - 1, 16 * TWIDDLE_W, (16 * TWIDDLE_W + 3) // 4, pack(tc, TWIDDLE_W)))
        vh.write("localparam [%d:0] GDF_MEAS_TWIDDLE_SIN = %d'h%0*x;\n\n"
                 % (16 * TWIDDLE_W - 1, 16 * TWIDDLE_W, (16 * TWIDDLE_W + 3) // 4, pack(ts, TWIDDLE_W)))
        vh.write("// WORD WIDTHS AND SHIFTS\n")
        vh.write("localparam integer GDF_MEAS_ROTATED_W = %d;\n" % ROTATED_W)
        vh.write("localparam integer GDF_MEAS_BRANCH_SHIFT = %d;\n" % BRANCH_SHIFT)
        vh.write("localparam integer GDF_MEAS_OUT_SHIFT = %d;\n" % OUT_SHIFT)

    doc = {
        "taps": TAPS,
        "branches": BRANCHES,
        "coef_w": COEF_W,
        "coef_scale_log2": COEF_SCALE_LOG2,
        "pass_edge_mhz": PASS_EDGE,
        "stop_edge_mhz": STOP_EDGE,
        "coef": [int(c) for c in coef],
        "taps_double": [float(v) for v in h],
        "rot_frac": ROT_FRAC,
        "rot_cos": [int(v) for v in rc],
        "rot_sin": [int(v) for v in rs],
        "twiddle_frac": TWIDDLE_FRAC,
        "twiddle_cos": [int(v) for v in tc],
        "twiddle_sin": [int(v) for v in ts],
        "branch_shift": BRANCH_SHIFT,
        "out_shift": OUT_SHIFT,
        "leg_saturation": LEG_MAX,
        "figures": fig,
    }
    with open(os.path.join(root, "dv/tests/cases/meas_coef.json"), "w") as js:
        json.dump(doc, js, indent=1)
        js.write("\n")

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
