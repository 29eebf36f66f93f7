#!/usr/bin/env python3
"""Span of measurement-leg samples disturbed by a gain step at the ADC.

Reads the quantized measurement-tree taps from dv/tests/cases/chz_coef.json and
prints the output centre of the legs (GDF_MEAS_LAT in rtl/include/gdf_defs.vh) and
the offsets used by the detector settle mask in rtl/include/gdf_det_defs.vh.
Run from the repository root: python3 scripts/meas_step_span.py
"""

import json
import sys

import numpy as np

COEF_JSON = "dv/tests/cases/chz_coef.json"
STAMP_LAT = 81  # GDF_ADC_LAT + GDF_MEAS_TREE_LAT, ADC port to the leg output of the beat timestamp
BEAT = 16  # cycles between leg beats
LIMIT_DB = -20.0
STF_EDGE_MHZ = 7.5
STAGES = ["MA", "MB", "MC", "MD"]
SPACING = [1, 2, 4, 8]  # input sample spacing of each stage, cycles at 320 MHz


def upsample(h, factor):
    out = np.zeros((len(h) - 1) * factor + 1, dtype=complex)
    out[::factor] = h
    return out


def leg_offsets(width, leg):
    """Centre of leg `leg` at the input of every stage, MHz, for a channel of `width` MHz."""
    centre = -width / 2.0 + 10.0 + 20.0 * leg
    # rotations ahead of B', C' and D' (see the tree notes), r * rate / 4
    if width == 20:
        return [centre] * 4
    shifts = []
    rot_b = (+1 if leg // 4 == 0 else -1) if width == 160 else 0
    rot_c = (+1 if (leg // 2) % 2 == 0 else -1) if width >= 80 else 0
    rot_d = +1 if leg % 2 == 0 else -1
    freq = centre
    shifts.append(freq)
    freq += rot_b * 40.0
    shifts.append(freq)
    freq += rot_c * 20.0
    shifts.append(freq)
    freq += rot_d * 10.0
    shifts.append(freq)
    if abs(freq) > 1e-9:
        raise ValueError(f"leg {leg} at {width} MHz does not reach DC")
    return shifts


def composite(taps, kinds, offsets):
    """Baseband equivalent impulse response of one leg at 320 Msps, and the tap of the beat timestamp.

    A half-band stage is stamped at its centre tap and a minimum-phase stage at its newest input.
    """
    h = np.array([1.0 + 0j])
    origin = 0
    for name, space, freq in zip(STAGES, SPACING, offsets):
        stage = np.array(taps[name], dtype=float)
        if kinds[name] == "halfband":
            origin += (len(stage) - 1) // 2 * space
        n = np.arange(len(stage)) * space
        # the stage sees the leg centred at freq, so its baseband taps are modulated
        mod = stage * np.exp(-2j * np.pi * freq * n / 320.0)
        h = np.convolve(h, upsample(mod, space))
    return h, origin


def step_errors(h, centre, freqs):
    """Error of a gain step relative to the step, worst case over tones, per output offset.

    Offset d is the beat timestamp minus the first ADC sample at the new gain, and tap
    `centre` of h is the sample at the beat timestamp.
    Returns d, error against the old gain, error against the new gain.
    """
    k = np.arange(len(h))
    offsets = np.arange(-centre - 2, len(h) - centre + 3)
    err_old = np.zeros(len(offsets))
    err_new = np.zeros(len(offsets))
    for f in freqs:
        terms = h * np.exp(-2j * np.pi * f * k / 320.0)
        total = abs(terms.sum())
        cum = np.concatenate([[0.0], np.cumsum(terms)])
        for i, d in enumerate(offsets):
            # beat at timestamp c = T + d uses x[c + centre - k], new gain for k <= d + centre
            split = min(max(d + centre + 1, 0), len(h))
            new_part = abs(cum[split]) / total
            old_part = abs(cum[-1] - cum[split]) / total
            err_old[i] = max(err_old[i], new_part)
            err_new[i] = max(err_new[i], old_part)
    return offsets, err_old, err_new


def main():
    with open(COEF_JSON) as f:
        data = json.load(f)
    taps = {name: data["stages"][name]["taps_quantized"] for name in STAGES}
    kinds = {name: data["stages"][name].get("kind", "halfband") for name in STAGES}
    limit = 10.0 ** (LIMIT_DB / 20.0)
    freqs = np.arange(-STF_EDGE_MHZ, STF_EDGE_MHZ + 1e-9, 0.25)

    worst_pre = 0
    worst_post = 0
    print(f"step error limit {LIMIT_DB:.0f} dB, tones -{STF_EDGE_MHZ} to +{STF_EDGE_MHZ} MHz")
    print("width leg  pre  post  (cycles of beat timestamp before / after the step)")
    for width in (20, 40, 80, 160):
        for leg in range(width // 20):
            h, origin = composite(taps, kinds, leg_offsets(width, leg))
            d, e_old, e_new = step_errors(h, origin, freqs)
            # earliest centre still disturbed by the new gain, latest still disturbed by the old
            pre = -int(d[e_old > limit].min())
            post = int(d[e_new > limit].max())
            worst_pre = max(worst_pre, pre)
            worst_post = max(worst_post, post)
            print(f"{width:5d} {leg:3d} {pre:4d} {post:5d}")
            if width == 20:
                print("  offset  err_old_db  err_new_db")
                for dd, eo, en in zip(d, e_old, e_new):
                    if -pre - 8 <= dd <= post + 8 and (dd % 4 == 0 or dd in (-pre, post)):
                        print(f"  {dd:6d}  {20*np.log10(max(eo,1e-12)):10.1f}  {20*np.log10(max(en,1e-12)):10.1f}")
    print(f"worst pre {worst_pre}, worst post {worst_post} cycles of beat timestamp")

    # The output centre is the latest beat-aligned time before the end of the disturbed span.
    shift = worst_post // BEAT * BEAT
    meas_lat = STAMP_LAT + shift
    pre = worst_pre + shift
    post = worst_post - shift
    lead = meas_lat - pre
    tail = meas_lat + post
    print(f"output centre {shift} cycles before the beat timestamp: GDF_MEAS_LAT = {meas_lat}")
    print(f"DET_STEP_PRE = {pre}, DET_STEP_POST = {post}")
    print(f"DET_LEAD = GDF_MEAS_LAT - {pre} = {lead}")
    print(f"DET_TAIL = GDF_MEAS_LAT + {post} = {tail}")
    if lead <= 0:
        print("FAIL: disturbed span starts before the step")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
