// Unit testbench of gdf_ofd: detection, false alarms, restart and gain steps with four chains.
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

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
// Settle mask of the design notes: a cluster of events e1 to e2 blanks the samples whose
// meas_valid falls in cycles e1 + kLead to e2 + kTail
constexpr int kLead = kMeasLat - kStepPre;  // DET_LEAD
constexpr int kTail = kMeasLat + 40;  // DET_TAIL
constexpr int kLag = 16;  // samples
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

// DETECTION RULE
// The sample at which detect must rise after a restart, worked out from the plateau and peak rules
// of the interface specification and the design notes. The bench states which samples are clean,
// where the template phase lies and where the plateau test passes, and the rest follows from the
// rules alone.
struct Rule {
  // WIN, PLATEAU, PEAKS, TMPL_MISS and CHAIN_MASK as the bench sets them
  int win = 16;
  int plateau = 8;
  int peaks = 2;
  int miss = 4;
  uint32_t mask = 0xF;
  int phase = 15;  // template windows ending at phase + 16k, k >= 0, are aligned and peak when evaluated
  int signal_from = 0;  // the plateau test passes on a counted window whose partners all lie here or later
  int thresh = 64;  // THRESH and THRESH_ONE
  int thresh_one = 128;
  bool every_peak = false;  // XTHRESH at 0, every evaluated template window peaks
  std::vector<bool> clean[kChains];  // per post-restart sample, untainted
  wave x[kChains];  // post-restart samples, when the plateau test is worked out from them

  explicit Rule(int samples) {
    for (auto& v : clean) v.assign(samples, true);
  }

  int samples() const { return static_cast<int>(clean[0].size()); }
  bool ok(int c, int n) const { return n >= 0 && clean[c][n]; }

  // Term n pairs sample n with n - 16, or with n - 32 when n - 16 is tainted.
  bool valid(int c, int n) const { return ok(c, n) && (ok(c, n - kLag) || ok(c, n - 2 * kLag)); }
  int partner(int c, int n) const { return ok(c, n - kLag) ? n - kLag : n - 2 * kLag; }
  bool on(int c) const { return (mask >> c) & 1; }

  // Valid terms of the window ending at n, summed over the active chains.
  int valid_terms(int n) const {
    int v = 0;
    for (int c = 0; c < kChains; ++c) {
      if (!on(c)) continue;
      for (int j = n - win + 1; j <= n; ++j) v += valid(c, j) ? 1 : 0;
    }
    return v;
  }

  int active() const {
    int a = 0;
    for (int c = 0; c < kChains; ++c) a += on(c) ? 1 : 0;
    return a;
  }

  // A new term on every active chain and at least half of the window terms valid.
  bool counted(int n) const {
    if (active() == 0) return false;
    for (int c = 0; c < kChains; ++c)
      if (on(c) && !valid(c, n)) return false;
    return 2 * valid_terms(n) >= active() * win;
  }

  bool partial(int n) const { return valid_terms(n) < active() * win; }

  // Threshold of the plateau test at sample n, out of 256.
  int threshold(int n) const {
    const int t = (active() == 1) ? thresh_one : thresh;
    return partial(n) ? 128 + t / 2 : t;
  }

  // Normalized lag correlation of the valid terms of the window ending at n, from the samples.
  double correlation(int n) const {
    cplx sum(0, 0);
    double p_new = 0, p_old = 0;
    for (int c = 0; c < kChains; ++c) {
      if (!on(c)) continue;
      for (int j = n - win + 1; j <= n; ++j) {
        if (!valid(c, j)) continue;
        const cplx a = x[c][j], b = x[c][partner(c, j)];
        sum += a * std::conj(b);
        p_new += std::norm(a);
        p_old += std::norm(b);
      }
    }
    return (p_new > 0 && p_old > 0) ? std::norm(sum) / (p_new * p_old) : 0.0;
  }

  // Without samples the test passes on a window whose valid terms all pair with signal.
  bool passes(int n) const {
    if (!x[0].empty()) return 256.0 * correlation(n) >= threshold(n);
    for (int c = 0; c < kChains; ++c) {
      if (!on(c)) continue;
      for (int j = n - win + 1; j <= n; ++j)
        if (valid(c, j) && partner(c, j) < signal_from) return false;
    }
    return true;
  }

  bool template_evaluated(int n) const {
    if (n < 15) return false;
    for (int c = 0; c < kChains; ++c) {
      if (!on(c)) continue;
      int tainted = 0;
      for (int j = n - 15; j <= n; ++j) tainted += ok(c, j) ? 0 : 1;
      if (tainted > std::min(miss, 16)) return false;
    }
    return true;
  }

  // First post-restart sample with the run at PLATEAU and a hit at most 15 samples old, -1 if none.
  int detect() const {
    const int m = std::max(plateau, 1), k = std::max(peaks, 1);
    std::vector<int> len(samples(), 0);
    int run = 0, age = 31;
    for (int n = 0; n < samples(); ++n) {
      int before = (n >= kLag) ? len[n - kLag] : 0;
      bool hit = false;
      if (template_evaluated(n)) {
        bool peak = every_peak || (n >= phase && (n - phase) % kLag == 0);
        len[n] = peak ? std::min(before + 1, 15) : 0;
        hit = peak && len[n] >= k;
      } else {
        len[n] = before;
      }
      age = hit ? 0 : std::min(age + 1, 31);
      if (counted(n)) run = passes(n) ? std::min(run + 1, 63) : 0;
      if (run >= m && age <= 15) return n;
    }
    return -1;
  }

  // Latest and earliest detection over the 16 template phases of an STF on the air at the restart,
  // whose first aligned window ends at sample 15 to 30.
  int latest_over_phases() {
    int worst = -1;
    for (int p = 15; p < 15 + kLag; ++p) {
      phase = p;
      worst = std::max(worst, detect());
    }
    return worst;
  }
  int earliest_over_phases() {
    int best = samples();
    for (int p = 15; p < 15 + kLag; ++p) {
      phase = p;
      int n = detect();
      if (n >= 0) best = std::min(best, n);
    }
    return best;
  }

  // Taints the samples of the chains in chain_mask whose meas_valid cycle (at) lies in first to last.
  void taint(const std::vector<uint64_t>& at, int64_t first, int64_t last, uint32_t chain_mask) {
    for (size_t n = 0; n < at.size() && n < clean[0].size(); ++n) {
      int64_t t = static_cast<int64_t>(at[n]);
      if (t < first || t > last) continue;
      for (int c = 0; c < kChains; ++c)
        if ((chain_mask >> c) & 1) clean[c][n] = false;
    }
  }

  // Blank of a write with its strobe in cycle strobe and a settle of settle cycles.
  void blank(const std::vector<uint64_t>& at, int64_t strobe, int settle, uint32_t chain_mask) {
    taint(at, strobe + kLead, strobe + settle - 1 + kTail, chain_mask);
  }
};

// Detection at post-restart sample n, in cycles from the meas_valid of sample 0.
double detect_cycles(int n) { return static_cast<double>(n * kPeriod + kPipe - 1); }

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

// STF already on the air at the restart. The budget is the latest detection the rule gives over the
// template phases: the lag, a full window and the plateau, or the PEAKS-th aligned peak if later.
int test_at_restart(const char* name, int peaks) {
  Sim sim;
  sim.m->cfg_ofd_peaks = peaks;
  Scene sc(0x0fd2, kCfoMax);
  wave stf = det::legacy_stf();
  Rule rule(160);
  rule.peaks = peaks;
  const double budget = detect_cycles(rule.latest_over_phases());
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
// one at sample 31 give the hit, and detect rises where the rule completes the plateau.
int test_aligned_restart(const char* name) {
  Sim sim;
  sim.m->cfg_ofd_peaks = 2;
  Scene sc(0x0fd8, kCfoMax);
  wave stf = det::legacy_stf();
  const int at = Rule(160).detect();
  const double expect = detect_cycles(at);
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
  if (missed + off > 0) return fail(name, "detection not at post-restart sample " + std::to_string(at));
  return pass(name);
}

// Reset is the first restart: the chains leave it with every sum, count, history and flag as after
// a flush. With enable high throughout there is no flush, and an STF aligned to the template phase
// from the first sample after reset must be detected exactly where the rule puts it after a restart.
int test_from_reset(const char* name) {
  Scene sc(0x0fd9, kCfoMax);
  wave stf = det::legacy_stf();
  const int at = Rule(160).detect();
  const double expect = detect_cycles(at);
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
  if (missed + off > 0) return fail(name, "detection not at sample " + std::to_string(at) + " after reset");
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
  // No detection before the earliest sample the rule allows at any template phase.
  const int earliest = Rule(160).earliest_over_phases();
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
  if (l < detect_cycles(earliest)) return fail(name, "detected before post-restart sample " + std::to_string(earliest));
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
// of the strobe and every sample taken at the old gain is garbage, as after a saturation. A
// negative budget takes, in every trial, the detection the rule gives with the plateau test worked
// out from the samples presented, the blanked ones left out.
int test_gain_step(const char* name, int step_db, int write_sample, bool coarse, double budget) {
  Sim sim;
  Scene sc(0x0fd6 + static_cast<uint64_t>(step_db + 100) + (coarse ? 7 : 0) + 31 * write_sample, kCfoMax);
  wave stf = det::legacy_stf();
  const int trials = 50;
  const int settle = 64;
  const int64_t edge = 64;
  int missed = 0, late = 0;
  double worst = -1;
  std::vector<double> lat;
  for (int p = 0; p < trials; ++p) {
    sc.draw(1500);
    // A rho put back in the restart cycle starts a cluster there, which taints to its tail.
    const bool rho_back = sim.rho[0] != 60;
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
    std::vector<uint64_t> at;
    wave seen[kChains];
    double g = std::pow(10.0, step_db / 20.0);
    double err = 0.1 * std::fabs(g - 1.0);
    std::uniform_real_distribution<double> junk(-20000, 20000);
    std::uniform_real_distribution<double> turn(0, 2 * det::kPi);
    for (size_t n = 0; n < w[0].size(); ++n) {
      int64_t t = static_cast<int64_t>(sim.cyc);
      int64_t centre = t - kMeasLat;
      at.push_back(sim.cyc);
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
      for (int c = 0; c < kChains; ++c) seen[c].push_back(x[c]);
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
    double limit = budget;
    if (budget < 0) {
      Rule rule(static_cast<int>(at.size()));
      rule.signal_from = lead;
      rule.phase = lead + 15;
      if (rho_back) rule.taint(at, base - 1, base - 1 + kTail, 0xF);
      rule.blank(at, strobe, settle, 0xF);
      for (int c = 0; c < kChains; ++c) rule.x[c] = seen[c];
      const int n = rule.detect();
      if (n < 0) return fail(name, "the rule gives no detection inside the waveform");
      limit = detect_cycles(n - lead);
      worst = std::max(worst, limit);
    }
    if (l > limit) ++late;
    lat.push_back(l);
  }
  if (budget < 0) budget = worst;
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
// and the windows are less than half valid until they hold only zero samples, so nothing can be
// detected. With `one_chain` the write and its blank fall on one active chain only, chain p mod 4
// in trial p, while the others take new zero terms. The sample still lacks a new term on that
// chain, so it must not count either, and the windows that count after the blank hold five STF
// terms against eleven of zero, far below the raised threshold.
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

// A fine write with the STF on the air at a restart at the template phase and PEAKS = 1, its blank
// placed to begin at first_blank on the chains of chain_mask. Those chains take the new gain from
// their first blanked sample. Detection must come exactly at the sample the rule gives for the
// clean samples this trial had, the blank found from the meas_valid and strobe cycles.
//
// ofd_blank_one_chain writes chain 0 alone, blanking its samples 10 to 18 or 19, and the rule gives
// sample 37. A window counted on a quarter of its terms valid gives 36, one counted only when full
// gives 54.
//
// ofd_blank_refill writes every chain at sample 30, blanking samples 36 to 44 or 45, with
// PLATEAU at 14. The windows are at least half valid again from sample 52 or 53, first at the raised
// threshold, and the rule gives sample 63, on the aligned hit there. A window counted on a quarter
// of its terms reaches 14 at sample 45 or 46, within 15 samples of the hit at 31, and one counted
// only when full gives 68 or 69.
int test_blank_resume(const char* name, uint64_t seed, uint32_t chain_mask, int first_blank, int plateau) {
  Sim sim;
  sim.m->cfg_ofd_peaks = 1;
  sim.m->cfg_ofd_plateau = plateau;
  sim.settle_mask = chain_mask;
  Scene sc(seed, kCfoMax);
  wave stf = det::legacy_stf();
  const int trials = 50;
  const int settle = 64;
  const int samples = 80;
  int missed = 0, early = 0, off = 0, none = 0;
  std::vector<double> at, want;
  // The rho change out of reset reads as a gain write, so its taint span is let pass first.
  for (int k = 0; k < 200; ++k) sim.tick();
  for (int p = 0; p < trials; ++p) {
    sc.draw(2000);
    wave w[kChains];
    det::build(sc, stf, 0, 0, 20.0, w);
    for (int c = 0; c < kChains; ++c) sim.rho[c] = 60;
    sim.drive_rho();
    for (int k = 0; k < 400; ++k) sim.tick();
    sim.restart();
    int r0 = sim.rises;
    int skip = kStfPeriod * (1 + static_cast<int>(sc.rng() % 4));
    const WritePlace place = place_write(sc, first_blank);
    const int step = (p & 1) ? 6 : -6;
    const double g = std::pow(10.0, step / 20.0);
    std::vector<uint64_t> cycles;
    int64_t strobe = -1;
    for (int n = 0; n < samples; ++n) {
      cplx x[kChains];
      for (int c = 0; c < kChains; ++c)
        x[c] = w[c][skip + n] * (((chain_mask >> c & 1) && n >= first_blank) ? g : 1.0);
      cycles.push_back(sim.cyc);
      if (n == place.sample) {
        strobe = static_cast<int64_t>(sim.cyc) + place.d;
        sample_with_write(sim, x, place.d, 60 + step, settle);
      } else {
        sim.sample(x);
      }
    }
    Rule rule(samples);
    rule.peaks = 1;
    rule.plateau = plateau;
    rule.blank(cycles, strobe, settle, chain_mask);
    const int expect = rule.detect();
    if (expect < 0) {
      ++none;
      continue;
    }
    want.push_back(expect);
    if (sim.rises == r0) {
      ++missed;
      continue;
    }
    const double sample =
        (static_cast<double>(sim.last_rise - 1) - static_cast<double>(cycles[0]) - (kPipe - 1)) / kPeriod;
    if (sample < expect) ++early;
    if (sample != expect) ++off;
    at.push_back(sample);
  }
  std::printf("%s: %d STFs, write on chains 0x%x from sample %d, PLATEAU %d, missed %d, before the rule %d, "
              "not at the rule %d\n",
              name, trials, chain_mask, first_blank, plateau, missed, early, off);
  std::printf("%s: rule sample: min %.0f max %.0f; detection at post-restart sample: min %.2f median %.2f max %.2f\n",
              name, pct(want, 0), pct(want, 1.0), pct(at, 0), pct(at, 0.5), pct(at, 1.0));
  if (none > 0) return fail(name, "the rule gives no detection inside the trial");
  if (early > 0) return fail(name, "plateau run counted samples the rule does not count");
  if (missed + off > 0) return fail(name, "detection not at the sample of the rule");
  return pass(name);
}

// Lag correlation of set strength from a restart, PLATEAU = 1, PEAKS = 1 and XTHRESH = 0, so every
// evaluated template window is a hit and detect rises on the first counted sample that passes its
// plateau test. Every chain carries +-A at its own amplitude, and a term taken with a sign flip
// against its partner 16 back lowers the correlation. With the flips at terms 16 and 24 the windows
// that are half full and more (samples 23 to 30) hold a correlation of 0.31 to 0.56, which passes
// THRESH (0.25) but not 128 + THRESH/2 (0.625), and the first full window at sample 31 passes.
// Without flips every window passes both, so detect rises on the first half-full window.
int test_partial_threshold(const char* name, bool flips) {
  Sim sim;
  sim.m->cfg_ofd_peaks = 1;
  sim.m->cfg_ofd_plateau = 1;
  sim.m->cfg_ofd_xthresh = 0;
  std::mt19937_64 rng(flips ? 0x0fdd : 0x0fde);
  const int samples = 48;
  const int trials = 8;
  int off = 0;
  std::vector<double> at, want;
  // The rho change out of reset reads as a gain write, so its taint span is let pass first.
  for (int k = 0; k < 200; ++k) sim.tick();
  for (int p = 0; p < trials; ++p) {
    Rule rule(samples);
    rule.plateau = 1;
    rule.peaks = 1;
    rule.every_peak = true;
    for (int c = 0; c < kChains; ++c) {
      const double amp = 1000.0 + static_cast<double>(rng() % 7000);
      const cplx unit = std::polar(1.0, 0.1 * static_cast<double>(rng() % 63));
      std::vector<int> sign(samples);
      for (int n = 0; n < samples; ++n) {
        const bool flip = flips && (n == 16 || n == 24);
        sign[n] = (n < kLag) ? ((rng() & 1) ? 1 : -1) : (flip ? -sign[n - kLag] : sign[n - kLag]);
        rule.x[c].push_back(unit * (amp * sign[n]));
      }
    }
    for (int k = 0; k < 400; ++k) sim.tick();
    sim.restart();
    const int r0 = sim.rises;
    uint64_t first = 0;
    for (int n = 0; n < samples; ++n) {
      cplx x[kChains];
      for (int c = 0; c < kChains; ++c) x[c] = rule.x[c][n];
      const uint64_t t = sim.sample(x);
      if (n == 0) first = t;
    }
    const int expect = rule.detect();
    if (expect < 0) return fail(name, "the rule gives no detection inside the trial");
    // The normalizing shifts drop low bits, so every test up to the detection must clear its
    // threshold by a margin for the expected sample to hold.
    for (int n = 0; n <= expect; ++n) {
      if (!rule.counted(n)) continue;
      const double score = 256.0 * rule.correlation(n);
      if (std::fabs(score - rule.threshold(n)) < 4.0) return fail(name, "correlation too near its threshold");
      if (p == 0)
        std::printf("%s: sample %d, %d valid terms, correlation %.1f/256 against %d\n", name, n, rule.valid_terms(n),
                    score, rule.threshold(n));
    }
    want.push_back(expect);
    double sample = -1;
    if (sim.rises != r0)
      sample = (static_cast<double>(sim.last_rise - 1) - static_cast<double>(first) - (kPipe - 1)) / kPeriod;
    if (sample != expect) ++off;
    at.push_back(sample);
  }
  std::printf("%s: %d trials, rule sample: min %.0f max %.0f; detection at post-restart sample: min %.2f max %.2f "
              "(-1 none), not at the rule %d\n",
              name, trials, pct(want, 0), pct(want, 1.0), pct(at, 0), pct(at, 1.0), off);
  if (off > 0) return fail(name, "detection not at the sample of the rule");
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
  if (t == "ofd_gain_down_mid") return test_gain_step(t.c_str(), -12, 24, false, -1);
  if (t == "ofd_gain_up_mid") return test_gain_step(t.c_str(), 9, 24, false, -1);
  if (t == "ofd_coarse_restart") return test_gain_step(t.c_str(), -24, 8, true, 160 * kPeriod);
  if (t == "ofd_full_rate") return test_full_rate(t.c_str());
  if (t == "ofd_blank_plateau") return test_blank_plateau(t.c_str());
  if (t == "ofd_blank_one_chain") return test_blank_resume(t.c_str(), 0x0fdb, 0x1, 10, 8);
  if (t == "ofd_blank_refill") return test_blank_resume(t.c_str(), 0x0fdc, 0xF, 36, 14);
  if (t == "ofd_blank_plateau_chain") return test_blank_plateau(t.c_str(), true);
  if (t == "ofd_partial_raised") return test_partial_threshold(t.c_str(), true);
  if (t == "ofd_partial_pass") return test_partial_threshold(t.c_str(), false);
  // one active chain, which takes the one-chain plateau threshold
  g_mask = 0x1;
  if (t == "ofd_detect_10db_one") return test_detect(t.c_str(), 10.0, 300);
  if (t == "ofd_noise_one") return test_noise(t.c_str(), 3200000, 1);
  if (t == "ofd_dsss_reject_one") return test_dsss_reject(t.c_str());
  std::printf("FAIL %s: unknown test\n", t.c_str());
  return 1;
}
