#!/usr/bin/env python3
"""Span of measurement-leg samples disturbed by a gain step at the ADC.

Reads the quantized prototype from dv/tests/cases/meas_coef.json and prints the
output centre of the legs (GDF_MEAS_LAT in rtl/include/gdf_defs.vh) and the
detector settle offsets of rtl/include/gdf_det_defs.vh, and the updates that the
neighbour hold of gdf_evt must cover at the end of an adjacent packet.
Run from the repository root: python3 scripts/meas_step_span.py
"""

import json
import math
import sys

import numpy as np

COEF_JSON = "dv/tests/cases/meas_coef.json"
STAMP_LAT = 34  # GDF_ADC_LAT + GDF_MEAS_TREE_LAT, ADC port to the beat of its newest sample
BEAT = 16  # cycles between leg beats
LIMIT_DB = -20.0
STF_EDGE_MHZ = 7.5
SHORT_WIN = 16  # default short window, updates
NBR_MARGIN_DB = 16.0
NOISE_DB = -70.0  # primary noise floor against the neighbour level


def prototype(path=COEF_JSON):
    """Quantized prototype taps. Tap n of the beat with timestamp tau weighs sample tau - n.

    Every leg is this prototype shifted in frequency, so one response serves all legs.
    """
    with open(path) as handle:
        return np.array(json.load(handle)["coef"], dtype=float)


def output_centre(h):
    """Output centre in cycles before the beat timestamp: the group delay, rounded up."""
    return math.ceil((len(h) - 1) / 2)


def step_errors(h, freqs):
    """Error of a step relative to the step, worst tone, for every offset d.

    d is the beat timestamp minus the first sample at the new gain. Returns d, the
    error against the old gain and the error against the new gain.
    """
    offsets = np.arange(-2, len(h) + 2)
    err_old = np.zeros(len(offsets))
    err_new = np.zeros(len(offsets))
    for f in freqs:
        terms = h * np.exp(-2j * np.pi * f * np.arange(len(h)) / 320.0)
        cum = np.concatenate([[0.0], np.cumsum(terms)])
        total = abs(cum[-1])
        split = np.clip(offsets + 1, 0, len(h))
        err_old = np.maximum(err_old, np.abs(cum[split]) / total)
        err_new = np.maximum(err_new, np.abs(cum[-1] - cum[split]) / total)
    return offsets, err_old, err_new


def neighbour_hold(h, seed=1):
    """Updates from the last one with the neighbour over the margin to the last one whose primary
    window still reads 3 dB above its noise, for band noise filling the adjacent subchannel
    (+/-9.53 MHz around +20 MHz) that stops at once."""
    n = 320 * 40
    rng = np.random.default_rng(seed)
    freq = np.fft.fftfreq(n, 1.0 / 320.0)
    band = np.abs(freq - 20.0) <= 9.53
    spectrum = np.zeros(n, dtype=complex)
    spectrum[band] = rng.standard_normal(band.sum()) + 1j * rng.standard_normal(band.sum())
    x = np.fft.ifft(spectrum)
    x[:320 * 4] = 0.0
    x[n // 2:] = 0.0
    t = np.arange(n)
    means = []
    for centre_mhz in (0.0, 20.0):
        power = np.abs(np.convolve(x * np.exp(-2j * np.pi * centre_mhz * t / 320.0), h)[:n:BEAT]) ** 2
        means.append(power)
    noise = means[1][len(t) // BEAT // 4:len(t) // BEAT // 2].mean() * 10.0 ** (NOISE_DB / 10.0)
    primary, neighbour = (np.convolve(p + noise, np.ones(SHORT_WIN))[:len(p)] for p in means)
    over = np.nonzero(neighbour > primary * 10.0 ** (NBR_MARGIN_DB / 10.0))[0].max()
    hot = np.nonzero(primary > 2.0 * SHORT_WIN * noise)[0].max()
    return int(hot - over)


def main():
    h = prototype()
    centre = output_centre(h)
    limit = 10.0 ** (LIMIT_DB / 20.0)
    freqs = np.arange(-STF_EDGE_MHZ, STF_EDGE_MHZ + 1e-9, 0.25)
    d, e_old, e_new = step_errors(h, freqs)

    # earliest beat still reading the old gain badly, latest still reading the new gain badly
    first = int(d[e_old > limit].min())
    last = int(d[e_new > limit].max())
    pre = centre - first
    post = last - centre
    meas_lat = STAMP_LAT + centre
    print(f"{len(h)} taps, step error limit {LIMIT_DB:.0f} dB, tones -{STF_EDGE_MHZ} to +{STF_EDGE_MHZ} MHz")
    print(f"disturbed beats {first} to {last} cycles after the step")
    print(f"output centre {centre} cycles before the beat timestamp: GDF_MEAS_LAT = {meas_lat}")
    print(f"DET_STEP_PRE = {pre}, DET_STEP_POST = {post}")
    print(f"DET_LEAD = GDF_MEAS_LAT - {pre} = {meas_lat - pre}")
    print(f"DET_TAIL = GDF_MEAS_LAT + {post} + 1 = {meas_lat + post + 1}")
    hold = max(neighbour_hold(h, seed) for seed in range(1, 9))
    print(f"neighbour hold at SHORT_WIN {SHORT_WIN}: {hold} updates, worst of 8 noise draws")
    if centre % BEAT:
        print("FAIL: output centre is not on a beat")
        return 1
    if meas_lat - pre <= 0:
        print("FAIL: disturbed span starts before the step")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
