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
MEAS_COEF = os.path.join(ROOT, "dv", "tests", "cases", "meas_coef.json")
MEAS_STAMP_LAT = 34  # ADC port to the beat timestamp
MEAS_GAIN = 8.0
MEAS_ERR_DBC = -60.0
MEAS_SETTLE = 600  # first valid cycle whose 192 samples all come from the record
SLOT_STEP = 5.0  # MHz between the filled slots of the rejection scan
SLOT_REACH = 150.0  # slot centres in +/-150 MHz keep the whole slot inside +/-160 MHz
STOP_OFFSET = 20.0  # a slot whose edge is 10.47 MHz or more from the leg centre

# Tone sets of a leg for the power reading, offsets from the leg centre in MHz. Every tone is a
# multiple of 320/4096 MHz, so a 4096-cycle window holds whole periods of all of them.
READING_SETS = [
    ("L-STF", [1.25 * i for i in range(-6, 7) if i]),
    ("HE-STF", [1.25 * i for i in range(-7, 8) if i]),
    ("legacy", [0.3125 * i for i in range(-26, 27) if i]),
    ("filled HE subchannel", [0.078125 * i for i in range(-122, 123)]),
]
READING_WINDOW = 4096
READING_TOL_DB = 0.02  # rounding in the bank and at the 12-bit input


def load_bank():
    with open(MEAS_COEF) as f:
        doc = json.load(f)
    return np.array(doc["coef"], dtype=float) / 2.0 ** doc["coef_scale_log2"]


def bank_centre(bw, leg):
    """Centre of the 20 MHz slot that a leg carries, from the bin mapping of the bank."""
    offset = (0, 1, 2, 4)[bw]
    d = (leg - offset) % 8
    return 20.0 * (d if d < 4 else d - 8) + (10.0 if bw else 0.0)


def bank_reference(x, proto, centre, valid_cycles):
    """Double-precision leg: the input mixed down by the leg centre, filtered by the prototype at
    gain 8 and taken at the beat timestamps of the valid cycles."""
    t = np.arange(len(x))
    y = MEAS_GAIN * signal.lfilter(proto, 1.0, x * np.exp(-2j * np.pi * centre * t / FS))
    return y[valid_cycles - MEAS_STAMP_LAT]


def leg_beats(beats, leg, lo, hi):
    cyc = np.array([c for c in sorted(beats[8 + leg]) if lo <= c < hi])
    return cyc, np.array([beats[8 + leg][c] for c in cyc])


def tone_set(rng, centres, offsets, rms):
    t = np.arange(CYCLES)
    x = np.zeros(CYCLES, dtype=complex)
    for c in centres:
        for f in offsets:
            x += np.exp(1j * (2.0 * np.pi * (c + f) / FS * t + 2.0 * np.pi * rng.random()))
    return x * rms / np.sqrt(len(offsets))


def meas_readings(proto, rng, rms, work):
    """Leg power for each tone set over 64 times its power at the ADC, in dB, with the largest
    distance from the double-precision bank and the largest error against it. One leg is driven
    per capture, because the tones of the other legs would alias onto the same frequencies."""
    out = {name: [] for name, _ in READING_SETS}
    worst_off = 0.0
    worst_err = -999.0
    for bw in range(4):
        width = 20 * (1 << bw)
        for k in range(1 << bw):
            centre = subchannel_centre(width, k)
            chains = [quantize(tone_set(rng, [centre], offsets, rms)) for _, offsets in READING_SETS]
            beats = run_capture("reading_bw%d_%d" % (width, k), bw, 0, chains, work)
            # beats in the last 512 cycles already see the zeros after the record
            cyc, vals = leg_beats(beats, k, CYCLES - READING_WINDOW - 512, CYCLES - 512)
            if len(cyc) != READING_WINDOW // 16:
                raise RuntimeError("reading capture W=%d leg %d: %d beats in the window" % (width, k, len(cyc)))
            for n, (name, offsets) in enumerate(READING_SETS):
                got = db(np.mean(np.abs(vals[:, n]) ** 2) / (MEAS_GAIN ** 2 * rms ** 2))
                _, resp = signal.freqz(proto, worN=2.0 * np.pi * np.array(offsets) / FS)
                worst_off = max(worst_off, abs(got - db(np.mean(np.abs(resp) ** 2))))
                ref = bank_reference(chains[n], proto, centre, cyc)
                worst_err = max(worst_err, db(np.mean(np.abs(vals[:, n] - ref) ** 2) / np.mean(np.abs(ref) ** 2)))
                out[name].append(got)
    return out, worst_off, worst_err


def check_meas(name, rng, rms, work):
    """Rejection by power, stamp latency, delay and error against the double-precision bank, from
    RTL captures of every leg of the channel on every width."""
    proto = load_bank()
    failures = []
    worst = {"inch": 999.0, "out": 999.0, "delay": 0.0, "err": -999.0}
    w = 2.0 * np.pi * np.linspace(-LSTF_HALF, LSTF_HALF, 301) / FS
    _, proto_delay = signal.group_delay((proto, [1.0]), w=w)
    positions = list(np.arange(-SLOT_REACH, SLOT_REACH + 1e-9, SLOT_STEP))
    for bw in range(4):
        width = 20 * (1 << bw)
        legs = 1 << bw
        centres = [subchannel_centre(width, k) for k in range(legs)]
        for k in range(legs):
            if bank_centre(bw, k) != centres[k]:
                raise RuntimeError("W=%d leg %d: bin mapping gives %.1f MHz, subchannel centre %.1f MHz"
                                   % (width, k, bank_centre(bw, k), centres[k]))
        # chain 0 carries L-STF band noise on every leg of the channel, and each filled slot has the
        # power of one of them
        per_slot = rms / np.sqrt(legs)
        wanted = quantize(sum(band_noise(rng, c, LSTF_HALF, per_slot) for c in centres))
        own = {k: [] for k in range(legs)}
        leak = {}
        series = {}
        for first in range(0, len(positions), CHAINS - 1):
            group = positions[first:first + CHAINS - 1]
            chains = [wanted] + [quantize(band_noise(rng, c, OCCUPIED[20], per_slot)) for c in group]
            while len(chains) < CHAINS:
                chains.append(np.zeros(CYCLES, dtype=complex))
            beats = run_capture("meas_bw%d_%d" % (width, first), bw, 0, chains, work)
            for k in range(legs):
                cyc, vals = leg_beats(beats, k, MEAS_SETTLE, CYCLES)
                own[k].append(np.mean(np.abs(vals[:, 0]) ** 2))
                for i, c in enumerate(group):
                    leak[(k, c)] = np.mean(np.abs(vals[:, 1 + i]) ** 2)
                if first == 0:
                    series[k] = (cyc, vals[:, 0])
        for k in range(legs):
            centre = centres[k]
            power = np.mean(own[k])
            inch = out = 999.0
            for c in positions:
                if abs(c - centre) < STOP_OFFSET - 1e-9:
                    continue
                rej = db(power / max(leak[(k, c)], 1e-30))
                if any(abs(c - s) < 1e-9 for s in centres):
                    inch = min(inch, rej)
                else:
                    out = min(out, rej)
            # stamp latency: the lag at which the RTL leg matches the double-precision bank
            cyc, rtl = series[k]
            best = None
            for lat in range(2, 420, 16):
                ref = bank_reference(wanted, proto, centre, cyc - lat + MEAS_STAMP_LAT)
                e = db(np.mean(np.abs(rtl - ref) ** 2) / np.mean(np.abs(ref) ** 2))
                if best is None or e < best[1]:
                    best = (lat, e)
            lat, err_dbc = best
            delay = lat + proto_delay.max()
            ok = (inch >= MEAS_ACR_DB and out >= MEAS_ACR_DB and lat == MEAS_STAMP_LAT and err_dbc <= MEAS_ERR_DBC
                  and delay <= MEAS_DELAY_US * FS)
            print("meas W=%3d leg %d  rejection other subchannels %6s  outside the channel %6.2f dB (target >= %.0f)"
                  "  stamp latency %d (notes %d)  delay %.1f cycles %.3f us (target <= %.1f us)"
                  "  error %7.2f dBc (target <= %.0f)%s"
                  % (width, k, "%.2f" % inch if inch < 999.0 else "none", out, MEAS_ACR_DB, lat, MEAS_STAMP_LAT,
                     delay, delay / FS, MEAS_DELAY_US, err_dbc, MEAS_ERR_DBC, "" if ok else "  FAIL"))
            worst["inch"] = min(worst["inch"], inch)
            worst["out"] = min(worst["out"], out)
            worst["delay"] = max(worst["delay"], delay)
            worst["err"] = max(worst["err"], err_dbc)
            if not ok:
                failures.append("W%d_leg%d" % (width, k))
    print("worst meas-leg rejection: other subchannels of the channel %.2f dB, filled slots outside the channel"
          " %.2f dB (target >= %.0f); delay %.1f cycles, %.3f us (target <= %.1f us); error against the"
          " double-precision bank %.2f dBc (target <= %.0f)"
          % (worst["inch"], worst["out"], MEAS_ACR_DB, worst["delay"], worst["delay"] / FS, MEAS_DELAY_US,
             worst["err"], MEAS_ERR_DBC))
    readings, off, err = meas_readings(proto, rng, rms, work)
    print("leg power reading against the leg gain of 8, every width and leg of the channel: "
          + ", ".join("%s %+.2f to %+.2f dB" % (n, min(v), max(v)) for n, v in readings.items()))
    print("largest reading difference from the double-precision bank %.3f dB (limit %.2f dB),"
          " largest tone-set error %.2f dBc (target <= %.0f)" % (off, READING_TOL_DB, err, MEAS_ERR_DBC))
    if off > READING_TOL_DB or err > MEAS_ERR_DBC:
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
    rng = np.random.default_rng(args.seed)
    print("seed %d, record %d cycles, signal level %.1f dBFS" % (args.seed, CYCLES, LEVEL_DBFS))
    rms = 2048.0 * 10.0 ** (LEVEL_DBFS / 20.0)
    configs = [(0, 0), (1, 1), (2, 2), (3, 0), (3, 3), (3, 5), (3, 7)]
    failures = []
    if args.part == "meas":
        return check_meas(name, rng, rms, work)
    cascade = Cascade(load_taps(), load_kinds())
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
