// Clock, detect monitor and sample drive shared by the detector testbenches.
#pragma once
#include <cstdint>
#include <cstdio>
#include <cstdlib>

#include "det_stim.h"
#include "verilated.h"

namespace det {

template <class Model, int kChains, int kPeriod, uint64_t kWatchdog>
struct Bench {
  Model* m;
  uint64_t cyc = 0;
  uint64_t settle_end = 0;
  int rises = 0;
  bool prev_detect = false;
  int64_t last_rise = -1;

  Bench() : m(new Model) {}
  Bench(const Bench&) = delete;
  Bench& operator=(const Bench&) = delete;
  ~Bench() {
    m->final();
    delete m;
  }

  void tick() {
    m->settling = (cyc < settle_end) ? 0xF : 0x0;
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

  // Presents one 20 Msps sample on every chain and runs its period.
  // Returns the cycle of its meas_valid.
  uint64_t sample(const cplx* x, bool restart_now = false) {
    uint64_t vi = 0, vq = 0;
    for (int c = 0; c < kChains; ++c) {
      vi |= static_cast<uint64_t>(static_cast<uint16_t>(sat16(x[c].real()))) << (16 * c);
      vq |= static_cast<uint64_t>(static_cast<uint16_t>(sat16(x[c].imag()))) << (16 * c);
    }
    uint64_t start = cyc;
    m->meas_p20_i = vi;
    m->meas_p20_q = vq;
    m->meas_valid = 1;
    m->restart = restart_now ? 1 : 0;
    tick();
    m->meas_valid = 0;
    m->restart = 0;
    for (int k = 1; k < kPeriod; ++k) tick();
    return start;
  }

  void restart() {
    m->restart = 1;
    tick();
    m->restart = 0;
  }
};

}  // namespace det
