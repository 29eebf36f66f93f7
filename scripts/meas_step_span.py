#!/usr/bin/env python3
"""Span of measurement-leg samples disturbed by a gain step at the ADC.

Reads the quantized prototype of the measurement bank from dv/tests/cases/meas_coef.json and
prints the output centre of the legs (GDF_MEAS_LAT in rtl/include/gdf_defs.vh) and
the offsets used by the detector settle mask in rtl/include/gdf_det_defs.vh.
Run from the repository root: python3 scripts/meas_step_span.py
"""

import json
import sys

import numpy as np

COEF_JSON = "dv/tests/cases/meas_coef.json"
STAMP_LAT = 34  # GDF_ADC_LAT + GDF_MEAS_TREE_LAT, ADC port to the leg output of the beat timestamp
BEAT = 16  # cycles between leg beats
LIMIT_DB = -20.0
STF_EDGE_MHZ = 7.5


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
    # Every leg sees the prototype at baseband, with tap 0 on the sample at the beat timestamp.
    h = np.array(data["coef"], dtype=float) / 2.0 ** data["coef_scale_log2"]
    limit = 10.0 ** (LIMIT_DB / 20.0)
    freqs = np.arange(-STF_EDGE_MHZ, STF_EDGE_MHZ + 1e-9, 0.25)

    print(f"step error limit {LIMIT_DB:.0f} dB, tones -{STF_EDGE_MHZ} to +{STF_EDGE_MHZ} MHz")
    d, e_old, e_new = step_errors(h, 0, freqs)
    # earliest centre still disturbed by the new gain, latest still disturbed by the old
    worst_pre = -int(d[e_old > limit].min())
    worst_post = int(d[e_new > limit].max())
    print("  offset  err_old_db  err_new_db")
    for dd, eo, en in zip(d, e_old, e_new):
        if -worst_pre - 8 <= dd <= worst_post + 8 and (dd % 4 == 0 or dd in (-worst_pre, worst_post)):
            print(f"  {dd:6d}  {20*np.log10(max(eo,1e-12)):10.1f}  {20*np.log10(max(en,1e-12)):10.1f}")
    print(f"worst pre {worst_pre}, worst post {worst_post} cycles of beat timestamp")

    # The prototype has linear phase, so the output centre is the beat-aligned time
    # nearest its centre of symmetry, 95.5 samples before the beat timestamp.
    shift = int(round((len(h) - 1) / 2.0 / BEAT)) * BEAT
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
    if pre < 0 or post < 0:
        print("FAIL: output centre outside the disturbed span")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
