#!/usr/bin/env python3
"""Design, quantize and check the channelizer half-band filters.

Writes rtl/include/gdf_chz_coef.vh and dv/tests/cases/chz_coef.json.
Run from the repository root: python3 scripts/gen_chz_coef.py
"""

import json
import os
import sys

import numpy as np
from scipy import signal

COEF_W = 18
COEF_FRAC = 17
LEG_MAX = 32767

# name, input rate (MHz), pass edge (MHz), side pairs K, stopband target (dB), gain
STAGES = [
    ("A", 320.0, 79.06, 112, 45.0, 1),
    ("B", 160.0, 39.06, 56, 45.0, 2),
    ("C", 80.0, 19.06, 29, 45.0, 2),
    ("D", 40.0, 9.53, 29, 45.0, 2),
    ("MA", 320.0, 77.5, 20, 28.0, 1),
]

# Measurement levels B', C' and D' are minimum-phase.
# name, input rate (MHz), pass edge (MHz), stop edge (MHz), taps, stopband weight, gain
MEAS_FIR = [
    ("MB", 160.0, 37.5, 42.0, 60, 2.0, 2),
    ("MC", 80.0, 17.5, 22.0, 32, 2.0, 2),
    ("MD", 40.0, 7.5, 10.3, 26, 1.2, 2),
]

# Targets of the measurement legs, power ratios in dB
MEAS_NEIGHBOUR_DB = 35.0
LSTF_HALF = 7.5
OCCUPIED_HALF = 9.53
MEAS_SPACING = {"MA": 1, "MB": 2, "MC": 4, "MD": 8}
# pipeline and centre-tap cycles of the shipped A' that a minimum-phase A' would not have
GDF_A_PRIME_SAVED = 47 - 8

# Leg power readings: tone sets and a filled subchannel, offsets in MHz from the leg centre
READING_SETS = [
    ("L-STF", np.array([1.25 * i for i in range(-6, 7) if i])),
    ("HE-STF", np.array([1.25 * i for i in range(-7, 8) if i])),
    ("legacy", np.array([0.3125 * i for i in range(-26, 27) if i])),
    ("occupied", np.linspace(-OCCUPIED_HALF, OCCUPIED_HALF, 1001)),
]


def design_halfband(k, f_pass, f_s):
    """Equiripple half-band of 4k-1 taps, centre tap 1/2, unit passband gain."""
    g = signal.remez(2 * k, [0.0, 2.0 * f_pass / f_s], [1.0], fs=1.0)
    h = np.zeros(4 * k - 1)
    h[0::2] = g / 2.0
    h[2 * k - 1] = 0.5
    return h


def side_coefs(h):
    """Coefficient of the pair at distance 2i+1 from the centre, i = 0..K-1."""
    centre = (len(h) - 1) // 2
    return np.array([h[centre + 2 * i + 1] for i in range((len(h) + 1) // 4)])


def expand(side):
    k = len(side)
    h = np.zeros(4 * k - 1)
    centre = 2 * k - 1
    h[centre] = 0.5
    for i, c in enumerate(side):
        h[centre + 2 * i + 1] = c
        h[centre - 2 * i - 1] = c
    return h


def response(h, freqs, f_s):
    _, resp = signal.freqz(h, worN=2.0 * np.pi * np.asarray(freqs) / f_s)
    return np.abs(resp)


def stage_figures(h, f_s, f_pass):
    f_stop = f_s / 2.0 - f_pass
    pass_mag = response(h, np.linspace(0.0, f_pass, 2000), f_s)
    stop_mag = response(h, np.linspace(f_stop, f_s / 2.0, 2000), f_s)
    return {
        "pass_ripple_db": float(20 * np.log10(pass_mag.max() / pass_mag.min())),
        "stop_atten_db": float(-20 * np.log10(stop_mag.max())),
        "rejection_db": float(20 * np.log10(pass_mag.min() / stop_mag.max())),
    }


def cascade_gain(stages, freqs):
    """|G(f)| of a chain of (h, fs, shift) stages, shift applied ahead of the stage."""
    gain = np.ones(len(freqs))
    offset = 0.0
    for h, f_s, shift in stages:
        offset += shift
        f = np.mod(np.asarray(freqs) + offset + f_s / 2.0, f_s) - f_s / 2.0
        gain *= response(h, f, f_s)
    return gain


def neighbour_rejection(stages, centre, half_band):
    own = np.linspace(centre - half_band, centre + half_band, 301)
    g_own = cascade_gain(stages, own).min()
    worst = 0.0
    for side in (-20.0, 20.0):
        other = own + side
        other = other[np.abs(other) < 160.0]
        if other.size:
            worst = max(worst, cascade_gain(stages, other).max())
    return float(20 * np.log10(g_own / worst))


def data_shifts(bw, primary):
    """Rotations ahead of B, C and D (p20 path) in MHz for width bw and primary p."""
    s_b = (40.0 if primary < 4 else -40.0) if bw == 160 else 0.0
    s_c = (20.0 if (primary >> 1) & 1 == 0 else -20.0) if bw >= 80 else 0.0
    s_d = (10.0 if primary & 1 == 0 else -10.0) if bw >= 40 else 0.0
    return s_b, s_c, s_d


def meas_shifts(bw, leg):
    s_b = (40.0 if leg < 4 else -40.0) if bw == 160 else 0.0
    s_c = (20.0 if (leg >> 1) & 1 == 0 else -20.0) if bw >= 80 else 0.0
    s_d = (10.0 if leg & 1 == 0 else -10.0) if bw >= 40 else 0.0
    return s_b, s_c, s_d


def design_min_phase(n, f_pass, f_stop, f_s, weight):
    """Equiripple lowpass of n taps with its zeros outside the unit circle mirrored inside, unit DC gain."""
    h = signal.remez(n, [0.0, f_pass, f_stop, f_s / 2.0], [1.0, 0.0], weight=[1.0, weight], fs=f_s)
    zeros = np.roots(h)
    zeros = np.where(np.abs(zeros) > 1.0, 1.0 / np.conj(zeros), zeros)
    h = np.real(np.poly(zeros))
    return h / np.sum(h)


def fir_figures(h, f_s, f_pass, f_stop, spacing):
    pass_mag = response(h, np.linspace(0.0, f_pass, 2000), f_s)
    stop_mag = response(h, np.linspace(f_stop, f_s / 2.0, 2000), f_s)
    w = 2.0 * np.pi * np.linspace(0.0, f_pass, 400) / f_s
    _, resp = signal.freqz(h, worN=w)
    delay = -np.gradient(np.unwrap(np.angle(resp)), w)
    return {
        "pass_ripple_db": float(20 * np.log10(pass_mag.max() / pass_mag.min())),
        "stop_atten_db": float(-20 * np.log10(stop_mag.max())),
        "rejection_db": float(20 * np.log10(pass_mag.min() / stop_mag.max())),
        "edge_group_delay_cycles": float(delay.max() * spacing),
    }


# MEASUREMENT LEG CASCADE
def meas_leg_taps(stages, width, leg):
    """Complex taps at 320 Msps of one leg, shifted so that the leg centre is at DC."""
    freq = -width / 2.0 + 10.0
    freq += 20.0 * leg
    taps = np.array([1.0 + 0j])
    for (h, spacing), shift in zip(stages, (0.0,) + meas_shifts(width, leg)):
        freq += shift
        n = np.arange(len(h)) * spacing
        up = np.zeros((len(h) - 1) * spacing + 1, dtype=complex)
        up[::spacing] = h * np.exp(-2j * np.pi * freq * n / 320.0)
        taps = np.convolve(taps, up)
    return taps


def meas_leg_figures(taps, width, leg):
    """Rejections by power, group delay and step settling of one leg."""
    grid = np.linspace(-160.0, 160.0, 32000, endpoint=False)
    _, resp = signal.freqz(taps, worN=2.0 * np.pi * grid / 320.0)
    power = np.abs(resp) ** 2
    centre = -width / 2.0 + 10.0 + 20.0 * leg

    def band(offset, half):
        d = np.mod(grid - offset + 160.0, 320.0) - 160.0
        return np.mean(power[np.abs(d) <= half])

    own = band(0.0, LSTF_HALF)
    adjacent = inside = outside = 1e9
    for j in range(-8, 8):
        if j == 0:
            continue
        rej = float(10 * np.log10(own / band(20.0 * j, OCCUPIED_HALF)))
        where = np.mod(centre + 20.0 * j + 160.0, 320.0) - 160.0
        if abs(j) == 1:
            adjacent = min(adjacent, rej)
        if abs(where) < width / 2.0:
            inside = min(inside, rej)
        elif abs(j) != 1:
            outside = min(outside, rej)

    f = np.linspace(-LSTF_HALF, LSTF_HALF, 301)
    w = 2.0 * np.pi * f / 320.0
    _, resp = signal.freqz(taps, worN=w)
    delay = -np.gradient(np.unwrap(np.angle(resp)), w)

    # last tap index at which the rest of the response is above -20 dB of a tone, any L-STF tone
    settle = 0
    k = np.arange(len(taps))
    for tone in np.arange(-LSTF_HALF, LSTF_HALF + 1e-9, 0.25):
        terms = taps * np.exp(-2j * np.pi * tone * k / 320.0)
        tail = np.abs(np.cumsum(terms[::-1])[::-1]) / abs(terms.sum())
        late = np.nonzero(tail > 0.1)[0]
        settle = max(settle, int(late.max()) + 1 if late.size else 0)

    return {
        "adjacent_db": adjacent,
        "in_channel_db": inside,
        "out_of_channel_db": outside,
        "group_delay_max_cycles": float(delay.max()),
        "group_delay_centre_cycles": float(delay[len(f) // 2]),
        "settle_cycles": settle,
        "readings_db": leg_readings(taps),
    }


def leg_readings(taps):
    """Leg power gain in dB for each reading set, levels at unit gain (the 8 x of the leg scale left out)."""
    out = {}
    for name, freqs in READING_SETS:
        _, resp = signal.freqz(taps, worN=2.0 * np.pi * freqs / 320.0)
        out[name] = float(10 * np.log10(np.mean(np.abs(resp) ** 2)))
    return out


def search_a_prime(meas):
    """Out-of-channel rejection of the 160 MHz legs and delay change for other A' designs."""
    def figures(h):
        levels = [(np.round(h * 2**COEF_FRAC) / 2**COEF_FRAC, 1)] + meas[1:]
        figs = [meas_leg_figures(meas_leg_taps(levels, 160, leg), 160, leg) for leg in range(4)]
        return min(f["out_of_channel_db"] for f in figs), max(f["group_delay_max_cycles"] for f in figs)

    _, base_delay = figures(meas[0][0])
    print("A' search, 160 MHz legs: out-of-channel rejection dB, delay change cycles")
    for k in (20, 24, 28, 32, 36, 40):
        rej, delay = figures(design_halfband(k, 77.5, 320.0))
        print("  half-band K=%2d        %6.2f  %+6.1f" % (k, rej, delay - base_delay))
    # A minimum-phase A' drops the 39-cycle centre tap and the half-band slots, leaving 8 cycles.
    for n in (64, 96, 112, 128, 144):
        lin = signal.remez(2 * n - 1, [0.0, 77.5, 82.0, 160.0], [1.0, 0.0], weight=[1.0, 8.0], fs=320.0)
        h = signal.minimum_phase(lin, method="homomorphic", n_fft=2**16)
        rej, delay = figures(h / np.sum(h))
        print("  minimum phase N=%3d   %6.2f  %+6.1f" % (n, rej, delay - base_delay - GDF_A_PRIME_SAVED))


def pack(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (int(v) & ((1 << width) - 1)) << (i * width)
    return word


def main():
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    results = {}
    failed = False
    print("stage  taps  K  ripple_dB  stop_dB  rejection_dB  (quantized, double)")
    for name, f_s, f_pass, k, target, gain in STAGES:
        h = design_halfband(k, f_pass, f_s)
        side = side_coefs(h)
        side_q = np.round(side * 2**COEF_FRAC).astype(np.int64)
        assert np.all(np.abs(side_q) < 2 ** (COEF_W - 1))
        h_q = expand(side_q / 2**COEF_FRAC)
        fig_q = stage_figures(h_q, f_s, f_pass)
        fig_d = stage_figures(h, f_s, f_pass)
        ok = fig_q["rejection_db"] >= target
        failed |= not ok
        print(
            "%-5s %5d %3d  %8.4f  %7.2f  %7.2f  %7.2f  %s"
            % (name, len(h), k, fig_q["pass_ripple_db"], fig_q["stop_atten_db"],
               fig_q["rejection_db"], fig_d["rejection_db"], "ok" if ok else "FAIL")
        )
        results[name] = {
            "kind": "halfband",
            "fs_mhz": f_s,
            "pass_edge_mhz": f_pass,
            "stop_edge_mhz": f_s / 2.0 - f_pass,
            "pairs": k,
            "taps": len(h),
            "gain": gain,
            "out_shift": COEF_FRAC if gain == 1 else COEF_FRAC - 1,
            "side_int": [int(v) for v in side_q],
            "centre_int": 2 ** (COEF_FRAC - 1),
            "taps_double": [float(v) for v in h],
            "taps_quantized": [float(v) for v in h_q],
            "figures_quantized": fig_q,
            "figures_double": fig_d,
            "target_db": target,
        }


    print("stage  taps  ripple_dB  stop_dB  rejection_dB  edge_delay  (quantized, double)")
    for name, f_s, f_pass, f_stop, n, weight, gain in MEAS_FIR:
        h = design_min_phase(n, f_pass, f_stop, f_s, weight)
        taps_q = np.round(h * 2**COEF_FRAC).astype(np.int64)
        assert np.all(np.abs(taps_q) < 2 ** (COEF_W - 1))
        h_q = taps_q / 2**COEF_FRAC
        fig_q = fir_figures(h_q, f_s, f_pass, f_stop, MEAS_SPACING[name])
        fig_d = fir_figures(h, f_s, f_pass, f_stop, MEAS_SPACING[name])
        print(
            "%-5s %5d  %8.4f  %7.2f  %7.2f  %7.2f  %7.2f"
            % (name, n, fig_q["pass_ripple_db"], fig_q["stop_atten_db"], fig_q["rejection_db"],
               fig_q["edge_group_delay_cycles"], fig_d["rejection_db"])
        )
        results[name] = {
            "kind": "fir",
            "fs_mhz": f_s,
            "pass_edge_mhz": f_pass,
            "stop_edge_mhz": f_stop,
            "taps": n,
            "gain": gain,
            "out_shift": COEF_FRAC - 1,
            "taps_int": [int(v) for v in taps_q],
            "taps_double": [float(v) for v in h],
            "taps_quantized": [float(v) for v in h_q],
            "figures_quantized": fig_q,
            "figures_double": fig_d,
        }

    def chain(names, shifts):
        out = []
        for n, s in zip(names, shifts):
            h = np.array(results[n]["taps_quantized"])
            out.append((h, results[n]["fs_mhz"], s))
        return out

    # Cascade neighbour rejection on the data p20 legs, by peak gain.
    cascade = {"data_p20": {}, "meas": {}}
    print("cascade neighbour rejection of the data p20 legs (quantized), worst over primaries:")
    for bw in (20, 40, 80, 160):
        worst_d = 1e9
        for p in range(bw // 20):
            centre = -bw / 2.0 + 10.0 + 20.0 * p
            s_b, s_c, s_d = data_shifts(bw, p)
            rej = neighbour_rejection(
                chain("ABCD", (0.0, s_b, s_c, s_d)), centre, 9.53)
            worst_d = min(worst_d, rej)
        cascade["data_p20"][str(bw)] = worst_d
        ok = worst_d >= 45.0
        failed |= not ok
        print("  W=%3d  data p20 %6.2f dB  %s" % (bw, worst_d, "ok" if ok else "FAIL"))

    # Measurement legs by power: L-STF band of the leg against a 20 MHz neighbour of equal power.
    meas = [(np.array(results[n]["taps_quantized"]), MEAS_SPACING[n]) for n in ("MA", "MB", "MC", "MD")]
    print("measurement legs (quantized): rejection dB (adjacent, in-channel, out-of-channel),"
          " group delay cycles (max, centre), settle cycles")
    for bw in (20, 40, 80, 160):
        figs = [meas_leg_figures(meas_leg_taps(meas, bw, leg), bw, leg) for leg in range(bw // 20)]
        worst = {
            "adjacent_db": min(f["adjacent_db"] for f in figs),
            "in_channel_db": min(f["in_channel_db"] for f in figs),
            "out_of_channel_db": min(f["out_of_channel_db"] for f in figs),
            "group_delay_max_cycles": max(f["group_delay_max_cycles"] for f in figs),
            "group_delay_centre_cycles": max(f["group_delay_centre_cycles"] for f in figs),
            "settle_cycles": max(f["settle_cycles"] for f in figs),
        }
        for name, _ in READING_SETS:
            worst["reading_%s_db" % name] = [min(f["readings_db"][name] for f in figs),
                                             max(f["readings_db"][name] for f in figs)]
        cascade["meas"][str(bw)] = worst
        ok = worst["adjacent_db"] >= MEAS_NEIGHBOUR_DB and worst["in_channel_db"] >= MEAS_NEIGHBOUR_DB
        failed |= not ok
        if worst["in_channel_db"] > 999.0:
            worst["in_channel_db"] = None
        print("  W=%3d  %6.2f %6s %6.2f   %6.1f %6.1f   %4d  %s"
              % (bw, worst["adjacent_db"],
                 "none" if worst["in_channel_db"] is None else "%.2f" % worst["in_channel_db"],
                 worst["out_of_channel_db"],
                 worst["group_delay_max_cycles"], worst["group_delay_centre_cycles"], worst["settle_cycles"],
                 "ok" if ok else "FAIL"))
        print("         power gain against 8 x, dB: " + ", ".join(
            "%s %+.2f to %+.2f" % (name, *worst["reading_%s_db" % name]) for name, _ in READING_SETS))

    if "--search-a" in sys.argv:
        search_a_prime(meas)

    with open(os.path.join(root, "rtl/include/gdf_chz_coef.vh"), "w") as vh:
        vh.write("// Generated by scripts/gen_chz_coef.py, do not edit.\n")
        vh.write("// Half-band side coefficients, pair i at bits [%d*i+%d:%d*i], "
                 "padded with zeros to 2K entries.\n" % (COEF_W, COEF_W - 1, COEF_W))
        vh.write("localparam integer GDF_CHZ_COEF_W = %d;\n" % COEF_W)
        vh.write("localparam integer GDF_CHZ_COEF_FRAC = %d;\n" % COEF_FRAC)
        for name, *_ in STAGES:
            r = results[name]
            k = r["pairs"]
            bits = 2 * k * COEF_W
            vh.write("localparam integer GDF_CHZ_%s_K = %d;\n" % (name, k))
            vh.write("localparam [%d:0] GDF_CHZ_%s_COEF = %d'h%0*x;\n"
                     % (bits - 1, name, bits, (bits + 3) // 4,
                        pack(r["side_int"], COEF_W)))
        vh.write("// Minimum-phase taps, tap k (k = 0 on the newest sample) at bits [%d*k+%d:%d*k].\n"
                 % (COEF_W, COEF_W - 1, COEF_W))
        for name, *_ in MEAS_FIR:
            r = results[name]
            bits = r["taps"] * COEF_W
            vh.write("localparam integer GDF_CHZ_%s_N = %d;\n" % (name, r["taps"]))
            vh.write("localparam [%d:0] GDF_CHZ_%s_COEF = %d'h%0*x;\n"
                     % (bits - 1, name, bits, (bits + 3) // 4, pack(r["taps_int"], COEF_W)))

    doc = {
        "generator": "scripts/gen_chz_coef.py",
        "coef_width": COEF_W,
        "coef_frac": COEF_FRAC,
        "leg_saturation": LEG_MAX,
        "stages": results,
        "cascade_rejection_db": cascade,
    }
    os.makedirs(os.path.join(root, "dv/tests/cases"), exist_ok=True)
    with open(os.path.join(root, "dv/tests/cases/chz_coef.json"), "w") as js:
        json.dump(doc, js, indent=1)
        js.write("\n")

    if failed:
        print("FAIL: a quantized response misses its target")
        return 1
    print("all targets met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
