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
using det::wave;

namespace {

constexpr int kChains = 4;
constexpr int kPeriod = 16;
constexpr int kMeasLat = 192;
constexpr uint64_t kWatchdog = 60000000;
constexpr double kLockLimit = 23.0 * 320;  // DSSS lock limit of the requirements, cycles

struct Sim : det::Bench<Vgdf_dss, kChains, kPeriod, kWatchdog> {
  Sim() {
    m->clk = 0;
    m->rst_n = 0;
    m->enable = 1;
    m->clear = 0;
    m->restart = 0;
    m->cfg_chain_mask = 0xF;
    m->cfg_dss_thresh = 48;
    m->cfg_dss_syms = 4;
    m->meas_valid = 0;
    m->settling = 0;
    for (int i = 0; i < 4; ++i) tick();
    m->rst_n = 1;
    for (int i = 0; i < 4; ++i) tick();
  }
};

struct Scene {
  std::mt19937_64 rng;
  double amp[kChains];
  double phase[kChains];
  double cfo;
  explicit Scene(uint64_t seed) : rng(seed) {}
  void draw(double base) {
    std::uniform_real_distribution<double> u(0, 1);
    for (int c = 0; c < kChains; ++c) {
      amp[c] = base * std::pow(10.0, (u(rng) * 12.0 - 6.0) / 20.0);
      phase[c] = u(rng) * 2 * det::kPi;
    }
    cfo = (u(rng) * 2 - 1) * 60e3;
  }
};

void build(Scene& s, const wave& sig, int lead, double snr_db, wave out[kChains]) {
  for (int c = 0; c < kChains; ++c) {
    wave w(lead, cplx(0, 0));
    for (auto v : sig) w.push_back(v);
    det::rotate(w, s.cfo, s.phase[c]);
    for (auto& v : w) v *= s.amp[c];
    det::add_noise(w, s.amp[c] * std::pow(10.0, -snr_db / 20.0), s.rng);
    out[c] = w;
  }
}

double pct(std::vector<double> v, double p) {
  if (v.empty()) return -1;
  std::sort(v.begin(), v.end());
  return v[static_cast<size_t>(p * (v.size() - 1))];
}

int fail(const char* name, const std::string& why) {
  std::printf("FAIL %s: %s\n", name, why.c_str());
  return 1;
}

int pass(const char* name) {
  std::printf("PASS %s\n", name);
  return 0;
}

// SYNC at 10 dB SNR after a noise lead, four chains with different gains and a CFO.
int test_detect(const char* name, double snr_db, int packets) {
  Sim sim;
  Scene sc(0xd551);
  std::vector<double> lat;
  int bad = 0;
  for (int p = 0; p < packets; ++p) {
    sc.draw(2000);
    wave sig = det::dsss_dbpsk(40, sc.rng, (sc.rng() % 11) * 0.1);
    int lead = 10 + static_cast<int>(sc.rng() % 50);
    wave w[kChains];
    build(sc, sig, lead, snr_db, w);
    sim.restart();
    int r0 = sim.rises;
    uint64_t start = 0;
    for (size_t n = 0; n < w[0].size(); ++n) {
      cplx x[kChains];
      for (int c = 0; c < kChains; ++c) x[c] = w[c][n];
      uint64_t t = sim.sample(x);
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
  std::mt19937_64 rng(0xd552);
  sim.restart();
  uint64_t end = sim.cyc + cycles;
  uint64_t half = sim.cyc + cycles / 2;
  int falses = 0;
  while (sim.cyc < end) {
    double sigma = (sim.cyc < half) ? 600.0 : 20.0;
    std::normal_distribution<double> g(0.0, sigma / std::sqrt(2.0));
    cplx x[kChains];
    for (int c = 0; c < kChains; ++c) x[c] = cplx(g(rng), g(rng));
    int r0 = sim.rises;
    sim.sample(x);
    if (sim.rises != r0) {
      ++falses;
      sim.restart();
    }
  }
  std::printf("%s: %llu cycles of noise (rms 600 then 20 LSB), false detects %d\n", name,
              static_cast<unsigned long long>(cycles), falses);
  if (falses > 5) return fail(name, "more than five false detects");
  return pass(name);
}

// OFDM packets (STF and random symbols) at 10 dB SNR must not read as DSSS.
int test_ofdm_reject(const char* name) {
  Sim sim;
  Scene sc(0xd553);
  int hits = 0;
  const int packets = 100;
  for (int p = 0; p < packets; ++p) {
    sc.draw(2000);
    wave sig = det::legacy_stf();
    wave more = det::ofdm_symbols(20, sc.rng);
    sig.insert(sig.end(), more.begin(), more.end());
    wave w[kChains];
    build(sc, sig, 10, 10.0, w);
    sim.restart();
    int r0 = sim.rises;
    for (size_t n = 0; n < w[0].size(); ++n) {
      cplx x[kChains];
      for (int c = 0; c < kChains; ++c) x[c] = w[c][n];
      sim.sample(x);
    }
    if (sim.rises != r0) ++hits;
  }
  std::printf("%s: %d OFDM packets of 88 us, DSSS detects %d\n", name, packets, hits);
  if (hits > packets / 100) return fail(name, "OFDM detected as DSSS");
  return pass(name);
}

int test_restart(const char* name) {
  Sim sim;
  Scene sc(0xd554);
  sc.draw(2000);
  wave sig = det::dsss_dbpsk(100, sc.rng);
  wave w[kChains];
  build(sc, sig, 0, 20.0, w);
  sim.restart();
  size_t n = 0;
  auto feed = [&](bool rs) {
    cplx x[kChains];
    for (int c = 0; c < kChains; ++c) x[c] = w[c][n % w[c].size()];
    ++n;
    return sim.sample(x, rs);
  };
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

// Gain write during the SYNC: settle pulse on every chain and a gain change at the ADC.
int test_gain_step(const char* name, int step_db) {
  Sim sim;
  Scene sc(0xd555 + static_cast<uint64_t>(step_db + 100));
  const int trials = 30;
  const int settle = 64;
  int bad = 0;
  std::vector<double> lat;
  for (int p = 0; p < trials; ++p) {
    sc.draw(1500);
    wave sig = det::dsss_dbpsk(60, sc.rng);
    wave w[kChains];
    build(sc, sig, 20, 10.0, w);
    sim.restart();
    int r0 = sim.rises;
    uint64_t start = sim.cyc + 20 * kPeriod;
    uint64_t strobe = start + 60 * kPeriod;  // 3 us into the SYNC, measurement time
    double g = std::pow(10.0, step_db / 20.0);
    std::uniform_real_distribution<double> junk(-20000, 20000);
    bool fired = false;
    for (size_t n = 0; n < w[0].size(); ++n) {
      uint64_t t = sim.cyc;
      if (!fired && t + kPeriod > strobe) {
        sim.settle_end = strobe + settle;
        fired = true;
      }
      cplx x[kChains];
      for (int c = 0; c < kChains; ++c) {
        if (t >= strobe && t < strobe + settle + 2 * kMeasLat) {
          x[c] = cplx(junk(sc.rng), junk(sc.rng));
        } else if (t >= strobe + settle + 2 * kMeasLat) {
          x[c] = w[c][n] * g;
        } else {
          x[c] = w[c][n];
        }
      }
      sim.sample(x);
    }
    if (sim.rises == r0) {
      ++bad;
      continue;
    }
    double l = static_cast<double>(sim.last_rise - 1) - static_cast<double>(start);
    if (l > kLockLimit) ++bad;
    lat.push_back(l);
  }
  std::printf("%s: %+d dB write 3 us into the SYNC, trials %d, missed or beyond 23 us %d\n", name, step_db, trials,
              bad);
  std::printf("%s: latency from SYNC start, us: min %.2f median %.2f max %.2f\n", name, pct(lat, 0) / 320,
              pct(lat, 0.5) / 320, pct(lat, 1.0) / 320);
  if (bad > 0) return fail(name, "detection lost across the gain write");
  return pass(name);
}

int test_full_rate(const char* name) {
  Sim sim;
  std::mt19937_64 rng(0xd556);
  std::normal_distribution<double> g(0.0, 3000.0);
  uint64_t samples = 0;
  while (sim.cyc < 400000) {
    cplx x[kChains];
    for (int c = 0; c < kChains; ++c) x[c] = cplx(g(rng), g(rng));
    sim.sample(x, (rng() % 97) == 0);
    ++samples;
  }
  std::printf("%s: %llu samples at one per 16 cycles on four chains\n", name,
              static_cast<unsigned long long>(samples));
  return pass(name);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string t = (argc > 1) ? argv[1] : "";
  if (t == "dss_detect_10db") return test_detect(t.c_str(), 10.0, 200);
  if (t == "dss_noise") return test_noise(t.c_str(), 3200000);
  if (t == "dss_ofdm_reject") return test_ofdm_reject(t.c_str());
  if (t == "dss_restart") return test_restart(t.c_str());
  if (t == "dss_gain_down") return test_gain_step(t.c_str(), -12);
  if (t == "dss_gain_up") return test_gain_step(t.c_str(), 9);
  if (t == "dss_full_rate") return test_full_rate(t.c_str());
  std::printf("FAIL %s: unknown test\n", t.c_str());
  return 1;
}
