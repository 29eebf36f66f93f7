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


    def chain(names, shifts):
        out = []
        for n, s in zip(names, shifts):
            h = np.array(results[n]["taps_quantized"])
            out.append((h, results[n]["fs_mhz"], s))
        return out

    # Cascade neighbour rejection on the data p20 legs, by peak gain.
    cascade = {"data_p20": {}}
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
