// Unit testbench of gdf_ofd: detection, false alarms, restart and gain steps with four chains.
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "Vgdf_ofd.h"
#include "det_bench.h"
#include "det_stim.h"
#include "verilated.h"

using det::cplx;
using det::fail;
using det::pass;
using det::pct;
using det::wave;

namespace {

constexpr int kChains = 4;
constexpr int kPeriod = 16;
constexpr int kStfPeriod = 16;  // samples
constexpr int kMeasLat = 130;  // GDF_MEAS_LAT
// Output centres disturbed by a gain step at the ADC, from scripts/meas_step_span.py
constexpr int kStepPre = 41;
constexpr int kStepPost = 39;
constexpr int kPipe = 18;  // meas_valid to detect, from the design notes
constexpr uint64_t kWatchdog = 60000000;
constexpr double kCfoMax = 200e3;

uint32_t g_mask = 0xF;  // active chains, 0x1 for the one-chain tests

struct Sim : det::Bench<Vgdf_ofd, kChains, kPeriod, kWatchdog> {
  Sim() {
    m->cfg_chain_mask = g_mask;
    m->cfg_ofd_win = 16;
    m->cfg_ofd_plateau = 8;
    m->cfg_ofd_peaks = 2;
    m->cfg_ofd_thresh = 64;
    m->cfg_ofd_xthresh = 64;
    m->cfg_ofd_thresh_one = 128;
    m->cfg_tmpl_miss = 4;
    m->cfg_ofd_tmpl[0] = 0xF7CF0A22u;
    m->cfg_ofd_tmpl[1] = 0x0ACFF705u;
    m->cfg_ofd_tmpl[2] = 0x7FFCA022u;
    m->cfg_ofd_tmpl[3] = 0xA0FC7F50u;
    leave_reset();
  }
};

using Scene = det::Scene<kChains>;

// STF after a noise lead of random length, 10 dB SNR, four chains with different gains.
int test_detect(const char* name, double snr_db, int packets) {
  Sim sim;
  Scene sc(0x0fd1, kCfoMax);
  wave stf = det::legacy_stf();
  const double budget = (16 + 16 + 8) * kPeriod + kPipe;  // lag, window and plateau
  std::vector<double> lat;
  int missed = 0, late = 0, early = 0;
  for (int p = 0; p < packets; ++p) {
    sc.draw(2000);
    wave sig = stf;
    wave more = det::ofdm_symbols(4, sc.rng);
    sig.insert(sig.end(), more.begin(), more.end());
    int lead = 24 + static_cast<int>(sc.rng() % 57);
    wave w[kChains];
    det::build(sc, sig, lead, 0, snr_db, w);
    sim.restart();
    int rises0 = sim.rises;
    uint64_t stf_start = 0;
    for (size_t n = 0; n < w[0].size(); ++n) {
      uint64_t t = sim.sample_at(w, n);
      if (static_cast<int>(n) == lead) stf_start = t;
    }
    if (sim.rises == rises0) {
      ++missed;
      continue;
    }
    double l = static_cast<double>(sim.last_rise - 1) - static_cast<double>(stf_start);
    if (sim.last_rise - 1 < static_cast<int64_t>(stf_start)) ++early;
    if (l > budget) ++late;
    lat.push_back(l);
  }
  std::printf("%s: packets %d, missed %d, early %d, beyond %.0f cycles %d\n", name, packets, missed, early,
              budget, late);
  std::printf("%s: latency from first STF sample, cycles: min %.0f median %.0f p99 %.0f max %.0f\n", name,
              pct(lat, 0), pct(lat, 0.5), pct(lat, 0.99), pct(lat, 1.0));
  if (missed + early + late > packets / 100) return fail(name, "fewer than 99% detected within the budget");
  return pass(name);
}

// STF already on the air at the restart: 1.6 us from the first clean sample, one STF period for
// every template peak after the first, since PEAKS counts peaks at 16-sample spacing, plus the pipeline.
int test_at_restart(const char* name, int peaks) {
  Sim sim;
  sim.m->cfg_ofd_peaks = peaks;
  Scene sc(0x0fd2, kCfoMax);
  wave stf = det::legacy_stf();
  const double budget = (32 + kStfPeriod * (peaks - 1)) * kPeriod + kPipe;
  std::vector<double> lat;
  int bad = 0;
  const int trials = 100;
  for (int p = 0; p < trials; ++p) {
    sc.draw(2000);
    wave w[kChains];
    det::build(sc, stf, 0, 0, 10.0, w);
    sim.restart();
    int rises0 = sim.rises;
    int skip = 4 + static_cast<int>(sc.rng() % 40);
    uint64_t first = 0;
    for (int n = skip; n < 160; ++n) {
      uint64_t t = sim.sample_at(w, n);
      if (n == skip) first = t;
    }
    if (sim.rises == rises0) {
      ++bad;
      continue;
    }
    double l = static_cast<double>(sim.last_rise - 1) - static_cast<double>(first);
    if (l > budget) ++bad;
    lat.push_back(l);
  }
  std::printf("%s: trials %d, missed or beyond %.0f cycles %d\n", name, trials, budget, bad);
  std::printf("%s: latency from first post-restart sample, cycles: min %.0f median %.0f max %.0f\n", name,
              pct(lat, 0), pct(lat, 0.5), pct(lat, 1.0));
  if (bad > trials / 100) return fail(name, "detection not within the budget");
  return pass(name);
}

// Restart with the STF on the air at the template phase, so the first full template window after
// the restart, ending at post-restart sample 15, is aligned. With PEAKS = 2 its peak and the next
// one at sample 31 give the hit, so detect rises 17 cycles after the meas_valid of sample 31.
int test_aligned_restart(const char* name) {
  Sim sim;
  sim.m->cfg_ofd_peaks = 2;
  Scene sc(0x0fd8, kCfoMax);
  wave stf = det::legacy_stf();
  const double expect = 31 * kPeriod + kPipe - 1;
  int missed = 0, off = 0;
  std::vector<double> lat;
  const int trials = 100;
  // The rho change out of reset reads as a gain write, so its taint span is let pass first.
  for (int k = 0; k < 200; ++k) sim.tick();
  for (int p = 0; p < trials; ++p) {
    sc.draw(2000);
    wave w[kChains];
    det::build(sc, stf, 0, 0, 20.0, w);
    sim.restart();
    int rises0 = sim.rises;
    int skip = kStfPeriod * (1 + static_cast<int>(sc.rng() % 4));
    uint64_t first = 0;
    for (int n = skip; n < 160; ++n) {
      uint64_t t = sim.sample_at(w, n);
      if (n == skip) first = t;
    }
    if (sim.rises == rises0) {
      ++missed;
      continue;
    }
    double l = static_cast<double>(sim.last_rise - 1) - static_cast<double>(first);
    if (l != expect) ++off;
    lat.push_back(l);
  }
  std::printf("%s: trials %d, missed %d, not at %.0f cycles %d\n", name, trials, missed, expect, off);
  std::printf("%s: latency from first post-restart sample, cycles: min %.0f median %.0f max %.0f\n", name,
              pct(lat, 0), pct(lat, 0.5), pct(lat, 1.0));
  if (missed + off > 0) return fail(name, "detection not at post-restart sample 31");
  return pass(name);
}

// Reset is the first restart: the chains leave it with every sum, count, history and flag as after
// a flush. With enable high throughout there is no flush, and an STF aligned to the template phase
// from the first sample after reset must be detected at sample 31 exactly, as after a restart.
int test_from_reset(const char* name) {
  Scene sc(0x0fd9, kCfoMax);
  wave stf = det::legacy_stf();
  const double expect = 31 * kPeriod + kPipe - 1;
  int missed = 0, off = 0;
  std::vector<double> lat;
  const int trials = 20;
  for (int p = 0; p < trials; ++p) {
    Sim sim;
    sim.m->cfg_ofd_peaks = 2;
    // The rho change out of reset reads as a gain write, so its taint span is let pass first.
    for (int k = 0; k < 200; ++k) sim.tick();
    sc.draw(2000);
    wave w[kChains];
    det::build(sc, stf, 0, 0, 20.0, w);
    int skip = kStfPeriod * (1 + static_cast<int>(sc.rng() % 4));
    uint64_t first = 0;
    for (int n = skip; n < 160; ++n) {
      uint64_t t = sim.sample_at(w, n);
      if (n == skip) first = t;
    }
    if (sim.rises == 0) {
      ++missed;
      continue;
    }
    double l = static_cast<double>(sim.last_rise - 1) - static_cast<double>(first);
    if (l != expect) ++off;
    lat.push_back(l);
  }
  std::printf("%s: trials %d from reset without a flush, missed %d, not at %.0f cycles %d\n", name, trials,
              missed, expect, off);
  std::printf("%s: latency from the first sample after reset, cycles: min %.0f median %.0f max %.0f\n", name,
              pct(lat, 0), pct(lat, 0.5), pct(lat, 1.0));
  if (missed + off > 0) return fail(name, "detection not at sample 31 after reset");
  return pass(name);
}

int test_noise(const char* name, uint64_t cycles, int peaks) {
  Sim sim;
  sim.m->cfg_ofd_peaks = peaks;
  return det::noise_test(name, sim, 0x0fd3, cycles);
}

// DSSS at 10 dB SNR must not read as OFDM.
int test_dsss_reject(const char* name) {
  Sim sim;
  Scene sc(0x0fd4, kCfoMax);
  int hits = 0;
  const int packets = 100;
  for (int p = 0; p < packets; ++p) {
    sc.draw(2000);
    wave sig = det::dsss_dbpsk(40, sc.rng, (sc.rng() % 11) * 0.1);
    wave w[kChains];
    det::build(sc, sig, 10, 0, 10.0, w);
    sim.restart();
    int r0 = sim.rises;
    for (size_t n = 0; n < w[0].size(); ++n) sim.sample_at(w, n);
    if (sim.rises != r0) ++hits;
  }
  std::printf("%s: %d DSSS packets of 40 us, OFDM detects %d\n", name, packets, hits);
  if (hits > packets / 100) return fail(name, "DSSS detected as OFDM");
  return pass(name);
}

// Restart, clear and enable low drop detect at once, and detection restarts from scratch.
int test_restart(const char* name) {
  Sim sim;
  Scene sc(0x0fd5, kCfoMax);
  sc.draw(2000);
  wave stf = det::legacy_stf();
  wave sig;
  for (int i = 0; i < 4; ++i) sig.insert(sig.end(), stf.begin(), stf.end());
  wave w[kChains];
  det::build(sc, sig, 0, 0, 20.0, w);
  sim.restart();
  size_t n = 0;
  auto feed = [&](bool rs) { return sim.sample_at(w, n++ % w[0].size(), rs); };
  while (n < 100 && !sim.m->detect) feed(false);
  if (!sim.m->detect) return fail(name, "no detection on a clean STF");
  // Restart in the meas_valid cycle: that sample is dropped and detect falls.
  uint64_t t0 = sim.cyc;
  sim.m->restart = 1;
  sim.tick();
  sim.m->restart = 0;
  if (sim.m->detect) return fail(name, "detect still high after restart");
  for (int k = 1; k < kPeriod; ++k) sim.tick();
  // Earliest detection is at post-restart sample 31.
  int r0 = sim.rises;
  uint64_t first = 0;
  int count = 0;
  while (sim.rises == r0 && count < 120) {
    uint64_t t = feed(false);
    if (count == 0) first = t;
    ++count;
  }
  if (sim.rises == r0) return fail(name, "no detection after restart");
  double l = static_cast<double>(sim.last_rise - 1) - static_cast<double>(first);
  std::printf("%s: re-detect %.0f cycles after the first post-restart sample\n", name, l);
  if (l < 31 * kPeriod) return fail(name, "detected before 31 post-restart samples");
  (void)t0;
  // Clear behaves the same.
  sim.m->clear = 1;
  sim.tick();
  sim.m->clear = 0;
  if (sim.m->detect) return fail(name, "detect still high after clear");
  // Enable low holds detect low on a clean STF.
  sim.m->enable = 0;
  for (int k = 0; k < 200; ++k) {
    feed(false);
    if (sim.m->detect) return fail(name, "detect high with enable low");
  }
  sim.m->enable = 1;
  r0 = sim.rises;
  count = 0;
  while (sim.rises == r0 && count < 120) {
    feed(false);
    ++count;
  }
  if (sim.rises == r0) return fail(name, "no detection after enable");
  return pass(name);
}

// Gain write during the STF: settle pulse and rho change on every chain. The leg samples whose
// centre falls inside the step span around the settle are garbage, and the 64 cycles beyond it on
// either side carry an error of -20 dB of the step. With `coarse` a restart comes one cycle ahead
// of the strobe and every sample taken at the old gain is garbage, as after a saturation.
int test_gain_step(const char* name, int step_db, int write_sample, bool coarse, double budget) {
  Sim sim;
  Scene sc(0x0fd6 + static_cast<uint64_t>(step_db + 100) + (coarse ? 7 : 0) + 31 * write_sample, kCfoMax);
  wave stf = det::legacy_stf();
  const int trials = 50;
  const int settle = 64;
  const int64_t edge = 64;
  int missed = 0, late = 0;
  std::vector<double> lat;
  for (int p = 0; p < trials; ++p) {
    sc.draw(1500);
    for (int c = 0; c < kChains; ++c) sim.rho[c] = 60;
    sim.drive_rho();
    wave sig = stf;
    wave more = det::ofdm_symbols(2, sc.rng);
    sig.insert(sig.end(), more.begin(), more.end());
    int lead = 30;
    wave w[kChains];
    det::build(sc, sig, lead, 0, 10.0, w);
    sim.restart();
    int r0 = sim.rises;
    int64_t base = static_cast<int64_t>(sim.cyc);
    // The strobe falls at the ADC time of the centre of STF sample write_sample.
    int64_t strobe = base + static_cast<int64_t>((lead + write_sample) * kPeriod) - kMeasLat;
    int64_t span_lo = strobe - kStepPre;
    int64_t span_hi = strobe + settle + kStepPost;
    uint64_t stf_start = 0;
    double g = std::pow(10.0, step_db / 20.0);
    double err = 0.1 * std::fabs(g - 1.0);
    std::uniform_real_distribution<double> junk(-20000, 20000);
    std::uniform_real_distribution<double> turn(0, 2 * det::kPi);
    for (size_t n = 0; n < w[0].size(); ++n) {
      int64_t t = static_cast<int64_t>(sim.cyc);
      int64_t centre = t - kMeasLat;
      cplx x[kChains];
      for (int c = 0; c < kChains; ++c) {
        if (centre >= span_lo && centre <= span_hi) {
          x[c] = cplx(junk(sc.rng), junk(sc.rng));
        } else if (centre > span_hi) {
          x[c] = w[c][n] * g;
          if (centre <= span_hi + edge) x[c] += std::abs(w[c][n]) * err * std::polar(1.0, turn(sc.rng));
        } else if (coarse) {
          x[c] = cplx(junk(sc.rng) > 0 ? 32767 : -32767, junk(sc.rng) > 0 ? 32767 : -32767);
        } else {
          x[c] = w[c][n];
          if (centre >= span_lo - edge) x[c] += std::abs(w[c][n]) * err * std::polar(1.0, turn(sc.rng));
        }
      }
      // Strobe and rho change when the cycle count reaches the strobe.
      if (t <= strobe && strobe < t + kPeriod) {
        int64_t d = strobe - t;
        sim.present(x);
        for (int64_t k = 0; k < kPeriod; ++k) {
          sim.m->meas_valid = (k == 0);
          sim.m->restart = (coarse && k + 1 == d) ? 1 : 0;
          if (k == d) {
            for (int c = 0; c < kChains; ++c) sim.rho[c] = 60 + step_db;
            sim.drive_rho();
            sim.settle_end = sim.cyc + settle;
          }
          sim.tick();
        }
        sim.m->meas_valid = 0;
        sim.m->restart = 0;
      } else {
        sim.sample(x, coarse && t + kPeriod - 1 == strobe);
      }
      if (static_cast<int>(n) == lead) stf_start = static_cast<uint64_t>(t);
    }
    if (sim.rises == r0 || sim.last_rise - 1 >= static_cast<int64_t>(stf_start + 160 * kPeriod)) {
      ++missed;
      continue;
    }
    double l = static_cast<double>(sim.last_rise - 1) - static_cast<double>(stf_start);
    if (l > budget) ++late;
    lat.push_back(l);
  }
  std::printf("%s: %+d dB write at STF sample %d%s, trials %d, not detected inside the STF %d, beyond %.0f cycles %d\n",
              name, step_db, write_sample, coarse ? " with a restart" : "", trials, missed, budget, late);
  std::printf("%s: latency from first STF sample, cycles: min %.0f median %.0f max %.0f\n", name, pct(lat, 0),
              pct(lat, 0.5), pct(lat, 1.0));
  if (missed > trials / 50) return fail(name, "detection lost across the gain write");
  if (late > trials / 50) return fail(name, "detection later than the budget");
  return pass(name);
}

// Runs one sample period with a gain write on the chains of the settle mask, every chain unless
// set, its strobe d cycles after the meas_valid.
void sample_with_write(Sim& sim, const cplx* x, int64_t d, int rho, int settle) {
  sim.present(x);
  for (int64_t k = 0; k < kPeriod; ++k) {
    sim.m->meas_valid = (k == 0);
    if (k == d) {
      for (int c = 0; c < kChains; ++c)
        if (sim.settle_mask >> c & 1) sim.rho[c] = rho;
      sim.drive_rho();
      sim.settle_end = sim.cyc + settle;
    }
    sim.tick();
  }
  sim.m->meas_valid = 0;
}

// Sample of a gain write and its strobe offset d after that sample's meas_valid. The blank starts
// DET_LEAD cycles after the strobe, at d + 89 after the meas_valid, and d is drawn so that
// first_blank is the first blanked sample.
struct WritePlace {
  int sample;
  int64_t d;
};

WritePlace place_write(Scene& sc, int first_blank) {
  const int64_t lead = kMeasLat - kStepPre;
  const int64_t periods = (lead + kPeriod - 1) / kPeriod;
  const int64_t slack = periods * kPeriod - lead;
  const int64_t d = slack - static_cast<int64_t>(sc.rng() % static_cast<uint64_t>(slack + 1));
  return {first_blank - static_cast<int>(periods), d};
}

// An STF cut after post-restart sample 20 leaves five terms in the window, and a fine write blanks
// samples 21 to 29 or 30, after which the leg reads zero. The held sums pass the plateau test on
// every blanked sample, so a run counted there would reach PLATEAU at sample 30, where the aligned
// peak of sample 15 is still 15 samples old. A blanked sample enters no term and must not count,
// and nothing after the blank can be detected. With `one_chain` the write and its blank fall on one
// active chain only, chain p mod 4 in trial p, while the others take new zero terms. The sample
// still lacks a new term on that chain, so it must not count either.
int test_blank_plateau(const char* name, bool one_chain = false) {
  Sim sim;
  sim.m->cfg_ofd_peaks = 1;
  Scene sc(0x0fda, kCfoMax);
  wave stf = det::legacy_stf();
  const int trials = 50;
  const int settle = 64;
  int hits = 0;
  // The rho change out of reset reads as a gain write, so its taint span is let pass first.
  for (int k = 0; k < 200; ++k) sim.tick();
  for (int p = 0; p < trials; ++p) {
    sc.draw(2000);
    wave w[kChains];
    det::build(sc, stf, 0, 0, 20.0, w);
    for (int k = 0; k < 400; ++k) sim.tick();
    sim.restart();
    int r0 = sim.rises;
    int skip = kStfPeriod * (1 + static_cast<int>(sc.rng() % 4));
    const WritePlace place = place_write(sc, 21);
    const int write_sample = place.sample;
    const int64_t d = place.d;
    const int rho = ((one_chain ? p / kChains : p) & 1) ? 60 : 54;
    cplx silence[kChains];
    for (int n = 0; n < 64; ++n) {
      cplx x[kChains];
      for (int c = 0; c < kChains; ++c) x[c] = (n <= 20) ? w[c][skip + n] : silence[c];
      if (n == write_sample) {
        sim.settle_mask = one_chain ? 1u << (p % kChains) : 0xFu;
        sample_with_write(sim, x, d, rho, settle);
      } else {
        sim.sample(x);
      }
    }
    if (sim.rises != r0) ++hits;
  }
  std::printf("%s: %d STFs cut at post-restart sample 20, write blanking samples 21 to 29 or 30 on %s, detects %d\n",
              name, trials, one_chain ? "one chain" : "every chain", hits);
  if (hits > 0) return fail(name, "a window held through a blank counted as a plateau");
  return pass(name);
}

// A fine write on chain 0 alone, with the STF on the air at a restart at the template phase and
// PEAKS = 1, placed as in the test above so that its blank covers samples 10 to 18 or 19 of chain 0.
// The other chains go on adding terms. On chain 0 terms 20 to 25 pair with clean samples, terms 26
// to 31 have a blanked partner 16 samples back and none 32 back, since that one comes before the
// restart, and from term 32 on the partner is clean again. The plateau is first evaluated at sample
// 23, and a sample without a new term on every active chain is not evaluated, so the run is 3 after
// sample 25 and reaches 8 at sample 36. The template of chain 0 holds at most 4 blanked samples at
// sample 31 and 6 at sample 15, so the one hit is the aligned peak of sample 31, and detection is
// at sample 36. Were samples 26 to 31 counted, the run would reach 8 at sample 30 and detection
// would come with the peak at sample 31.
int test_blank_one_chain(const char* name) {
  Sim sim;
  sim.m->cfg_ofd_peaks = 1;
  sim.settle_mask = 0x1;
  Scene sc(0x0fdb, kCfoMax);
  wave stf = det::legacy_stf();
  const int trials = 50;
  const int settle = 64;
  const int first_blank = 10, expect = 36;
  int missed = 0, early = 0, off = 0;
  std::vector<double> at;
  // The rho change out of reset reads as a gain write, so its taint span is let pass first.
  for (int k = 0; k < 200; ++k) sim.tick();
  for (int p = 0; p < trials; ++p) {
    sc.draw(2000);
    wave w[kChains];
    det::build(sc, stf, 0, 0, 20.0, w);
    sim.rho[0] = 60;
    sim.drive_rho();
    for (int k = 0; k < 400; ++k) sim.tick();
    sim.restart();
    int r0 = sim.rises;
    int skip = kStfPeriod * (1 + static_cast<int>(sc.rng() % 4));
    const WritePlace place = place_write(sc, first_blank);
    const int write_sample = place.sample;
    const int64_t d = place.d;
    const int step = (p & 1) ? 6 : -6;
    const double g = std::pow(10.0, step / 20.0);
    uint64_t first = 0;
    for (int n = 0; n < 64; ++n) {
      cplx x[kChains];
      // chain 0 at the new gain from its first blanked sample
      for (int c = 0; c < kChains; ++c) x[c] = w[c][skip + n] * ((c == 0 && n >= first_blank) ? g : 1.0);
      uint64_t t = sim.cyc;
      if (n == write_sample) {
        sample_with_write(sim, x, d, 60 + step, settle);
      } else {
        sim.sample(x);
      }
      if (n == 0) first = t;
    }
    if (sim.rises == r0) {
      ++missed;
      continue;
    }
    const double sample = (static_cast<double>(sim.last_rise - 1) - static_cast<double>(first) - (kPipe - 1)) / kPeriod;
    if (sample < expect) ++early;
    if (sample != expect) ++off;
    at.push_back(sample);
  }
  std::printf("%s: %d STFs with a write on chain 0 blanking samples %d to %d or %d, missed %d, before sample %d %d, "
              "not at sample %d %d\n",
              name, trials, first_blank, first_blank + 8, first_blank + 9, missed, expect, early, expect, off);
  std::printf("%s: detection at post-restart sample: min %.2f median %.2f max %.2f\n", name, pct(at, 0), pct(at, 0.5),
              pct(at, 1.0));
  if (early > 0) return fail(name, "plateau run counted samples without a term on chain 0");
  if (missed + off > 0) return fail(name, "detection not at sample 36");
  return pass(name);
}

int test_full_rate(const char* name) {
  Sim sim;
  return det::full_rate_test(name, sim, 0x0fd7);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string t = (argc > 1) ? argv[1] : "";
  if (t == "ofd_detect_10db") return test_detect(t.c_str(), 10.0, 300);
  if (t == "ofd_detect_20db") return test_detect(t.c_str(), 20.0, 100);
  if (t == "ofd_at_restart") return test_at_restart(t.c_str(), 2);
  if (t == "ofd_at_restart_k1") return test_at_restart(t.c_str(), 1);
  if (t == "ofd_aligned_restart") return test_aligned_restart(t.c_str());
  if (t == "ofd_from_reset") return test_from_reset(t.c_str());
  if (t == "ofd_noise") return test_noise(t.c_str(), 3200000, 2);
  if (t == "ofd_noise_k1") return test_noise(t.c_str(), 3200000, 1);
  if (t == "ofd_dsss_reject") return test_dsss_reject(t.c_str());
  if (t == "ofd_restart") return test_restart(t.c_str());
  if (t == "ofd_gain_down") return test_gain_step(t.c_str(), -12, 8, false, 160 * kPeriod);
  if (t == "ofd_gain_up") return test_gain_step(t.c_str(), 9, 8, false, 160 * kPeriod);
  if (t == "ofd_gain_down_mid") return test_gain_step(t.c_str(), -12, 24, false, 48 * kPeriod + kPipe);
  if (t == "ofd_gain_up_mid") return test_gain_step(t.c_str(), 9, 24, false, 48 * kPeriod + kPipe);
  if (t == "ofd_coarse_restart") return test_gain_step(t.c_str(), -24, 8, true, 160 * kPeriod);
  if (t == "ofd_full_rate") return test_full_rate(t.c_str());
  if (t == "ofd_blank_plateau") return test_blank_plateau(t.c_str());
  if (t == "ofd_blank_one_chain") return test_blank_one_chain(t.c_str());
  if (t == "ofd_blank_plateau_chain") return test_blank_plateau(t.c_str(), true);
  // one active chain, which takes the one-chain plateau threshold
  g_mask = 0x1;
  if (t == "ofd_detect_10db_one") return test_detect(t.c_str(), 10.0, 300);
  if (t == "ofd_noise_one") return test_noise(t.c_str(), 3200000, 1);
  if (t == "ofd_dsss_reject_one") return test_dsss_reject(t.c_str());
  std::printf("FAIL %s: unknown test\n", t.c_str());
  return 1;
}
