// Unit testbench of gdf_dss: Barker SYNC detection, false alarms, OFDM rejection, restart and gain steps.
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "Vgdf_dss.h"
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
constexpr int kMeasLat = 130;  // GDF_MEAS_LAT
// Output centres disturbed by a gain step at the ADC, from scripts/meas_step_span.py
constexpr int kStepPre = 41;
constexpr int kStepPost = 39;
constexpr uint64_t kWatchdog = 60000000;
constexpr double kLockLimit = 23.0 * 320;  // DSSS lock limit of the requirements, cycles
constexpr double kCfoMax = 60e3;

struct Sim : det::Bench<Vgdf_dss, kChains, kPeriod, kWatchdog> {
  Sim() {
    m->cfg_dss_thresh = 48;
    m->cfg_dss_syms = 4;
    leave_reset();
  }
};

using Scene = det::Scene<kChains>;

// SYNC at 10 dB SNR after a noise lead, four chains with different gains and a CFO.
int test_detect(const char* name, double snr_db, int packets) {
  Sim sim;
  Scene sc(0xd551, kCfoMax);
  std::vector<double> lat;
  int bad = 0;
  for (int p = 0; p < packets; ++p) {
    sc.draw(2000);
    wave sig = det::dsss_dbpsk(40, sc.rng, (sc.rng() % 11) * 0.1);
    int lead = 10 + static_cast<int>(sc.rng() % 50);
    wave w[kChains];
    det::build(sc, sig, lead, 0, snr_db, w);
    sim.restart();
    int r0 = sim.rises;
    uint64_t start = 0;
    for (size_t n = 0; n < w[0].size(); ++n) {
      uint64_t t = sim.sample_at(w, n);
      if (static_cast<int>(n) == lead) start = t;
    }
    if (sim.rises == r0 || sim.last_rise - 1 < static_cast<int64_t>(start)) {
      ++bad;
      continue;
    }
    double l = static_cast<double>(sim.last_rise - 1) - static_cast<double>(start);
    if (l > kLockLimit) ++bad;
    lat.push_back(l);
  }
  std::printf("%s: packets %d, missed, early or beyond 23 us %d\n", name, packets, bad);
  std::printf("%s: latency from SYNC start, us: min %.2f median %.2f p99 %.2f max %.2f\n", name, pct(lat, 0) / 320,
              pct(lat, 0.5) / 320, pct(lat, 0.99) / 320, pct(lat, 1.0) / 320);
  if (bad > packets / 100) return fail(name, "fewer than 99% detected within 23 us");
  return pass(name);
}

int test_noise(const char* name, uint64_t cycles) {
  Sim sim;
  return det::noise_test(name, sim, 0xd552, cycles);
}

// OFDM packets (STF and random symbols) at 10 dB SNR must not read as DSSS.
int test_ofdm_reject(const char* name) {
  Sim sim;
  Scene sc(0xd553, kCfoMax);
  int hits = 0;
  const int packets = 100;
  for (int p = 0; p < packets; ++p) {
    sc.draw(2000);
    wave sig = det::legacy_stf();
    wave more = det::ofdm_symbols(20, sc.rng);
    sig.insert(sig.end(), more.begin(), more.end());
    wave w[kChains];
    det::build(sc, sig, 10, 0, 10.0, w);
    sim.restart();
    int r0 = sim.rises;
    for (size_t n = 0; n < w[0].size(); ++n) sim.sample_at(w, n);
    if (sim.rises != r0) ++hits;
  }
  std::printf("%s: %d OFDM packets of 88 us, DSSS detects %d\n", name, packets, hits);
  if (hits > packets / 100) return fail(name, "OFDM detected as DSSS");
  return pass(name);
}

int test_restart(const char* name) {
  Sim sim;
  Scene sc(0xd554, kCfoMax);
  sc.draw(2000);
  wave sig = det::dsss_dbpsk(100, sc.rng);
  wave w[kChains];
  det::build(sc, sig, 0, 0, 20.0, w);
  sim.restart();
  size_t n = 0;
  auto feed = [&](bool rs) { return sim.sample_at(w, n++ % w[0].size(), rs); };
  while (n < 400 && !sim.m->detect) feed(false);
  if (!sim.m->detect) return fail(name, "no detection on a clean SYNC");
  sim.restart();
  if (sim.m->detect) return fail(name, "detect still high after restart");
  int r0 = sim.rises;
  uint64_t first = 0;
  int count = 0;
  while (sim.rises == r0 && count < 400) {
    uint64_t t = feed(false);
    if (count == 0) first = t;
    ++count;
  }
  if (sim.rises == r0) return fail(name, "no detection after restart");
  double l = static_cast<double>(sim.last_rise - 1) - static_cast<double>(first);
  std::printf("%s: re-detect %.2f us after the first post-restart sample\n", name, l / 320);
  // Symbols 0 and 1 cannot be evaluated, so K = 4 ends at symbol 5 at the earliest.
  if (l < 119 * kPeriod) return fail(name, "detected before the end of symbol 5");
  sim.m->enable = 0;
  for (int k = 0; k < 400; ++k) {
    feed(false);
    if (sim.m->detect) return fail(name, "detect high with enable low");
  }
  sim.m->enable = 1;
  sim.m->clear = 1;
  sim.tick();
  sim.m->clear = 0;
  r0 = sim.rises;
  count = 0;
  while (sim.rises == r0 && count < 400) {
    feed(false);
    ++count;
  }
  if (sim.rises == r0) return fail(name, "no detection after enable and clear");
  return pass(name);
}

// Gain write during the SYNC: settle pulse and rho change on every chain, leg samples inside the
// step span random and -20 dB error 64 cycles beyond it. Each trial also runs without the write,
// and the write may cost no more than the symbols its blank keeps from being evaluated.
int test_gain_step(const char* name, int step_db, int lead, int write_sample) {
  Sim sim;
  Scene sc(0xd555 + static_cast<uint64_t>(step_db + 100), kCfoMax);
  const int trials = 30;
  const int settle = 64;
  const int64_t edge = 64;
  // A 146-cycle blank taints at most 10 samples, and a product needs the 39 samples before it
  // clean, so at most 49 visits in a row are invalid and they touch at most four symbols.
  const double allowance = 4 * 20 * kPeriod;
  int bad = 0, late = 0;
  std::vector<double> lat, cost;
  for (int p = 0; p < trials; ++p) {
    sc.draw(1500);
    wave sig = det::dsss_dbpsk(60, sc.rng);
    wave w[kChains];
    det::build(sc, sig, lead, 0, 10.0, w);
    uint64_t seed = sc.rng();
    double l_ref = 0, l_step = 0;
    bool ok = true;
    for (int with_step = 0; with_step < 2; ++with_step) {
      std::mt19937_64 rng(seed);
      // Back to the starting gain well before the restart, so the settle mask is idle.
      for (int c = 0; c < kChains; ++c) sim.rho[c] = 60;
      sim.drive_rho();
      for (int k = 0; k < 400; ++k) sim.tick();
      sim.restart();
      int r0 = sim.rises;
      int64_t base = static_cast<int64_t>(sim.cyc);
      int64_t start = base + lead * kPeriod;
      // The strobe falls at the ADC time of the centre of SYNC sample write_sample.
      int64_t strobe = start + write_sample * kPeriod - kMeasLat;
      int64_t span_lo = strobe - kStepPre;
      int64_t span_hi = strobe + settle + kStepPost;
      double g = std::pow(10.0, step_db / 20.0);
      double err = 0.1 * std::fabs(g - 1.0);
      std::uniform_real_distribution<double> junk(-20000, 20000);
      std::uniform_real_distribution<double> turn(0, 2 * det::kPi);
      for (size_t n = 0; n < w[0].size(); ++n) {
        int64_t t = static_cast<int64_t>(sim.cyc);
        int64_t centre = t - kMeasLat;
        cplx x[kChains];
        for (int c = 0; c < kChains; ++c) {
          x[c] = w[c][n];
          if (!with_step) continue;
          if (centre >= span_lo && centre <= span_hi) {
            x[c] = cplx(junk(rng), junk(rng));
          } else if (centre > span_hi) {
            x[c] = w[c][n] * g;
            if (centre <= span_hi + edge) x[c] += std::abs(w[c][n]) * err * std::polar(1.0, turn(rng));
          } else if (centre >= span_lo - edge) {
            x[c] += std::abs(w[c][n]) * err * std::polar(1.0, turn(rng));
          }
        }
        if (with_step && t <= strobe && strobe < t + kPeriod) {
          // Rho and settling change in the cycle of the strobe, inside this sample period.
          sim.present(x);
          for (int64_t k = 0; k < kPeriod; ++k) {
            sim.m->meas_valid = (k == 0);
            if (k == strobe - t) {
              for (int c = 0; c < kChains; ++c) sim.rho[c] = 60 + step_db;
              sim.drive_rho();
              sim.settle_end = sim.cyc + settle;
            }
            sim.tick();
          }
          sim.m->meas_valid = 0;
        } else {
          sim.sample(x);
        }
      }
      if (sim.rises == r0 || sim.last_rise - 1 < start) {
        ok = false;
        break;
      }
      double l = static_cast<double>(sim.last_rise - 1 - start);
      (with_step ? l_step : l_ref) = l;
    }
    if (!ok || l_step > kLockLimit) {
      ++bad;
      continue;
    }
    lat.push_back(l_step);
    cost.push_back(l_step - l_ref);
    if (l_step - l_ref > allowance) ++late;
  }
  std::printf("%s: %+d dB write %.2f us into the SYNC after %.2f us of noise, trials %d, missed or beyond 23 us %d\n",
              name, step_db, write_sample / 20.0, lead / 20.0, trials, bad);
  std::printf("%s: latency from SYNC start, us: min %.2f median %.2f max %.2f\n", name, pct(lat, 0) / 320,
              pct(lat, 0.5) / 320, pct(lat, 1.0) / 320);
  std::printf("%s: delay against the same SYNC without the write, us: min %.2f median %.2f max %.2f, beyond %.2f us %d\n",
              name, pct(cost, 0) / 320, pct(cost, 0.5) / 320, pct(cost, 1.0) / 320, allowance / 320, late);
  if (bad > 0) return fail(name, "detection lost across the gain write");
  if (late > 0) return fail(name, "detection delayed by more than the blanked symbols");
  return pass(name);
}

int test_full_rate(const char* name) {
  Sim sim;
  return det::full_rate_test(name, sim, 0xd556);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string t = (argc > 1) ? argv[1] : "";
  if (t == "dss_detect_10db") return test_detect(t.c_str(), 10.0, 200);
  if (t == "dss_noise") return test_noise(t.c_str(), 3200000);
  if (t == "dss_ofdm_reject") return test_ofdm_reject(t.c_str());
  if (t == "dss_restart") return test_restart(t.c_str());
  if (t == "dss_gain_down") return test_gain_step(t.c_str(), -12, 20, 60);
  if (t == "dss_gain_up") return test_gain_step(t.c_str(), 9, 20, 60);
  if (t == "dss_gain_cut20") return test_gain_step(t.c_str(), -20, 100, 20);
  if (t == "dss_gain_cut30") return test_gain_step(t.c_str(), -30, 100, 20);
  if (t == "dss_full_rate") return test_full_rate(t.c_str());
  std::printf("FAIL %s: unknown test\n", t.c_str());
  return 1;
}
