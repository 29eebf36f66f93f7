#include "stim.h"

#include <algorithm>
#include <cmath>
#include <map>
#include <stdexcept>

namespace {

const double PI = 3.14159265358979323846;

double bessel_i0(double x) {
  double sum = 1.0, term = 1.0;
  for (int k = 1; k < 40; k++) {
    term *= (x / (2.0 * k)) * (x / (2.0 * k));
    sum += term;
  }
  return sum;
}

// Kaiser-windowed sinc low-pass, unity DC gain times `gain`.
std::vector<double> lowpass(int half, double cutoff, double beta, double gain) {
  std::vector<double> taps(2 * half + 1);
  double sum = 0.0;
  for (int n = -half; n <= half; n++) {
    double x = 2.0 * cutoff * n;
    double sinc = n == 0 ? 1.0 : std::sin(PI * x) / (PI * x);
    double r = (double)n / half;
    double window = bessel_i0(beta * std::sqrt(std::max(0.0, 1.0 - r * r))) / bessel_i0(beta);
    taps[n + half] = 2.0 * cutoff * sinc * window;
    sum += taps[n + half];
  }
  for (double &tap : taps) tap *= gain / sum;
  return taps;
}

std::vector<cplx> idft64(const std::vector<cplx> &bins) {
  std::vector<cplx> out(64);
  for (int n = 0; n < 64; n++) {
    cplx acc = 0;
    for (int k = 0; k < 64; k++)
      if (bins[k] != cplx(0)) acc += bins[k] * std::polar(1.0, 2.0 * PI * k * n / 64.0);
    out[n] = acc / 8.0;
  }
  return out;
}

// Pre-HT rotation of each 20 MHz subchannel in wider PPDUs.
cplx gamma_rotation(int bw, int j) {
  static const int r80[4] = {1, -1, -1, -1};
  if (bw == 1) return j == 0 ? cplx(1, 0) : cplx(0, 1);
  if (bw >= 2) return cplx(r80[j % 4], 0);
  return cplx(1, 0);
}

const int BARKER[11] = {1, -1, 1, 1, -1, 1, 1, 1, -1, -1, -1};

}  // namespace

// TRANSMIT SPECTRUM MASK
// IEEE 802.11, OFDM, HT and VHT PHYs, "Transmit spectrum mask". For a PPDU of W MHz: 0 dBr to
// W/2 - 1 MHz from the carrier, -20 dBr at W/2 + 1 MHz, -28 dBr at W and -40 dBr at 1.5 W and
// beyond, linear in dB between these points (20 MHz: 9, 11, 20 and 30 MHz).
double mask_dbr(double offset_hz, int subs) {
  const double width = 20e6 * subs;
  const double points[][2] = {{0.0, 0.0}, {width / 2 - 1e6, 0.0}, {width / 2 + 1e6, -20.0}, {width, -28.0},
                              {1.5 * width, -40.0}};
  const double f = std::fabs(offset_hz);
  for (int i = 1; i < 5; i++)
    if (f <= points[i][0]) {
      const double t = (f - points[i - 1][0]) / (points[i][0] - points[i - 1][0]);
      return points[i - 1][1] + t * (points[i][1] - points[i - 1][1]);
    }
  return -40.0;
}

const char *format_name(int format) {
  static const char *names[8] = {"legacy", "HT-MF", "HT-GF", "VHT", "HE-SU", "HE-ER-SU", "HE-MU", "DSSS"};
  return (format >= 0 && format < 8) ? names[format] : "?";
}

double dbm_to_mw(double dbm) { return std::pow(10.0, dbm / 10.0); }

const std::vector<cplx> &lstf_tones() {
  static std::vector<cplx> tones;
  if (tones.empty()) {
    const int pattern[53] = {0, 0, 1, 0, 0, 0, -1, 0, 0, 0, 1, 0, 0, 0, -1, 0, 0, 0,
                             -1, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, -1, 0, 0, 0, -1, 0,
                             0, 0, 1, 0, 0, 0, 1, 0, 0, 0, 1, 0, 0, 0, 1, 0, 0};
    const double scale = std::sqrt(13.0 / 6.0);
    for (int i = 0; i < 53; i++) tones.push_back(scale * (double)pattern[i] * cplx(1, 1));
  }
  return tones;
}

// L-STF at 20 Msps: the 16-sample period repeated.
std::vector<cplx> Generator::stf20(int samples) {
  std::vector<cplx> bins(64, 0);
  const auto &tones = lstf_tones();
  for (int k = -26; k <= 26; k++) bins[(k + 64) % 64] = tones[k + 26];
  std::vector<cplx> period = idft64(bins);
  std::vector<cplx> out(samples);
  for (int n = 0; n < samples; n++) out[n] = period[n % 64];
  return out;
}

// Random QPSK OFDM symbols on subcarriers +-1..26, cyclic prefix of `cp` samples.
std::vector<cplx> Generator::ofdm_symbols20(int symbols, int cp, int body, bool repeat_body) {
  std::vector<cplx> out;
  std::uniform_int_distribution<int> bit(0, 1);
  for (int s = 0; s < symbols; s++) {
    std::vector<cplx> bins(64, 0);
    for (int k = -26; k <= 26; k++) {
      if (k == 0) continue;
      bins[(k + 64) % 64] = cplx(bit(rng_) ? 1 : -1, bit(rng_) ? 1 : -1) / std::sqrt(2.0);
    }
    std::vector<cplx> time = idft64(bins);
    for (int n = 0; n < cp; n++) out.push_back(time[(64 - cp % 64 + n) % 64]);
    int copies = repeat_body ? body / 64 : 1;
    for (int c = 0; c < copies; c++)
      for (int n = 0; n < 64; n++) out.push_back(time[n]);
  }
  return out;
}

// Interpolating filter: zero-stuff by `factor` and a Kaiser low-pass at the 20 MHz edge.
std::vector<cplx> Generator::upsample(const std::vector<cplx> &in, int factor) {
  static std::map<int, std::vector<double>> cache;
  auto &taps = cache[factor];
  if (taps.empty()) taps = lowpass(factor * 12, 0.5 / factor * 1.05, 8.0, (double)factor);
  const long half = (long)taps.size() / 2;
  std::vector<cplx> out(in.size() * factor);
  for (long n = 0; n < (long)out.size(); n++) {
    long lo = std::max(0L, (n - half + factor - 1) / factor);
    if (n - half < 0) lo = 0;
    long hi = std::min((long)in.size() - 1, (n + half) / factor);
    cplx acc = 0;
    for (long m = lo; m <= hi; m++) acc += in[m] * taps[n - m * factor + half];
    out[n] = acc;
  }
  return out;
}

// Complex Gaussian noise through a filter whose power response follows the mask of a PPDU of
// `subs` 20 MHz parts from 0.8 MHz inside its edge outward, scaled so that 0 dBr is the spectral
// density of a unit-power PPDU of that many legacy OFDM parts (52 subcarriers of 312.5 kHz each).
// Inside that the OFDM itself is the signal. The target is the lowest mask value within 0.3 MHz,
// so that the Blackman window, which smooths the corners of the mask, does not lift the response
// over it (at most 0.03 dB over, 0.4 dB under from 1 MHz outside the edge).
std::vector<cplx> Generator::splatter(size_t samples, int subs) {
  static std::map<int, std::vector<double>> cache;
  std::vector<double> &taps = cache[subs];
  const int half = 512;
  if (taps.empty()) {
    const int grid = 4096;
    const double density = SAMPLE_RATE / (subs * 52 * 312.5e3);
    const double inner = 10e6 * subs - 0.8e6;
    std::vector<double> amplitude(grid);
    for (int k = 0; k < grid; k++) {
      const double f = (k < grid / 2 ? k : k - grid) * SAMPLE_RATE / grid;
      double dbr = 0.0;
      for (int d = -4; d <= 4; d++) dbr = std::min(dbr, mask_dbr(std::fabs(f) + d * 75e3, subs));
      amplitude[k] = std::fabs(f) < inner ? 0.0 : std::sqrt(density * std::pow(10.0, dbr / 10.0));
    }
    taps.assign(2 * half + 1, 0.0);
    for (int n = -half; n <= half; n++) {
      double acc = 0.0;
      for (int k = 0; k < grid; k++) acc += amplitude[k] * std::cos(2.0 * PI * k * n / grid);
      const double window = 0.42 + 0.5 * std::cos(PI * n / half) + 0.08 * std::cos(2.0 * PI * n / half);
      taps[n + half] = acc / grid * window;
    }
  }
  std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
  std::vector<cplx> noise(samples + 2 * half);
  for (auto &x : noise) x = cplx(normal(rng_), normal(rng_));
  std::vector<cplx> out(samples);
  for (size_t n = 0; n < samples; n++) {
    cplx acc = 0;
    for (int t = 0; t <= 2 * half; t++) acc += noise[n + t] * taps[t];
    out[n] = acc;
  }
  return out;
}

// Apply the per-chain channel, CFO and power, and store in the waveform.
void Generator::place(Ppdu &ppdu, const std::vector<cplx> &baseband, double power_dbm,
                      const Channel &ch) {
  const int spacing = std::max(1, (int)std::lround(ch.tap_spacing_ns * 0.32));
  const int tail = (ch.taps - 1) * spacing;
  const double amplitude = std::sqrt(dbm_to_mw(power_dbm));
  std::normal_distribution<double> normal(0.0, 1.0);
  ppdu.wave.start = ppdu.start;
  ppdu.wave.chain.assign(chains_, std::vector<std::complex<float>>(baseband.size() + tail));
  for (int c = 0; c < chains_; c++) {
    // exponential profile, Rayleigh taps after a fixed first tap, unit energy per chain
    std::vector<cplx> taps(ch.taps);
    double energy = 0.0;
    for (int t = 0; t < ch.taps; t++) {
      double weight = ch.spread_ns > 0 ? std::exp(-t * ch.tap_spacing_ns / ch.spread_ns) : (t == 0);
      cplx g = t == 0 ? cplx(1.0, 0.0) : cplx(normal(rng_), normal(rng_)) / std::sqrt(2.0);
      taps[t] = g * std::sqrt(weight);
      energy += std::norm(taps[t]);
    }
    const cplx phase = std::polar(1.0, ch.phase >= 0.0 ? ch.phase : uniform(0.0, 2.0 * PI));
    for (auto &tap : taps) tap *= phase / std::sqrt(energy);
    auto &out = ppdu.wave.chain[c];
    for (size_t n = 0; n < out.size(); n++) {
      cplx acc = 0;
      for (int t = 0; t < ch.taps; t++) {
        long m = (long)n - t * spacing;
        if (m >= 0 && m < (long)baseband.size()) acc += baseband[m] * taps[t];
      }
      acc *= amplitude * std::polar(1.0, 2.0 * PI * ch.cfo_hz * (double)n / SAMPLE_RATE);
      out[n] = std::complex<float>((float)acc.real(), (float)acc.imag());
    }
  }
}

Ppdu Generator::ofdm(const PpduSpec &spec, const OperatingChannel &op, int64_t start) {
  Ppdu ppdu;
  ppdu.spec = spec;
  ppdu.start = start;
  ppdu.primary_sub = op.primary;
  const int subs = 1 << spec.bw;
  const int us = CYCLES_PER_US;
  const int s20 = 20;  // 20 Msps samples per microsecond

  // FIELD PLAN (20 Msps samples per segment, STF segments flagged)
  struct Segment { bool stf; int samples; };
  std::vector<Segment> plan;
  std::vector<FieldReport> reports;
  int t = 0;  // microseconds from the PPDU start
  auto seg = [&](bool stf, int micro) { plan.push_back({stf, micro * s20}); t += micro; };
  auto report = [&](int kind, bool relock) { reports.push_back({kind, start + (int64_t)t * us, true, relock}); };
  const int f = spec.format;
  if (f == FMT_HT_GF) {
    seg(true, 8);   // HT-GF-STF
    seg(false, 8);  // HT-LTF1
    seg(false, 8);  // HT-SIG
    report(FB_HTSIG, false);
    seg(false, 4 * (spec.ltf_symbols - 1));
  } else {
    seg(true, 8);   // L-STF
    seg(false, 8);  // L-LTF
    seg(false, 4);  // L-SIG
    report(FB_LSIG, false);
    if (f == FMT_HT_MF) {
      seg(false, 8);
      report(FB_HTSIG, true);
    } else if (f == FMT_VHT) {
      seg(false, 8);
      report(FB_VHTSIGA, true);
    } else if (f == FMT_HE_SU || f == FMT_HE_MU) {
      seg(false, 4);  // RL-SIG
      seg(false, 8);
      report(FB_HESIGA, f == FMT_HE_SU);
      if (f == FMT_HE_MU) {
        seg(false, 4 * spec.sigb_symbols);
        report(FB_HESIGB, true);
      }
    } else if (f == FMT_HE_ER_SU) {
      seg(false, 4);
      seg(false, 16);
      report(FB_HESIGA, true);
    }
    if (f != FMT_LEGACY) {
      ppdu.stf2 = start + (int64_t)t * us;
      seg(true, 4);
      ppdu.ltf2 = start + (int64_t)t * us;
      seg(false, 4 * spec.ltf_symbols);
      if (f == FMT_VHT) seg(false, 4);  // VHT-SIG-B
    }
  }
  ppdu.preamble_end = start + (int64_t)t * us;
  seg(false, 4 * spec.data_symbols);
  ppdu.end = start + (int64_t)t * us;
  ppdu.reports = reports;

  // BASEBAND PER 20 MHZ SUBCHANNEL
  int block = spec.subchannel >= 0 ? spec.subchannel : (op.primary / subs) * subs;
  const size_t total = (size_t)t * us;
  const bool per_sub = (int)spec.sub_dbm.size() >= subs;
  std::vector<cplx> baseband(total, 0);
  for (int j = 0; j < subs; j++) {
    std::vector<cplx> seq;
    for (const Segment &segment : plan) {
      if (segment.samples == 0) continue;
      std::vector<cplx> part = segment.stf ? stf20(segment.samples)
                                           : ofdm_symbols20(segment.samples / 80, 16, 64, false);
      if (!segment.stf && segment.samples % 80) part.resize(segment.samples);
      // L-LTF: 1.6 us guard and two copies of one symbol
      if (!segment.stf && segment.samples == 160 && &segment == &plan[1])
        part = ofdm_symbols20(1, 32, 128, true);
      for (auto &x : part) x *= gamma_rotation(spec.bw, j);
      seq.insert(seq.end(), part.begin(), part.end());
    }
    std::vector<cplx> up = upsample(seq, 16);
    double gain = 1.0;
    if (per_sub) {
      double energy = 0.0;
      for (size_t n = 0; n < total && n < up.size(); n++) energy += std::norm(up[n]);
      gain = std::sqrt(dbm_to_mw(spec.sub_dbm[j]) * (double)total / energy);
    }
    const double fc = op.sub_center_hz(block + j);
    for (size_t n = 0; n < total && n < up.size(); n++)
      baseband[n] += gain * up[n] * std::polar(1.0, 2.0 * PI * fc * (double)n / SAMPLE_RATE);
  }

  // unit mean power over the PPDU, or each part at its own power
  if (per_sub && spec.at_mask) throw std::invalid_argument("splatter at the transmit mask needs one PPDU power");
  if (per_sub) {
    place(ppdu, baseband, 0.0, spec.channel);
    return ppdu;
  }
  double energy = 0.0;
  for (auto &x : baseband) energy += std::norm(x);
  const double scale = 1.0 / std::sqrt(energy / (double)total);
  for (auto &x : baseband) x *= scale;
  if (spec.at_mask) {
    std::vector<cplx> splash = splatter(total, subs);
    const double fc = (op.sub_center_hz(block) + op.sub_center_hz(block + subs - 1)) / 2.0;
    for (size_t n = 0; n < total; n++) baseband[n] += splash[n] * std::polar(1.0, 2.0 * PI * fc * (double)n / SAMPLE_RATE);
  }
  place(ppdu, baseband, spec.power_dbm, spec.channel);
  return ppdu;
}

// DSSS PPDU, Barker-11 spread and scrambled. The long preamble runs at 1 Mbps DBPSK throughout.
// The short one has 56 SYNC bits, the reversed SFD and its header and PSDU at 2 Mbps DQPSK.
Ppdu Generator::dsss(const PpduSpec &spec, const OperatingChannel &op, int64_t start) {
  Ppdu ppdu;
  ppdu.spec = spec;
  ppdu.spec.format = FMT_DSSS;
  ppdu.start = start;
  ppdu.primary_sub = op.primary;
  const int us = CYCLES_PER_US;
  const bool shortp = spec.dsss_short;

  std::vector<int> bits(shortp ? 56 : 128, shortp ? 0 : 1);
  const uint16_t sfd = shortp ? 0x05CF : 0xF3A0;
  for (int b = 0; b < 16; b++) bits.push_back((sfd >> b) & 1);
  std::uniform_int_distribution<int> bit(0, 1);
  for (int b = 0; b < 48; b++) bits.push_back(bit(rng_));
  for (int b = 0; b < 8 * spec.data_symbols; b++) bits.push_back(bit(rng_));

  // scrambler z^-7 + z^-4 + 1, seeded for the preamble type
  int state = shortp ? 0x6C : 0x1B;
  std::vector<int> scrambled;
  for (int b : bits) {
    int feedback = ((state >> 3) ^ (state >> 6)) & 1;
    int out = b ^ feedback;
    state = ((state << 1) | out) & 0x7F;
    scrambled.push_back(out);
  }

  // phase change of every 1 us symbol: DBPSK, then Gray-coded DQPSK on bit pairs
  std::vector<double> turn;
  const size_t slow = shortp ? 72 : bits.size();
  for (size_t b = 0; b < slow; b++) turn.push_back(scrambled[b] ? PI : 0.0);
  for (size_t b = slow; b + 1 < bits.size(); b += 2) {
    const int dibit = scrambled[b] | (scrambled[b + 1] << 1);
    static const double kDqpsk[4] = {0.0, PI / 2, 3 * PI / 2, PI};
    turn.push_back(kDqpsk[dibit]);
  }

  const size_t total = turn.size() * (size_t)us;
  std::vector<cplx> rect(total);
  double phase = 0.0;
  int last_bit = -1;
  for (size_t n = 0; n < total; n++) {
    int chip = (int)((double)n * 11e6 / SAMPLE_RATE);
    int symbol = chip / 11;
    if (symbol != last_bit) {
      phase += turn[symbol];
      last_bit = symbol;
    }
    rect[n] = std::polar((double)BARKER[chip % 11], phase);
  }

  // spectral shaping, 11 MHz main lobe cut at about 9 MHz, or raised-cosine chips
  static const std::vector<double> shape = lowpass(160, 9e6 / SAMPLE_RATE, 6.0, 1.0);
  const int half = (int)shape.size() / 2;
  const double fc = op.sub_center_hz(op.primary);
  const double rolloff = spec.dsss_rolloff;
  auto raised_cosine = [rolloff](double t) {
    const double sinc = std::fabs(t) < 1e-9 ? 1.0 : std::sin(PI * t) / (PI * t);
    const double edge = 2.0 * rolloff * t;
    if (std::fabs(std::fabs(edge) - 1.0) < 1e-9) return PI / 4.0 * sinc;
    return sinc * std::cos(PI * rolloff * t) / (1.0 - edge * edge);
  };
  std::vector<cplx> baseband(total);
  for (size_t n = 0; n < total; n++) {
    cplx acc = 0;
    if (rolloff > 0.0) {
      // chips within 8 chip periods each side, each at its own instant
      const double at = (double)n * 11e6 / SAMPLE_RATE;
      const long chips = (long)(turn.size() * 11);
      for (long k = (long)at - 8; k <= (long)at + 8; k++) {
        if (k < 0 || k >= chips) continue;
        const long m = std::min((long)total - 1, (long)std::ceil((double)k * SAMPLE_RATE / 11e6));
        acc += rect[m] * raised_cosine(at - (double)k);
      }
    } else {
      for (int k = -half; k <= half; k++) {
        long m = (long)n - k;
        if (m >= 0 && m < (long)total) acc += rect[m] * shape[k + half];
      }
    }
    baseband[n] = acc * std::polar(1.0, 2.0 * PI * fc * (double)n / SAMPLE_RATE);
  }
  double energy = 0.0;
  for (auto &x : baseband) energy += std::norm(x);
  const double scale = 1.0 / std::sqrt(energy / (double)total);
  for (auto &x : baseband) x *= scale;

  const int64_t sfd_end = shortp ? 72 : 144, hdr_end = shortp ? 96 : 192;
  ppdu.reports.push_back({FB_SFD, start + sfd_end * us, true, false});
  ppdu.reports.push_back({FB_HDR, start + hdr_end * us, true, false});
  ppdu.preamble_end = start + hdr_end * us;
  ppdu.end = start + (int64_t)total;
  place(ppdu, baseband, spec.power_dbm, spec.channel);
  return ppdu;
}

Waveform Generator::wander(const OperatingChannel &op, int subchannel,
                           const std::vector<double> &dbm_per_us, int64_t start) {
  const int us = CYCLES_PER_US;
  const int micro = (int)dbm_per_us.size();
  std::vector<cplx> seq = ofdm_symbols20((micro + 3) / 4 + 1, 16, 64, false);
  seq.resize((size_t)micro * 20);
  std::vector<cplx> up = upsample(seq, 16);
  double energy = 0.0;
  for (auto &x : up) energy += std::norm(x);
  const double scale = 1.0 / std::sqrt(energy / (double)up.size());
  Waveform wave;
  wave.start = start;
  wave.chain.assign(chains_, std::vector<std::complex<float>>(up.size()));
  const double fc = op.sub_center_hz(subchannel);
  for (int c = 0; c < chains_; c++) {
    const cplx phase = std::polar(1.0, uniform(0.0, 2.0 * PI));
    for (size_t n = 0; n < up.size(); n++) {
      // envelope interpolated between microsecond points
      double pos = (double)n / us;
      int i = std::min((int)pos, micro - 1);
      int j = std::min(i + 1, micro - 1);
      double frac = pos - i;
      double dbm = dbm_per_us[i] * (1 - frac) + dbm_per_us[j] * frac;
      cplx x = up[n] * scale * std::sqrt(dbm_to_mw(dbm)) * phase *
               std::polar(1.0, 2.0 * PI * fc * (double)n / SAMPLE_RATE);
      wave.chain[c][n] = std::complex<float>((float)x.real(), (float)x.imag());
    }
  }
  return wave;
}

Waveform Generator::tone(double freq_hz, double power_dbm, int64_t start, int64_t cycles) {
  Waveform wave;
  wave.start = start;
  wave.chain.assign(chains_, std::vector<std::complex<float>>(cycles));
  const double amplitude = std::sqrt(dbm_to_mw(power_dbm));
  for (int c = 0; c < chains_; c++) {
    const double phase = uniform(0.0, 2.0 * PI);
    for (int64_t n = 0; n < cycles; n++) {
      cplx x = std::polar(amplitude, phase + 2.0 * PI * freq_hz * (double)n / SAMPLE_RATE);
      wave.chain[c][n] = std::complex<float>((float)x.real(), (float)x.imag());
    }
  }
  return wave;
}

Waveform Generator::interferer(const Interferer &spec, int64_t start, int64_t cycles) {
  if (spec.kind == Interferer::CW) return tone(spec.freq_hz, spec.power_dbm, start, cycles);
  const int factor = std::max(16, (int)std::lround(SAMPLE_RATE / spec.rate_hz));
  std::uniform_int_distribution<int> bit(0, 1);
  Waveform wave;
  wave.start = start;
  wave.chain.assign(chains_, std::vector<std::complex<float>>(cycles));
  std::vector<cplx> symbols((size_t)(cycles / factor + 2));
  for (auto &x : symbols) x = cplx(bit(rng_) ? 1 : -1, bit(rng_) ? 1 : -1) / std::sqrt(2.0);
  std::vector<cplx> up = upsample(symbols, factor);
  double energy = 0.0;
  for (int64_t n = 0; n < cycles; n++) energy += std::norm(up[n]);
  const double amplitude = std::sqrt(dbm_to_mw(spec.power_dbm) * (double)cycles / energy);
  for (int c = 0; c < chains_; c++) {
    const cplx phase = std::polar(amplitude, uniform(0.0, 2.0 * PI));
    for (int64_t n = 0; n < cycles; n++) {
      cplx x = phase * up[n] * std::polar(1.0, 2.0 * PI * spec.freq_hz * (double)n / SAMPLE_RATE);
      wave.chain[c][n] = std::complex<float>((float)x.real(), (float)x.imag());
    }
  }
  return wave;
}
