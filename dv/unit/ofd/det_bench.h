// Clock, reset, sample drive, results and shared tests of the detector testbenches.
#pragma once
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "det_stim.h"
#include "verilated.h"

namespace det {

template <class Model, int kChains, int kPeriod, uint64_t kWatchdog>
struct Bench {
  static constexpr int kChainCount = kChains;
  Model* m;
  uint64_t cyc = 0;
  uint64_t settle_end = 0;
  uint32_t settle_mask = 0xF;  // chains settling until settle_end
  int rises = 0;
  bool prev_detect = false;
  int64_t last_rise = -1;
  int rho[kChains];

  // Inputs common to the detectors. The unit's own configuration follows, then leave_reset().
  Bench() : m(new Model) {
    for (int c = 0; c < kChains; ++c) rho[c] = 60;
    m->clk = 0;
    m->rst_n = 0;
    m->enable = 1;
    m->clear = 0;
    m->restart = 0;
    m->cfg_chain_mask = 0xF;
    m->meas_valid = 0;
    m->settling = 0;
  }
  Bench(const Bench&) = delete;
  Bench& operator=(const Bench&) = delete;
  ~Bench() {
    m->final();
    delete m;
  }

  void tick() {
    m->settling = (cyc < settle_end) ? settle_mask : 0x0;
    m->clk = 0;
    m->eval();
    m->clk = 1;
    m->eval();
    ++cyc;
    bool d = m->detect;
    if (d && !prev_detect) {
      ++rises;
      last_rise = static_cast<int64_t>(cyc);
    }
    prev_detect = d;
    if (cyc > kWatchdog) {
      std::printf("FAIL watchdog: cycle limit reached\n");
      std::exit(2);
    }
    if (Verilated::gotFinish()) {
      std::printf("FAIL assertion or $finish at cycle %llu\n", static_cast<unsigned long long>(cyc));
      std::exit(3);
    }
  }

  void leave_reset() {
    drive_rho();
    for (int i = 0; i < 4; ++i) tick();
    m->rst_n = 1;
    for (int i = 0; i < 4; ++i) tick();
  }

  void drive_rho() {
    uint32_t r = 0;
    for (int c = 0; c < kChains; ++c) r |= static_cast<uint32_t>(rho[c] & 0xFF) << (8 * c);
    m->rho = r;
  }

  // Puts one 20 Msps sample of every chain on the leg inputs.
  void present(const cplx* x) {
    uint64_t vi = 0, vq = 0;
    for (int c = 0; c < kChains; ++c) {
      vi |= static_cast<uint64_t>(static_cast<uint16_t>(sat16(x[c].real()))) << (16 * c);
      vq |= static_cast<uint64_t>(static_cast<uint16_t>(sat16(x[c].imag()))) << (16 * c);
    }
    m->meas_p20_i = vi;
    m->meas_p20_q = vq;
  }

  // Presents one 20 Msps sample on every chain and runs its period.
  // Returns the cycle of its meas_valid.
  uint64_t sample(const cplx* x, bool restart_now = false) {
    uint64_t start = cyc;
    present(x);
    m->meas_valid = 1;
    m->restart = restart_now ? 1 : 0;
    tick();
    m->meas_valid = 0;
    m->restart = 0;
    for (int k = 1; k < kPeriod; ++k) tick();
    return start;
  }

  // Sample n of the chain waveforms w.
  uint64_t sample_at(const wave* w, size_t n, bool restart_now = false) {
    cplx x[kChains];
    for (int c = 0; c < kChains; ++c) x[c] = w[c][n];
    return sample(x, restart_now);
  }

  void restart() {
    m->restart = 1;
    tick();
    m->restart = 0;
  }
};

// RESULTS
inline double pct(std::vector<double> v, double p) {
  if (v.empty()) return -1;
  std::sort(v.begin(), v.end());
  return v[static_cast<size_t>(p * (v.size() - 1))];
}

inline int fail(const char* name, const std::string& why) {
  std::printf("FAIL %s: %s\n", name, why.c_str());
  return 1;
}

inline int pass(const char* name) {
  std::printf("PASS %s\n", name);
  return 0;
}

// SHARED TESTS
// Noise only, rms 600 then 20 LSB, restart after every detection like the state machine.
template <class Sim>
int noise_test(const char* name, Sim& sim, uint64_t seed, uint64_t cycles) {
  std::mt19937_64 rng(seed);
  sim.restart();
  uint64_t end = sim.cyc + cycles;
  uint64_t half = sim.cyc + cycles / 2;
  int falses = 0;
  while (sim.cyc < end) {
    double sigma = (sim.cyc < half) ? 600.0 : 20.0;
    std::normal_distribution<double> g(0.0, sigma / std::sqrt(2.0));
    cplx x[Sim::kChainCount];
    for (int c = 0; c < Sim::kChainCount; ++c) x[c] = cplx(g(rng), g(rng));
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

// Full rate with random restarts, the bound checkers watch the schedule.
template <class Sim>
int full_rate_test(const char* name, Sim& sim, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> g(0.0, 3000.0);
  uint64_t samples = 0;
  while (sim.cyc < 400000) {
    cplx x[Sim::kChainCount];
    for (int c = 0; c < Sim::kChainCount; ++c) x[c] = cplx(g(rng), g(rng));
    sim.sample(x, (rng() % 97) == 0);
    ++samples;
  }
  std::printf("%s: %llu samples at one per 16 cycles on four chains\n", name,
              static_cast<unsigned long long>(samples));
  return pass(name);
}

}  // namespace det
