#!/usr/bin/env python3
"""Floating-point checks of the channelizer legs against the shipped coefficients."""

import argparse
import json
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
COEF = os.path.join(ROOT, "dv", "tests", "cases", "chz_coef.json")
SIM = os.path.join(ROOT, "build", "unit-chz", "Vgdf_chz")
WORK = os.path.join(ROOT, "build", "unit-chz", "filters")

FS = 320.0
CYCLES = 8192
CHAINS = 4
LEVEL_DBFS = -15.0
MARGIN = 1400  # beats this close to either end see the start or end of the record

STREAMS = ["p20", "s20", "p40", "p80", "w160"]
SPACING = [16, 16, 8, 4, 2]
LEG_MHZ = [20, 20, 40, 80, 160]
THETA_OFF = [0, 0, 12, 24, -12]
# the w160 word keeps two bits below the ADC LSB, four times the ADC scale
LEG_SCALE = [1, 1, 1, 1, 4]
# HE occupied half-width of each leg width, and the legacy preamble half-width
OCCUPIED = {20: 9.53, 40: 19.06, 80: 39.06, 160: 79.06}
LSTF_HALF = 7.5

DATA_ERR_DBC = -60.0
DATA_ACR_DB = 45.0
MEAS_ACR_DB = 35.0
MEAS_DELAY_US = 0.6


def load_taps():
    with open(COEF) as f:
        doc = json.load(f)
    return {name: np.array(st["taps_quantized"], dtype=float) * st["gain"] for name, st in doc["stages"].items()}


def theta_gain(t):
    u = t + 528
    k = u // 24
    m = u - 24 * k
    return 2.0 ** (k - 22) * 10.0 ** (m / 80.0)


def subchannel_centre(bw_mhz, k):
    return -bw_mhz / 2.0 + 10.0 + 20.0 * k


def routes(bw, p):
    """Rotation of each level (+1 up, -1 down, 0 none) for the data legs and the meas legs."""
    def direction(upper):
        return -1 if upper else 1

    data = {
        "B": direction((p >> 2) & 1) if bw == 3 else 0,
        "C": direction((p >> 1) & 1) if bw >= 2 else 0,
        "Dp": direction(p & 1) if bw >= 1 else 0,
        "Ds": direction(not (p & 1)) if bw >= 1 else 0,
    }
    meas = []
    for k in range(8):
        meas.append((direction((k >> 2) & 1) if bw == 3 else 0,
                     direction((k >> 1) & 1) if bw >= 2 else 0,
                     direction(k & 1) if bw >= 1 else 0))
    return data, meas


def defined_streams(bw):
    return [0] + ([1, 2] if bw >= 1 else []) + ([3] if bw >= 2 else []) + ([4] if bw == 3 else [])


def leg_centre(bw, p, stream):
    width = 20 * (1 << bw)
    if stream == 0:
        return subchannel_centre(width, p)
    if stream == 1:
        return subchannel_centre(width, p ^ 1)
    if stream == 2:
        return subchannel_centre(width, p & ~1) + 10.0
    if stream == 3:
        return subchannel_centre(width, p & ~3) + 30.0
    return 0.0


# DOUBLE-PRECISION CASCADE
class Cascade:
    def __init__(self, taps):
        self.taps = taps

    def stage(self, x, ts_spacing, name, rot):
        """Half-band on a sequence at spacing ts_spacing (index i is TS i * spacing)."""
        n = np.arange(len(x))
        if rot:
            x = x * (1j ** (rot * (n % 4)))
        h = self.taps[name]
        half = (len(h) - 1) // 2
        y = np.convolve(x, h)[half:half + len(x)]
        return y[0::2]

    def data_legs(self, x, bw, p):
        data, _ = routes(bw, p)
        a = self.stage(x, 1, "A", 0)
        b = self.stage(a, 2, "B", data["B"])
        c = self.stage(b, 4, "C", data["C"])
        dp = self.stage(c, 8, "D", data["Dp"])
        ds = self.stage(c, 8, "D", data["Ds"])
        return [dp, ds, c, b, a]

    def meas_legs(self, x, bw, p):
        _, meas = routes(bw, p)
        ma = self.stage(x, 1, "MA", 0)
        legs = []
        for k in range(8):
            rb, rc, rd = meas[k]
            mb = self.stage(ma, 2, "MB", rb)
            mc = self.stage(mb, 4, "MC", rc)
            legs.append(self.stage(mc, 8, "MD", rd))
        return legs

    def response(self, bw, p, stream, freqs_mhz):
        """Complex response of a data leg (after theta 0) to a tone at each frequency."""
        out = []
        data, _ = routes(bw, p)
        chain = [("A", 0, 320.0)]
        if stream <= 3:
            chain.append(("B", data["B"], 160.0))
        if stream <= 2:
            chain.append(("C", data["C"], 80.0))
        if stream <= 1:
            chain.append(("D", data["Dp"] if stream == 0 else data["Ds"], 40.0))
        for f in freqs_mhz:
            g = 1.0 + 0j
            freq = f
            for name, rot, fs in chain:
                freq = freq + rot * fs / 4.0
                h = self.taps[name]
                half = (len(h) - 1) // 2
                w = 2 * np.pi * freq / fs
                g *= np.sum(h * np.exp(-1j * w * (np.arange(len(h)) - half)))
            out.append(g)
        return np.array(out) * LEG_SCALE[stream] * theta_gain(THETA_OFF[stream])


# STIMULUS
def band_noise(rng, centre_mhz, half_mhz, rms):
    spec = rng.standard_normal(CYCLES) + 1j * rng.standard_normal(CYCLES)
    f = np.fft.fftfreq(CYCLES, d=1.0 / FS)
    lo, hi = centre_mhz - half_mhz, centre_mhz + half_mhz
    mask = np.zeros(CYCLES, dtype=bool)
    for shift in (-FS, 0.0, FS):
        mask |= (f + shift >= lo) & (f + shift <= hi)
    mask &= (f >= -FS / 2) & (f < FS / 2)
    spec[~mask] = 0
    x = np.fft.ifft(spec)
    x *= rms / np.sqrt(np.mean(np.abs(x) ** 2))
    return x


def tones(rng, centre_mhz, half_mhz, rms, count=4):
    t = np.arange(CYCLES)
    x = np.zeros(CYCLES, dtype=complex)
    for f in centre_mhz + half_mhz * 0.95 * (2.0 * rng.random(count) - 1.0):
        x += np.exp(1j * (2.0 * np.pi * f / FS * t + 2.0 * np.pi * rng.random()))
    return x * rms / np.sqrt(np.mean(np.abs(x) ** 2))


def quantize(x):
    return np.clip(np.round(x.real), -2048, 2047) + 1j * np.clip(np.round(x.imag), -2048, 2047)


def run_capture(tag, bw, p, chains, work):
    os.makedirs(work, exist_ok=True)
    stim = os.path.join(work, tag + ".stim")
    out = os.path.join(work, tag + ".out")
    raw = np.zeros((CYCLES, CHAINS, 2), dtype=np.int16)
    for n, x in enumerate(chains):
        raw[:, n, 0] = x.real.astype(np.int16)
        raw[:, n, 1] = x.imag.astype(np.int16)
    raw.tofile(stim)
    cmd = [SIM, "+mode=capture", "+test=capture", "+bw=%d" % bw, "+primary=%d" % p, "+stim=" + stim,
           "+out=" + out, "+coef=" + COEF]
    res = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=300)
    if res.returncode != 0:
        raise RuntimeError("capture run failed: " + res.stdout[-400:] + res.stderr[-400:])
    beats = {s: {} for s in range(16)}
    with open(out) as f:
        for line in f:
            v = [int(t) for t in line.split()]
            beats[v[0]][v[1]] = np.array([v[2 + 2 * n] + 1j * v[3 + 2 * n] for n in range(CHAINS)])
    return beats


def leg_series(beats, stream, spacing):
    ts = np.array(sorted(t for t in beats[stream] if MARGIN <= t < CYCLES - MARGIN and t % spacing == 0))
    vals = np.array([beats[stream][t] for t in ts])
    return ts, vals


def db(x):
    return 10.0 * np.log10(x)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", default="chz-filters")
    parser.add_argument("--part", choices=["data", "meas"], default="data")
    parser.add_argument("--seed", type=int, default=2026)
    args = parser.parse_args()
    name = args.test
    if not os.path.exists(SIM):
        print("FAIL %s: %s is not built (make unit-chz)" % (name, SIM))
        return 1
    work = os.path.join(WORK, args.part)
    taps = load_taps()
    cascade = Cascade(taps)
    rng = np.random.default_rng(args.seed)
    print("seed %d, record %d cycles, signal level %.1f dBFS" % (args.seed, CYCLES, LEVEL_DBFS))
    rms = 2048.0 * 10.0 ** (LEVEL_DBFS / 20.0)
    configs = [(0, 0), (1, 1), (2, 2), (3, 0), (3, 3), (3, 5), (3, 7)]
    failures = []
    worst = {"err": -999.0, "acr": 999.0, "macr": 999.0}

    for bw, p in configs:
        width = 20 * (1 << bw)
        for stream in defined_streams(bw):
            if args.part == "meas" and stream not in (0, 1):
                continue
            leg_mhz = LEG_MHZ[stream]
            centre = leg_centre(bw, p, stream)
            half = OCCUPIED[leg_mhz]
            tag = "bw%d_p%d_%s" % (width, p, STREAMS[stream])
            if args.part == "data":
                wanted = quantize(band_noise(rng, centre, half, rms))
                lower = quantize(band_noise(rng, centre - leg_mhz, half, rms))
                upper = quantize(band_noise(rng, centre + leg_mhz, half, rms))
                # carrier for the error figure: four tones inside the leg at the ADC target level
                full = quantize(tones(rng, centre, half, rms))
            else:
                # the measurement legs pass the L-STF band, and the neighbours have the same width
                wanted = quantize(band_noise(rng, centre, LSTF_HALF, rms))
                lower = quantize(band_noise(rng, centre - leg_mhz, LSTF_HALF, rms))
                upper = quantize(band_noise(rng, centre + leg_mhz, LSTF_HALF, rms))
                full = quantize(band_noise(rng, 0.0, 159.0, rms))
            beats = run_capture(tag, bw, p, [wanted, lower, upper, full], work)

            if args.part == "data":
                # accuracy against the double-precision cascade
                ts, rtl = leg_series(beats, stream, SPACING[stream])
                ref_legs = cascade.data_legs(full.astype(complex), bw, p)
                ref = ref_legs[stream][ts // SPACING[stream]] * LEG_SCALE[stream] * theta_gain(THETA_OFF[stream])
                err = rtl[:, 3] - ref
                err_dbc = db(np.mean(np.abs(err) ** 2) / np.mean(np.abs(ref) ** 2))
                # rejection of an equal-width neighbour at equal power
                pw = np.mean(np.abs(rtl[:, 0]) ** 2)
                acr_lo = db(pw / np.mean(np.abs(rtl[:, 1]) ** 2))
                acr_hi = db(pw / np.mean(np.abs(rtl[:, 2]) ** 2))
                # passband ripple of the leg over its occupied band
                f = centre + np.linspace(-half, half, 401)
                mag = db(np.abs(cascade.response(bw, p, stream, f)) ** 2) / 2.0
                ripple = mag.max() - mag.min()
                ok = err_dbc <= DATA_ERR_DBC and min(acr_lo, acr_hi) >= DATA_ACR_DB
                print("%-16s tone error %7.2f dBc (target <= %.0f)  ACR lower %6.2f upper %6.2f dB (target >= %.0f)"
                      "  ripple %.3f dB p-p (no target in the specification)%s"
                      % (tag, err_dbc, DATA_ERR_DBC, acr_lo, acr_hi, DATA_ACR_DB, ripple, "" if ok else "  FAIL"))
                worst["err"] = max(worst["err"], err_dbc)
                worst["acr"] = min(worst["acr"], acr_lo, acr_hi)
                if not ok:
                    failures.append(tag)
            else:
                # measurement leg of the same subchannel
                k = p if stream == 0 else p ^ 1
                legs = sorted(beats[8 + k])
                cyc = np.array([c for c in legs if 2 * MARGIN <= c < CYCLES])
                vals = np.array([beats[8 + k][c] for c in cyc])
                ref_legs = cascade.meas_legs(full.astype(complex), bw, p)
                best = None
                for lat in range(150, 420):
                    centres = cyc - lat
                    if np.any(centres % 16):
                        continue
                    ref = ref_legs[k][centres // 16]
                    e = db(np.mean(np.abs(vals[:, 3] - ref) ** 2) / np.mean(np.abs(ref) ** 2))
                    if best is None or e < best[1]:
                        best = (lat, e)
                lat, err_dbc = best
                delay_us = lat / FS
                pw = np.mean(np.abs(vals[:, 0]) ** 2)
                acr_lo = db(pw / np.mean(np.abs(vals[:, 1]) ** 2))
                acr_hi = db(pw / np.mean(np.abs(vals[:, 2]) ** 2))
                # the same against a neighbour that fills the HE 20 MHz occupied band
                he_lo = quantize(band_noise(rng, centre - leg_mhz, OCCUPIED[20], rms))
                he_hi = quantize(band_noise(rng, centre + leg_mhz, OCCUPIED[20], rms))
                beats2 = run_capture(tag + "_he", bw, p, [wanted, he_lo, he_hi, full], work)
                vals2 = np.array([beats2[8 + k][c] for c in cyc])
                pw2 = np.mean(np.abs(vals2[:, 0]) ** 2)
                he_acr = min(db(pw2 / np.mean(np.abs(vals2[:, 1]) ** 2)), db(pw2 / np.mean(np.abs(vals2[:, 2]) ** 2)))
                ok = min(acr_lo, acr_hi) >= MEAS_ACR_DB and delay_us <= MEAS_DELAY_US
                print("meas leg %d %-13s delay %.3f us (%d cycles, target <= %.1f us)  rejection lower %6.2f upper %6.2f dB"
                      " (target >= %.0f)  against HE20 neighbours %6.2f dB, noise error %7.2f dBc (no target)%s"
                      % (k, tag, delay_us, lat, MEAS_DELAY_US, acr_lo, acr_hi, MEAS_ACR_DB, he_acr, err_dbc,
                         "" if ok else "  FAIL"))
                worst["he"] = min(worst.get("he", 999.0), he_acr)
                worst["macr"] = min(worst["macr"], acr_lo, acr_hi)
                worst["delay"] = max(worst.get("delay", 0.0), delay_us)
                if not ok:
                    failures.append(tag)

    if args.part == "data":
        print("worst data-leg error %.2f dBc (target <= %.0f), worst ACR %.2f dB (target >= %.0f)"
              % (worst["err"], DATA_ERR_DBC, worst["acr"], DATA_ACR_DB))
    else:
        print("worst meas-leg rejection %.2f dB (target >= %.0f), delay %.3f us (target <= %.1f),"
              " against HE20 neighbours %.2f dB (no target)"
              % (worst["macr"], MEAS_ACR_DB, worst["delay"], MEAS_DELAY_US, worst["he"]))
    if failures:
        print("FAIL %s: %d legs off target: %s" % (name, len(failures), " ".join(failures)))
        return 1
    print("PASS %s" % name)
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as exc:  # a check that cannot run fails
        test = sys.argv[sys.argv.index("--test") + 1] if "--test" in sys.argv else "chz-filters"
        print("FAIL %s: %s" % (test, exc))
        sys.exit(1)
