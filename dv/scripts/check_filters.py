#!/usr/bin/env python3
"""Floating-point checks of the channelizer legs against the shipped coefficients."""

import argparse
import json
import os
import subprocess
import sys

import numpy as np
from scipy import signal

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


def load_kinds():
    with open(COEF) as f:
        doc = json.load(f)
    return {name: st.get("kind", "halfband") for name, st in doc["stages"].items()}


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
    def __init__(self, taps, kinds=None):
        self.taps = taps
        self.kinds = kinds or {}

    def stage(self, x, ts_spacing, name, rot):
        """Decimator on a sequence at spacing ts_spacing (index i is TS i * spacing).

        A half-band output sits at its centre tap, a minimum-phase output at its newest input.
        """
        n = np.arange(len(x))
        if rot:
            x = x * (1j ** (rot * (n % 4)))
        h = self.taps[name]
        half = (len(h) - 1) // 2 if self.kinds.get(name, "halfband") == "halfband" else 0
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


# MEASUREMENT LEGS
# Tone sets of a leg for the power reading, offsets from the leg centre in MHz. Every tone is a
# multiple of 320/4096 MHz, so a 4096-cycle window holds whole periods of all of them.
READING_SETS = [
    ("L-STF", [1.25 * i for i in range(-6, 7) if i]),
    ("HE-STF", [1.25 * i for i in range(-7, 8) if i]),
    ("legacy", [0.3125 * i for i in range(-26, 27) if i]),
    ("HE 242-tone", [0.078125 * i for i in range(-122, 123) if abs(i) > 1]),
]
READING_WINDOW = 4096
READING_TOL_DB = 0.02  # rounding in the tree and at the 12-bit input


def tone_set(rng, centres, offsets, rms):
    t = np.arange(CYCLES)
    x = np.zeros(CYCLES, dtype=complex)
    for c in centres:
        for f in offsets:
            x += np.exp(1j * (2.0 * np.pi * (c + f) / FS * t + 2.0 * np.pi * rng.random()))
    return x * rms / np.sqrt(len(offsets))


def meas_readings(cascade, rng, rms, work):
    """Leg power for each tone set over 64 times its power at the ADC, in dB, with the largest
    distance from the double-precision cascade. One leg is driven per capture, because the tones
    of the other legs would alias onto the same frequencies and add to the reading."""
    out = {name: [] for name, _ in READING_SETS}
    worst = 0.0
    for bw in range(4):
        width = 20 * (1 << bw)
        for k in range(1 << bw):
            centre = subchannel_centre(width, k)
            chains = [quantize(tone_set(rng, [centre], offsets, rms)) for _, offsets in READING_SETS]
            beats = run_capture("reading_bw%d_%d" % (width, k), bw, 0, chains, work)
            # beats in the last 512 cycles already see the zeros after the record
            cyc = [c for c in sorted(beats[8 + k]) if CYCLES - READING_WINDOW - 512 <= c < CYCLES - 512]
            if len(cyc) != READING_WINDOW // 16:
                raise RuntimeError("reading capture W=%d leg %d: %d beats in the window" % (width, k, len(cyc)))
            vals = np.array([beats[8 + k][c] for c in cyc])
            taps, _ = meas_composite(cascade, bw, k)
            for n, (name, offsets) in enumerate(READING_SETS):
                got = db(np.mean(np.abs(vals[:, n]) ** 2) / (64.0 * rms ** 2))
                _, resp = signal.freqz(taps, worN=2.0 * np.pi * np.array(offsets) / FS)
                worst = max(worst, abs(got - db(np.mean(np.abs(resp) ** 2))))
                out[name].append(got)
    return out, worst


def meas_composite(cascade, bw, leg):
    """Taps at 320 Msps of one leg with its centre at DC, and the index of the beat timestamp."""
    _, meas = routes(bw, 0)
    centre = subchannel_centre(20 * (1 << bw), leg)
    freq = centre
    taps = np.array([1.0 + 0j])
    origin = 0
    for (name, spacing), rot in zip((("MA", 1), ("MB", 2), ("MC", 4), ("MD", 8)), (0,) + meas[leg]):
        freq += rot * 80.0 / spacing
        h = cascade.taps[name] / (1.0 if name == "MA" else 2.0)
        if cascade.kinds.get(name, "halfband") == "halfband":
            origin += (len(h) - 1) // 2 * spacing
        n = np.arange(len(h)) * spacing
        up = np.zeros((len(h) - 1) * spacing + 1, dtype=complex)
        up[::spacing] = h * np.exp(-2j * np.pi * freq * n / FS)
        taps = np.convolve(taps, up)
    return taps, origin


def check_meas(name, cascade, rng, rms, work):
    """Rejection by power from RTL captures, delay from the stamp latency and the cascade."""
    failures = []
    worst = {"adj": 999.0, "inch": 999.0, "out": 999.0, "delay": 0.0}
    for bw in range(4):
        width = 20 * (1 << bw)
        legs = 1 << bw
        positions = [subchannel_centre(width, 0) + 20.0 * j for j in range(-8, 8)]
        positions = [np.mod(c + 160.0, 320.0) - 160.0 for c in positions]
        # chain 0 carries L-STF band noise on every position, the wanted signal of every leg, and
        # each interferer has the power of one of them
        per_position = rms / np.sqrt(len(positions))
        wanted = quantize(sum(band_noise(rng, c, LSTF_HALF, per_position) for c in positions))
        leg_power = {}
        own_series = {}
        leak = {}
        for first in range(0, len(positions), 3):
            group = positions[first:first + 3]
            chains = [wanted] + [quantize(band_noise(rng, c, OCCUPIED[20], per_position)) for c in group]
            while len(chains) < CHAINS:
                chains.append(np.zeros(CYCLES, dtype=complex))
            tag = "meas_bw%d_%d" % (width, first)
            beats = run_capture(tag, bw, 0, chains, work)
            for k in range(legs):
                cyc = np.array([c for c in sorted(beats[8 + k]) if 2 * MARGIN <= c < CYCLES])
                vals = np.array([beats[8 + k][c] for c in cyc])
                leg_power[k] = np.mean(np.abs(vals[:, 0]) ** 2)
                for i, c in enumerate(group):
                    leak[(k, c)] = np.mean(np.abs(vals[:, 1 + i]) ** 2)
                if first == 0:
                    own_series[k] = (cyc, vals[:, 0])
        for k in range(legs):
            centre = subchannel_centre(width, k)
            adj = inch = out = 999.0
            for c in positions:
                offset = np.mod(c - centre + 160.0, 320.0) - 160.0
                if abs(offset) < 1.0:
                    continue
                rej = db(leg_power[k] / max(leak[(k, c)], 1e-30))
                if abs(abs(offset) - 20.0) < 1.0:
                    adj = min(adj, rej)
                elif abs(c) < width / 2.0:
                    inch = min(inch, rej)
                else:
                    out = min(out, rej)
            # stamp latency: lag that aligns the RTL leg with the double-precision cascade
            cyc, rtl = own_series[k]
            ref_legs = cascade.meas_legs(wanted.astype(complex), bw, 0)
            best = None
            for lat in range(16, 420):
                stamps = cyc - lat
                if np.any(stamps % 16):
                    continue
                ref = ref_legs[k][stamps // 16]
                e = db(np.mean(np.abs(rtl - ref) ** 2) / np.mean(np.abs(ref) ** 2))
                if best is None or e < best[1]:
                    best = (lat, e)
            lat, err_dbc = best
            taps, origin = meas_composite(cascade, bw, k)
            f = np.linspace(-LSTF_HALF, LSTF_HALF, 301)
            w = 2.0 * np.pi * f / FS
            _, resp = signal.freqz(taps, worN=w)
            group = -np.gradient(np.unwrap(np.angle(resp)), w)
            delay = lat - origin + group.max()
            ok = adj >= MEAS_ACR_DB and (inch >= MEAS_ACR_DB) and delay <= MEAS_DELAY_US * FS
            print("meas W=%3d leg %d  rejection adjacent %6.2f  in-channel %6s  outside %6s dB (target >= %.0f,"
                  " outside no target)  stamp latency %d  delay %.1f cycles %.3f us (target <= %.1f us)"
                  "  noise error %7.2f dBc%s"
                  % (width, k, adj, "%.2f" % inch if inch < 999.0 else "none", "%.2f" % out if out < 999.0 else "none",
                     MEAS_ACR_DB, lat, delay, delay / FS, MEAS_DELAY_US, err_dbc, "" if ok else "  FAIL"))
            worst["adj"] = min(worst["adj"], adj)
            worst["inch"] = min(worst["inch"], inch)
            worst["out"] = min(worst["out"], out)
            worst["delay"] = max(worst["delay"], delay)
            if not ok:
                failures.append("W%d_leg%d" % (width, k))
    print("worst meas-leg rejection: adjacent %.2f dB, other in-channel %.2f dB (target >= %.0f),"
          " outside the channel %.2f dB (no target); delay %.1f cycles, %.3f us (target <= %.1f us)"
          % (worst["adj"], worst["inch"], MEAS_ACR_DB, worst["out"], worst["delay"], worst["delay"] / FS,
             MEAS_DELAY_US))
    readings, off = meas_readings(cascade, rng, rms, work)
    print("leg power reading against 8 x the subchannel power at the ADC, every width and leg (no target): "
          + ", ".join("%s %+.2f to %+.2f dB" % (n, min(v), max(v)) for n, v in readings.items()))
    print("largest reading difference from the double-precision cascade %.3f dB (limit %.2f dB)"
          % (off, READING_TOL_DB))
    if off > READING_TOL_DB:
        failures.append("readings")
    if failures:
        print("FAIL %s: %d legs off target: %s" % (name, len(failures), " ".join(failures)))
        return 1
    print("PASS %s" % name)
    return 0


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
    cascade = Cascade(taps, load_kinds())
    rng = np.random.default_rng(args.seed)
    print("seed %d, record %d cycles, signal level %.1f dBFS" % (args.seed, CYCLES, LEVEL_DBFS))
    rms = 2048.0 * 10.0 ** (LEVEL_DBFS / 20.0)
    configs = [(0, 0), (1, 1), (2, 2), (3, 0), (3, 3), (3, 5), (3, 7)]
    failures = []
    if args.part == "meas":
        return check_meas(name, cascade, rng, rms, work)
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
                continue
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
    if True:
        print("worst data-leg error %.2f dBc (target <= %.0f), worst ACR %.2f dB (target >= %.0f)"
              % (worst["err"], DATA_ERR_DBC, worst["acr"], DATA_ACR_DB))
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
