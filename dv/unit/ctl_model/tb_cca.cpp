#include <array>
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>

#include "Vgdf_cca.h"
#include "gdf_ctl_model.h"
#include "tb_common.h"

using gdf::ctl::CcaConfig;
using gdf::ctl::CcaIn;
using gdf::ctl::CcaModel;
using gdf::ctl::CcaOut;

namespace {

const uint64_t kWatchdog = 2000000;

struct Bench {
  std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  std::unique_ptr<Vgdf_cca> dut{new Vgdf_cca(context.get())};
  CcaModel model;
  uint64_t cycle = 0;

  void drive(const CcaIn &in) {
    Vgdf_cca &d = *dut;
    d.enable = in.enable;
    d.clear = in.clear;
    d.cfg_bw = in.cfg.bw;
    d.cfg_primary = in.cfg.primary;
    d.cfg_ed_thresh = in.cfg.ed_thresh & 0xFFF;
    d.cfg_cca_hyst = in.cfg.hyst;
    d.cfg_s20_thresh = in.cfg.s20_thresh & 0xFFF;
    d.cfg_s40_thresh = in.cfg.s40_thresh & 0xFFF;
    d.cfg_s80_thresh = in.cfg.s80_thresh & 0xFFF;
    d.long_valid = in.long_valid;
    for (int k = 0; k < 8; ++k) tb::put_field(d.ed_dbm, 12 * k, 12, in.ed_dbm[k] & 0xFFF);
    d.s40_dbm = in.s40_dbm & 0xFFF;
    d.s80_dbm = in.s80_dbm & 0xFFF;
    d.long_full = in.long_full;
    d.pd_busy = in.pd_busy;
  }

  void reset(tb::Result &result) {
    CcaIn idle;
    drive(idle);
    tb::hold_reset(*dut);
    model.reset();
    compare(result);
    tb::release_reset(*dut);
  }

  void compare(tb::Result &result) {
    const CcaOut &expect = model.out();
    result.compare(cycle, "primary_busy", (int)dut->primary_busy, (int)expect.primary_busy);
    result.compare(cycle, "ed_bitmap", (int)dut->ed_bitmap, (int)expect.ed_bitmap);
    result.compare(cycle, "sec20_busy", (int)dut->sec20_busy, (int)expect.sec20_busy);
    result.compare(cycle, "sec40_busy", (int)dut->sec40_busy, (int)expect.sec40_busy);
    result.compare(cycle, "sec80_busy", (int)dut->sec80_busy, (int)expect.sec80_busy);
  }

  void cycle_step(const CcaIn &in, tb::Result &result) {
    drive(in);
    dut->clk = 0;
    dut->eval();
    compare(result);
    dut->clk = 1;
    dut->eval();
    model.step(in);
    ++cycle;
  }
};

CcaConfig random_config(std::mt19937_64 &rng) {
  CcaConfig cfg;
  cfg.bw = tb::rand_int(rng, 0, 3);
  cfg.primary = tb::chance(rng, 0.85) ? tb::rand_int(rng, 0, (1 << cfg.bw) - 1) : tb::rand_int(rng, 0, 7);
  cfg.ed_thresh = tb::chance(rng, 0.5) ? tb::rand_int(rng, -400, 0) : tb::rand_int(rng, -2048, 2047);
  cfg.hyst = tb::chance(rng, 0.1) ? 0 : (tb::chance(rng, 0.6) ? tb::rand_int(rng, 0, 24) : tb::rand_int(rng, 0, 255));
  cfg.s20_thresh = tb::chance(rng, 0.5) ? cfg.ed_thresh : tb::rand_int(rng, -2048, 2047);
  cfg.s40_thresh = tb::chance(rng, 0.5) ? tb::clamp12(cfg.ed_thresh + 12) : tb::rand_int(rng, -2048, 2047);
  cfg.s80_thresh = tb::chance(rng, 0.5) ? tb::clamp12(cfg.ed_thresh + 24) : tb::rand_int(rng, -2048, 2047);
  return cfg;
}

// A power that wanders across the threshold and its hysteresis band.
int near(std::mt19937_64 &rng, int thresh, int hyst, int &walk) {
  if (tb::chance(rng, 0.02)) return tb::rand_int(rng, -2048, 2047);
  walk += tb::rand_int(rng, -3, 3);
  const int span = hyst + 6;
  if (walk > span) walk = span;
  if (walk < -span - hyst) walk = -span - hyst;
  return tb::clamp12(thresh + walk);
}

int run_random(const std::string &name, uint64_t seed, int segments, int segment_cycles) {
  tb::Result result(name);
  std::printf("seed %llu\n", static_cast<unsigned long long>(seed));
  std::mt19937_64 rng(seed);
  Bench bench;
  bench.reset(result);
  std::array<int, 11> walk{};
  std::array<uint64_t, 4> seen{};  // primary idle, bitmap changes, secondaries busy, secondaries idle
  CcaOut prev;

  for (int s = 0; s < segments && !result.failed(); ++s) {
    const CcaConfig cfg = random_config(rng);
    const int cadence = tb::chance(rng, 0.7) ? 32 : tb::rand_int(rng, 1, 64);
    const bool irregular = tb::chance(rng, 0.2);
    const int phase = tb::rand_int(rng, 0, cadence - 1);
    int refill = tb::rand_int(rng, 0, 300);
    int disable = 0;
    bool pd = false;
    if (s == segments / 2) bench.reset(result);
    for (int i = 0; i < segment_cycles; ++i) {
      if (bench.cycle > kWatchdog) {
        result.error(bench.cycle, "cycle watchdog");
        return result.finish();
      }
      CcaIn in;
      in.cfg = cfg;
      in.clear = i == 0 || tb::chance(rng, 1.0 / 8000);
      in.enable = true;
      if (disable > 0) {
        --disable;
        in.enable = false;
      } else if (tb::chance(rng, 1.0 / 5000)) {
        disable = tb::rand_int(rng, 1, 40);
      }
      if (refill > 0) --refill;
      else if (tb::chance(rng, 1.0 / 6000)) refill = tb::rand_int(rng, 1, 300);
      in.long_full = refill == 0;
      if (tb::chance(rng, 1.0 / 300)) pd = !pd;
      in.pd_busy = pd;
      in.long_valid = irregular ? tb::chance(rng, 1.0 / cadence) : (int)(bench.cycle % cadence) == phase;
      for (int k = 0; k < 8; ++k) in.ed_dbm[k] = near(rng, k == (int)(cfg.primary ^ 1) && tb::chance(rng, 0.5) ? cfg.s20_thresh : cfg.ed_thresh, cfg.hyst, walk[k]);
      in.s40_dbm = near(rng, cfg.s40_thresh, cfg.hyst, walk[8]);
      in.s80_dbm = near(rng, cfg.s80_thresh, cfg.hyst, walk[9]);
      bench.cycle_step(in, result);

      const CcaOut &o = bench.model.out();
      if (!o.primary_busy) ++seen[0];
      if (o.ed_bitmap != prev.ed_bitmap) ++seen[1];
      if ((o.sec20_busy && !prev.sec20_busy) || (o.sec40_busy && !prev.sec40_busy) || (o.sec80_busy && !prev.sec80_busy))
        ++seen[2];
      if ((!o.sec20_busy && prev.sec20_busy) || (!o.sec40_busy && prev.sec40_busy) || (!o.sec80_busy && prev.sec80_busy))
        ++seen[3];
      prev = o;
    }
  }
  std::printf("primary idle cycles %llu, bitmap changes %llu, secondary rises %llu falls %llu\n",
              (unsigned long long)seen[0], (unsigned long long)seen[1], (unsigned long long)seen[2],
              (unsigned long long)seen[3]);
  result.require(seen[0] >= 1000, "primary idle fewer than 1000 cycles");
  result.require(seen[1] >= 100, "bitmap changed fewer than 100 times");
  result.require(seen[2] >= 50 && seen[3] >= 50, "secondary busy changes fewer than 50");
  return result.finish();
}

// Hysteresis walk on one subchannel: up past the threshold, down inside the band, then below it.
int run_hyst(const std::string &name) {
  tb::Result result(name);
  Bench bench;
  bench.reset(result);
  for (uint32_t bw = 0; bw < 4; ++bw) {
    for (uint32_t primary = 0; primary < (1u << bw); ++primary) {
      CcaIn in;
      in.enable = true;
      in.long_full = true;
      in.cfg.bw = bw;
      in.cfg.primary = primary;
      in.cfg.ed_thresh = -248;
      in.cfg.hyst = 12;
      in.cfg.s20_thresh = -248;
      in.cfg.s40_thresh = -236;
      in.cfg.s80_thresh = -224;
      const int levels[] = {-300, -249, -248, -250, -260, -261, -247, -400};
      for (int step = 0; step < 8; ++step) {
        for (int i = 0; i < 128; ++i) {
          CcaIn x = in;
          x.clear = step == 0 && i == 0;
          x.long_valid = (i % 32) == 0;
          x.pd_busy = step == 6 && i > 60;
          for (int k = 0; k < 8; ++k) x.ed_dbm[k] = levels[(step + k) % 8];
          x.s40_dbm = levels[step] + 12;
          x.s80_dbm = levels[(step + 3) % 8] + 24;
          bench.cycle_step(x, result);
        }
      }
    }
  }
  return result.finish();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  const std::string mode = argc > 1 ? argv[1] : "random";
  const uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  if (mode == "random") return run_random("ctlm_cca_random_" + std::to_string(seed), seed, 80, 4000);
  if (mode == "hyst") return run_hyst("ctlm_cca_hyst");
  std::printf("FAIL ctlm_cca: unknown mode %s\n", mode.c_str());
  return 2;
}
