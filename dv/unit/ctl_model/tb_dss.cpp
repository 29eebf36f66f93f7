#include <cmath>
#include <cstdio>
#include <memory>
#include <string>

#include "Vgdf_dss.h"
#include "det_traffic.h"
#include "gdf_ctl_model.h"
#include "tb_common.h"

using gdf::ctl::DetIn;
using gdf::ctl::DssModel;

namespace {

const uint64_t kWatchdog = 3000000;

struct Bench {
  std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  std::unique_ptr<Vgdf_dss> dut{new Vgdf_dss(context.get())};
  DssModel model{kChainsBuilt};
  uint64_t cycle = 0;
  uint64_t trace_from = ~0ull, trace_to = 0;

  Bench() {
    if (const char *range = std::getenv("CTLM_TRACE"))
      std::sscanf(range, "%llu:%llu", (unsigned long long *)&trace_from, (unsigned long long *)&trace_to);
  }

  void drive(const DetIn &in) {
    Vgdf_dss &d = *dut;
    tb::drive_common(d, in);
    d.cfg_dss_thresh = in.dss_thresh;
    d.cfg_dss_syms = in.dss_syms;
  }

  void reset() {
    DetIn idle;
    drive(idle);
    tb::hold_reset(*dut);
    tb::release_reset(*dut);
    model.reset();
  }

  void cycle_step(const DetIn &in, tb::Result &result) {
    drive(in);
    dut->clk = 0;
    dut->eval();
    result.compare(cycle, "detect", (int)dut->detect, (int)model.detect());
    dut->clk = 1;
    dut->eval();
    const uint64_t ends = model.symbol_ends;
    model.step(in);
    if (cycle >= trace_from && cycle <= trace_to && model.symbol_ends != ends)
      std::printf("%llu symbol end n %llu evaluated %d N %u index %u det %d/%d\n", (unsigned long long)cycle,
                  (unsigned long long)model.trace.n, model.trace.evaluated, model.trace.symbols, model.trace.index,
                  model.detect(), dut->detect);
    if (cycle == trace_from || (cycle > trace_from && cycle <= trace_to && in.clear))
      std::printf("cfg mask %x thresh %u syms %u\n", in.chain_mask, in.dss_thresh, in.dss_syms);
    if (cycle >= trace_from && cycle <= trace_to && (in.settling[0] || in.settling[1] || in.settling[2] || in.settling[3]))
      std::printf("%llu settling %d%d%d%d rho %u %u %u %u\n", (unsigned long long)cycle, in.settling[0], in.settling[1],
                  in.settling[2], in.settling[3], in.rho[0], in.rho[1], in.rho[2], in.rho[3]);
    if (cycle >= trace_from && cycle <= trace_to && (in.restart || in.clear || !in.enable))
      std::printf("%llu restart %d clear %d enable %d\n", (unsigned long long)cycle, in.restart, in.clear, in.enable);
    ++cycle;
  }
};

int run_random(const std::string &name, uint64_t seed, int segments, int segment_cycles, bool rho_only,
               bool gain_writes = true) {
  tb::Result result(name);
  std::printf("seed %llu\n", static_cast<unsigned long long>(seed));
  std::mt19937_64 rng(seed);
  Bench bench;
  bench.reset();
  tb::DetTraffic traffic(rng);
  traffic.rho_only_ = rho_only;
  traffic.gain_writes_ = gain_writes;
  uint64_t rises = 0, high = 0;
  bool prev = false;
  for (int s = 0; s < segments && !result.failed(); ++s) {
    DetIn base;
    traffic.new_segment(base);
    if (s == segments / 2) bench.reset();
    for (int i = 0; i < segment_cycles; ++i) {
      if (bench.cycle > kWatchdog) {
        result.error(bench.cycle, "cycle watchdog");
        return result.finish();
      }
      DetIn in = base;
      traffic.next(bench.cycle, in);
      if (i == 0) in.clear = true;
      bench.cycle_step(in, result);
      const bool now = bench.model.detect();
      if (now && !prev) ++rises;
      if (now) ++high;
      prev = now;
    }
  }
  std::printf("detect rises %llu, cycles high %llu\n", (unsigned long long)rises, (unsigned long long)high);
  result.require(rises >= 20, "detect rose fewer than 20 times");
  result.require(high < bench.cycle / 2, "detect high for more than half the run");
  return result.finish();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  const std::string mode = argc > 1 ? argv[1] : "random";
  const uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  if (mode == "random") return run_random("ctlm_dss_random_" + std::to_string(seed), seed, 40, 20000, false);
  if (mode == "nogain") return run_random("ctlm_dss_nogain_" + std::to_string(seed), seed, 40, 20000, false, false);
  std::printf("FAIL ctlm_dss: unknown mode %s\n", mode.c_str());
  return 2;
}
