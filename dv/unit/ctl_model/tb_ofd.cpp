#include <cmath>
#include <cstdio>
#include <memory>
#include <string>

#include "Vgdf_ofd.h"
#include "det_traffic.h"
#include "gdf_ctl_model.h"
#include "tb_common.h"

using gdf::ctl::DetIn;
using gdf::ctl::OfdModel;

namespace {

const uint64_t kWatchdog = 3000000;

struct Bench {
  std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  std::unique_ptr<Vgdf_ofd> dut{new Vgdf_ofd(context.get())};
  OfdModel model{kChainsBuilt};
  uint64_t cycle = 0;
  uint64_t trace_from = ~0ull, trace_to = 0;

  Bench() {
    if (const char *range = std::getenv("CTLM_TRACE"))
      std::sscanf(range, "%llu:%llu", (unsigned long long *)&trace_from, (unsigned long long *)&trace_to);
  }

  void drive(const DetIn &in) {
    Vgdf_ofd &d = *dut;
    tb::drive_common(d, in);
    d.cfg_ofd_win = in.ofd_win;
    d.cfg_ofd_plateau = in.ofd_plateau;
    d.cfg_ofd_peaks = in.ofd_peaks;
    d.cfg_ofd_thresh = in.ofd_thresh;
    d.cfg_ofd_xthresh = in.ofd_xthresh;
    d.cfg_tmpl_miss = in.ofd_miss & 0x1F;
    for (int k = 0; k < 16; ++k) tb::put_field(d.cfg_ofd_tmpl, 8 * k, 8, in.ofd_tmpl[k]);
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
    const uint64_t before = model.samples();
    model.step(in);
    if (cycle >= trace_from && cycle <= trace_to && model.samples() != before) {
      const auto &t = model.trace;
      std::printf("%llu n %llu peval %d plat %d (%.3f) R %u V %u teval %d peak %d (%.3f) L %u H %u run0 %u det %d/%d\n",
                  (unsigned long long)cycle, (unsigned long long)t.n, t.plateau_eval, t.plateau, t.plateau_margin, t.run,
                  t.valid_terms, t.template_eval, t.peak, t.peak_margin, t.entry, t.age, t.chain_run0, model.detect(), dut->detect);
      std::printf("    Cs %lld %lld P1s %llu P2s %llu\n", (long long)t.cs_i, (long long)t.cs_q, (unsigned long long)t.p1s,
                  (unsigned long long)t.p2s);
    }
    if (cycle == trace_from || (cycle > trace_from && cycle <= trace_to && in.clear))
      std::printf("cfg mask %x win %u plateau %u peaks %u thresh %u xthresh %u\n", in.chain_mask, in.ofd_win,
                  in.ofd_plateau, in.ofd_peaks, in.ofd_thresh, in.ofd_xthresh);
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
  std::printf("detect rises %llu, cycles high %llu, samples %llu\n", (unsigned long long)rises,
              (unsigned long long)high, (unsigned long long)bench.model.samples());
  result.require(rises >= 20, "detect rose fewer than 20 times");
  result.require(high < bench.cycle / 2, "detect high for more than half the run");
  return result.finish();
}

// A training field on every chain with one gain write on chain 0 part way in.
int run_settle(const std::string &name) {
  tb::Result result(name);
  Bench bench;
  bench.reset();
  std::mt19937_64 rng(7);
  double pattern_i[16], pattern_q[16];
  const double peak = tb::draw_pattern(rng, pattern_i, pattern_q);
  DetIn base;
  base.enable = true;
  for (int k = 0; k < 16; ++k) base.ofd_tmpl[k] = tb::template_entry(pattern_i[k], pattern_q[k], peak);
  base.rho.fill(40);
  const int deltas[] = {0, -6, 6, -12, 9, 1, -1};
  const char *sweep = std::getenv("CTLM_OFD_OFFSET");
  for (int settle_len : {0, 20}) {
    for (int delta : deltas) {
      const int offset = sweep ? std::atoi(sweep) : 3;
      const int before = result.errors();
      int rho0 = 40;
      for (int i = 0; i < 5008; ++i) {
        DetIn in = base;
        in.restart = i == 0;
        const int n = i / 16;
        if (i == 16 * 40 + offset) rho0 = 40 + delta;
        in.settling[0] = delta != 0 || settle_len > 0 ? (i >= 16 * 40 + offset && i < 16 * 40 + offset + settle_len) : false;
        in.rho[0] = rho0;
        in.meas_valid = i % 16 == 5;
        for (int c = 0; c < 4; ++c) {
          const double gain = c == 0 && i >= 16 * 40 + offset ? std::pow(10.0, delta / 20.0) : 1.0;
          in.meas_i[c] = static_cast<int>(std::lround(pattern_i[n % 16] * 2000 * gain));
          in.meas_q[c] = static_cast<int>(std::lround(pattern_q[n % 16] * 2000 * gain));
        }
        bench.cycle_step(in, result);
      }
      std::printf("settle %d cycles, rho step %+d dB: %d mismatches\n", settle_len, delta, result.errors() - before);
    }
  }
  return result.finish();
}

// Gain steps near a restart: the step from 0 to 20 cycles after it, and a restart inside the lead.
int run_coarse(const std::string &name) {
  tb::Result result(name);
  Bench bench;
  bench.reset();
  std::mt19937_64 rng(11);
  double pattern_i[16], pattern_q[16];
  const double peak = tb::draw_pattern(rng, pattern_i, pattern_q);
  DetIn base;
  base.enable = true;
  for (int k = 0; k < 16; ++k) base.ofd_tmpl[k] = tb::template_entry(pattern_i[k], pattern_q[k], peak);
  int rho = 60;
  uint64_t rises = 0;
  bool prev = false;
  for (int variant = 0; variant < 2; ++variant) {
    for (int gap = 0; gap <= 20; ++gap) {
      const int before = result.errors();
      const int restart_at = 8 * 16 + 2;
      const int step_at = variant == 0 ? restart_at + gap : restart_at - 10 * gap - 1;
      const int settle = 1 + gap % 4 * 20;
      for (int i = 0; i < 3008; ++i) {
        DetIn in = base;
        in.restart = i == restart_at;
        if (i == step_at) rho = rho == 60 ? 36 : 60;
        in.rho.fill(rho);
        in.settling.fill(i >= step_at && i < step_at + settle);
        in.meas_valid = i % 16 == 5;
        const double gain = std::pow(10.0, (rho - 60) / 20.0) * (rho == 60 ? 8.0 : 1.0);
        for (int c = 0; c < 4; ++c) {
          in.meas_i[c] = static_cast<int>(std::max(-32768.0, std::min(32767.0, std::round(pattern_i[(i / 16) % 16] * 4000 * gain))));
          in.meas_q[c] = static_cast<int>(std::max(-32768.0, std::min(32767.0, std::round(pattern_q[(i / 16) % 16] * 4000 * gain))));
        }
        bench.cycle_step(in, result);
        const bool now = bench.model.detect();
        if (now && !prev) ++rises;
        prev = now;
      }
      if (result.errors() != before)
        std::printf("variant %d gap %d: %d mismatches\n", variant, gap, result.errors() - before);
    }
  }
  std::printf("detect rises %llu\n", (unsigned long long)rises);
  result.require(rises >= 20, "detect rose fewer than 20 times");
  return result.finish();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  const std::string mode = argc > 1 ? argv[1] : "random";
  const uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  if (mode == "random") return run_random("ctlm_ofd_random_" + std::to_string(seed), seed, 40, 20000, false);
  if (mode == "nogain") return run_random("ctlm_ofd_nogain_" + std::to_string(seed), seed, 40, 20000, false, false);
  if (mode == "rho_only") return run_random("ctlm_ofd_rho_only_" + std::to_string(seed), seed, 40, 20000, true);
  if (mode == "settle") return run_settle("ctlm_ofd_settle");
  if (mode == "coarse") return run_coarse("ctlm_ofd_coarse");
  std::printf("FAIL ctlm_ofd: unknown mode %s\n", mode.c_str());
  return 2;
}
