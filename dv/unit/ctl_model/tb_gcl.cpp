#include <array>
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>

#include "Vgdf_gcl.h"
#include "gdf_ctl_model.h"
#include "tb_common.h"

using gdf::ctl::GclConfig;
using gdf::ctl::GclIn;
using gdf::ctl::GclModel;
using gdf::ctl::GclOut;

namespace {

const uint64_t kWatchdog = 3000000;

struct Bench {
  std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  std::unique_ptr<Vgdf_gcl> dut{new Vgdf_gcl(context.get())};
  GclModel model{kChainsBuilt};
  uint64_t cycle = 0;

  void drive(const GclIn &in) {
    Vgdf_gcl &d = *dut;
    const GclConfig &c = in.cfg;
    d.enable = in.enable;
    d.clear = in.clear;
    d.cfg_chain_mask = c.chain_mask;
    d.cfg_bw = c.bw;
    d.cfg_settle = c.settle;
    uint32_t lna_gain = 0, step_index = 0, step_lna = 0;
    for (int s = 0; s < 4; ++s) {
      lna_gain |= (c.lna_gain[s] & 0xFF) << (8 * s);
      step_index |= (c.step_index[s] & 0x7F) << (7 * s);
      step_lna |= (c.step_lna[s] & 3) << (2 * s);
    }
    d.cfg_lna_gain = lna_gain;
    d.cfg_step_index = step_index;
    d.cfg_step_lna = step_lna;
    d.cfg_ta = c.ta & 0xFFF;
    d.cfg_td = c.td & 0xFFF;
    d.cfg_loop_n = c.loop_n;
    d.cfg_loop_dev = c.loop_dev;
    d.cfg_loop_large = c.loop_large;
    d.cfg_loop_small = c.loop_small;
    d.cfg_track_en = c.track_en;
    d.cfg_hist_wait = c.hist_wait & 0xFF;
    d.ts_now = in.ts_now;
    d.cmd_init = in.cmd_init;
    d.cmd_coarse = in.cmd_coarse;
    d.cmd_fine = in.cmd_fine;
    d.cmd_hold = in.cmd_hold;
    d.cmd_relock = in.cmd_relock;
    d.cmd_relock_bw = in.cmd_relock_bw;
    d.cmd_stf_ts = in.cmd_stf_ts;
    d.cmd_ltf_ts = in.cmd_ltf_ts;
    d.short_valid = in.short_valid;
    uint64_t adc = 0, p20 = 0, hist = 0;
    uint32_t fill = 0;
    for (int n = 0; n < 4; ++n) {
      adc = tb::put64(adc, 12 * n, 12, in.adc_dbfs[n] & 0xFFF);
      p20 = tb::put64(p20, 12 * n, 12, in.p20_dbfs[n] & 0xFFF);
      hist = tb::put64(hist, 12 * n, 12, in.hist_dbfs[n] & 0xFFF);
      fill |= (in.short_fill[n] ? 1u : 0u) << n;
    }
    d.adc_dbfs = tb::chains_only(adc, 12);
    d.p20_dbfs = tb::chains_only(p20, 12);
    d.hist_dbfs = tb::chains_only(hist, 12);
    d.short_fill = tb::chains_only(fill, 1);
    d.hist_done = in.hist_done;
  }

  void compare(const GclIn &in, tb::Result &r) {
    const GclOut e = model.out(in);
    const Vgdf_gcl &d = *dut;
    r.compare(cycle, "hist_req", (int)d.hist_req, (int)e.hist_req);
    if (e.hist_req) {
      r.compare(cycle, "hist_bw", (int)d.hist_bw, (int)e.hist_bw);
      r.compare(cycle, "hist_ts", (long long)d.hist_ts, (long long)e.hist_ts);
    }
    for (int n = 0; n < 4; ++n) {
      const std::string ch = "[" + std::to_string(n) + "]";
      r.compare(cycle, ("rfic_index" + ch).c_str(), (int)tb::get64(d.rfic_index, 7 * n, 7), (int)e.rfic_index[n]);
      r.compare(cycle, ("rfic_lna" + ch).c_str(), (int)tb::get64(d.rfic_lna, 2 * n, 2), (int)e.rfic_lna[n]);
      r.compare(cycle, ("rfic_strobe" + ch).c_str(), (int)((d.rfic_strobe >> n) & 1), (int)e.rfic_strobe[n]);
      r.compare(cycle, ("dc_freeze" + ch).c_str(), (int)((d.dc_freeze >> n) & 1), (int)e.dc_freeze[n]);
      r.compare(cycle, ("settling" + ch).c_str(), (int)((d.settling >> n) & 1), (int)e.settling[n]);
      r.compare(cycle, ("settle_end" + ch).c_str(), (int)((d.settle_end >> n) & 1), (int)e.settle_end[n]);
      r.compare(cycle, ("rho" + ch).c_str(), (int)tb::get64(d.rho, 8 * n, 8), (int)e.rho[n]);
      r.compare(cycle, ("theta" + ch).c_str(), gdf::ctl::sx(tb::get64(d.theta, 10 * n, 10), 10), e.theta[n]);
    }
    r.compare(cycle, "relock_valid", (int)d.relock_valid, (int)e.relock_valid);
    if (e.relock_valid) r.compare(cycle, "relock_ts", (long long)d.relock_ts, (long long)e.relock_ts);
    r.compare(cycle, "step", (int)d.step, (int)e.step);
    r.compare(cycle, "settle_busy", (int)d.settle_busy, (int)e.settle_busy);
    r.compare(cycle, "settle_done", (int)d.settle_done, (int)e.settle_done);
    r.compare(cycle, "settled", (int)d.settled, (int)e.settled);
    r.compare(cycle, "relock_done", (int)d.relock_done, (int)e.relock_done);
    r.compare(cycle, "relock_late", (int)d.relock_late, (int)e.relock_late);
  }

  void reset() {
    GclIn idle;
    drive(idle);
    tb::hold_reset(*dut);
    tb::release_reset(*dut);
    model.reset();
  }

  uint64_t trace_from = ~0ull, trace_to = 0;

  void cycle_step(const GclIn &in, tb::Result &result) {
    drive(in);
    dut->clk = 0;
    dut->eval();
    if (cycle >= trace_from && cycle <= trace_to) {
      const GclOut e = model.out(in);
      if (cycle == trace_from)
        std::printf("cfg ta %d td %d lna_gain %u %u %u %u\n", in.cfg.ta, in.cfg.td, in.cfg.lna_gain[0],
                    in.cfg.lna_gain[1], in.cfg.lna_gain[2], in.cfg.lna_gain[3]);
      std::printf("%llu adc0 %d index0 %d/%d lna0 %d/%d | ", (unsigned long long)cycle, in.adc_dbfs[0],
                  (int)tb::get64(dut->rfic_index, 0, 7), (int)e.rfic_index[0], (int)tb::get64(dut->rfic_lna, 0, 2),
                  (int)e.rfic_lna[0]);
      std::printf("%llu run %d%d cmd i%d c%d f%d h%d r%d sv %d hd %d | strobe %x/%x settling %x/%x end %x/%x done %d/%d step %d/%d settled %d/%d theta0 %d/%d\n",
                  (unsigned long long)cycle, in.enable, !in.clear, in.cmd_init, in.cmd_coarse, in.cmd_fine, in.cmd_hold,
                  in.cmd_relock, in.short_valid, in.hist_done, dut->rfic_strobe,
                  e.rfic_strobe[0] | e.rfic_strobe[1] << 1 | e.rfic_strobe[2] << 2 | e.rfic_strobe[3] << 3, dut->settling,
                  e.settling[0] | e.settling[1] << 1 | e.settling[2] << 2 | e.settling[3] << 3, dut->settle_end,
                  e.settle_end[0] | e.settle_end[1] << 1 | e.settle_end[2] << 2 | e.settle_end[3] << 3,
                  dut->settle_done, e.settle_done, dut->step, e.step, dut->settled, e.settled,
                  gdf::ctl::sx(tb::get64(dut->theta, 0, 10), 10), e.theta[0]);
    }
    compare(in, result);
    dut->clk = 1;
    dut->eval();
    model.step(in);
    ++cycle;
  }
};

GclConfig random_config(std::mt19937_64 &rng, bool long_runs) {
  GclConfig c;
  c.chain_mask = tb::chance(rng, 0.6) ? 0xF : tb::rand_int(rng, 0, 15);
  c.bw = tb::rand_int(rng, 0, 3);
  const int settle_kind = tb::rand_int(rng, 0, 3);
  c.settle = settle_kind == 0 ? tb::rand_int(rng, 0, 3) : settle_kind == 3 ? tb::rand_int(rng, 0, 1023) : tb::rand_int(rng, 4, 200);
  for (int s = 0; s < 4; ++s) {
    c.lna_gain[s] = tb::chance(rng, 0.8) ? tb::rand_int(rng, 0, 40) : tb::rand_int(rng, 0, 255);
    c.step_index[s] = tb::rand_int(rng, 0, 127);
    c.step_lna[s] = tb::rand_int(rng, 0, 3);
  }
  c.ta = tb::chance(rng, 0.6) ? tb::rand_int(rng, -120, -20) : tb::rand_int(rng, -2048, 2047);
  c.td = tb::chance(rng, 0.6) ? tb::rand_int(rng, -120, -20) : tb::rand_int(rng, -2048, 2047);
  c.loop_n = tb::chance(rng, 0.1) ? 0 : tb::rand_int(rng, 1, tb::chance(rng, 0.7) ? 20 : 63);
  c.loop_dev = tb::chance(rng, 0.7) ? tb::rand_int(rng, 0, 16) : tb::rand_int(rng, 0, 255);
  c.loop_large = tb::rand_int(rng, 0, tb::chance(rng, 0.8) ? 3 : 15);
  c.loop_small = tb::rand_int(rng, 0, tb::chance(rng, 0.8) ? 5 : 15);
  c.track_en = tb::chance(rng, 0.5);
  // own generator, so the other draws stay as they were
  static std::mt19937_64 wait_rng(0x68697374ull);
  if (tb::chance(wait_rng, 0.5)) c.hist_wait = tb::rand_int(wait_rng, 0, 255);
  if (long_runs && tb::chance(rng, 0.1)) {
    c.loop_n = 63;  // longest run, every sample within
    c.loop_dev = 255;
  }
  return c;
}

// Commands the way the receive state machine issues them, with the history answered here.
struct Sequencer {
  enum Phase { kIdle, kInitWait, kCoarseWait, kMeasure, kLoop, kHold };
  std::mt19937_64 &rng;
  bool random_commands;
  GclConfig cfg;
  Phase phase = kIdle;
  int wait = 0;
  int coarse_left = 0;
  int hold_left = 0;
  int hist_delay = -1;
  int fine_age = 100;  // cycles since the last cmd_fine
  int disable_left = 0;
  int phase_cycles = 0;
  std::array<int, 4> target{};
  std::array<int, 4> adc_level{};
  std::array<int, 4> refill{};

  Sequencer(std::mt19937_64 &r, bool random) : rng(r), random_commands(random) {}

  void new_config(const GclConfig &c) {
    cfg = c;
    phase = kIdle;
    wait = tb::rand_int(rng, 1, 20);
    for (int n = 0; n < 4; ++n) {
      target[n] = tb::rand_int(rng, -400, 400);
      adc_level[n] = cfg.ta + tb::rand_int(rng, -120, 120);
    }
  }

  GclIn next(uint64_t cycle, uint32_t ts, const GclOut &seen, uint32_t settle_count) {
    GclIn in;
    in.cfg = cfg;
    in.ts_now = ts;
    in.enable = true;
    ++fine_age;
    ++phase_cycles;

    // powers
    in.short_valid = cycle % 16 == 5;
    for (int n = 0; n < 4; ++n) {
      if (seen.settle_end[n]) refill[n] = tb::rand_int(rng, 0, 260);
      if (refill[n] > 0) --refill[n];
      in.short_fill[n] = refill[n] == 0 && !tb::chance(rng, 0.01);
      if (tb::chance(rng, 0.002)) target[n] = tb::rand_int(rng, -500, 500);
      const int noise = tb::chance(rng, 0.9) ? tb::rand_int(rng, -3, 3) : tb::rand_int(rng, -60, 60);
      in.p20_dbfs[n] = tb::clamp12(cfg.td - target[n] + noise);
      adc_level[n] = tb::clamp12(adc_level[n] + tb::rand_int(rng, -2, 2));
      in.adc_dbfs[n] = tb::chance(rng, 0.03) ? tb::rand_int(rng, -2048, 2047) : adc_level[n];
      in.hist_dbfs[n] = tb::chance(rng, 0.1) ? tb::rand_int(rng, -2048, 2047) : tb::clamp12(cfg.td + tb::rand_int(rng, -300, 300));
    }

    // enable drops, kept clear of a fine write in flight
    if (disable_left > 0) {
      --disable_left;
      in.enable = false;
      if (disable_left == 0) phase = kIdle;
      return in;
    }
    if (fine_age > 3 && tb::chance(rng, 1.0 / 20000)) {
      disable_left = tb::rand_int(rng, 1, 30);
      in.enable = false;
      hist_delay = -1;
      return in;
    }

    // history answer
    if (hist_delay > 0) --hist_delay;
    if (hist_delay == 0) {
      in.hist_done = true;
      hist_delay = -1;
    } else if (tb::chance(rng, 0.0005)) {
      in.hist_done = true;  // with no request pending, ignored
    }

    // A write whose strobe falls in the settle-end cycle of the previous one is left out (open question).
    if (random_commands && tb::chance(rng, 0.003)) {
      const int pick = tb::rand_int(rng, 0, 3);
      if ((pick < 2 && settle_count == 1) || (pick >= 2 && settle_count == 3)) return in;
      in.cmd_init = pick == 0;
      in.cmd_coarse = pick == 1;
      in.cmd_fine = pick >= 2;
      if (in.cmd_fine) fine_age = 0;
      phase = in.cmd_fine ? kLoop : kCoarseWait;
      phase_cycles = 0;
      wait = 0;
      return in;
    }

    switch (phase) {
      case kIdle:
        if (--wait <= 0) {
          in.cmd_init = true;
          phase = kInitWait;
          phase_cycles = 0;
          coarse_left = tb::rand_int(rng, 0, 5);
        }
        break;
      case kInitWait:
      case kCoarseWait:
        if (seen.settle_done || phase_cycles > 1200) {
          wait = tb::rand_int(rng, 0, 40);
          phase = kMeasure;
          phase_cycles = 0;
        }
        break;
      case kMeasure:
        if (--wait > 0) break;
        if (coarse_left > 0) {
          --coarse_left;
          in.cmd_coarse = true;
          phase = kCoarseWait;
        } else {
          in.cmd_fine = true;
          fine_age = 0;
          phase = kLoop;
        }
        phase_cycles = 0;
        break;
      case kLoop:
        if ((seen.settled && tb::chance(rng, 0.01)) || phase_cycles > 4000) {
          phase = kHold;
          phase_cycles = 0;
          hold_left = tb::rand_int(rng, 100, 3000);
        } else if (tb::chance(rng, 0.0004)) {
          in.cmd_hold = true;
        }
        break;
      case kHold:
        in.cmd_hold = true;
        if (phase_cycles == 20 && tb::chance(rng, 0.7)) {
          in.cmd_relock = true;
          in.cmd_relock_bw = tb::rand_int(rng, 0, 3);
          const int before = 1216 + tb::rand_int(rng, 0, 1400);
          in.cmd_stf_ts = (ts - before) & 0xFFFFFF;
          in.cmd_ltf_ts = (in.cmd_stf_ts + 1280) & 0xFFFFFF;
          // mostly within the power unit's 60 cycles, some around the wait limit, some never
          const int kind = tb::rand_int(rng, 0, 9);
          hist_delay = kind < 7 ? tb::rand_int(rng, 1, 60) : kind < 9 ? tb::rand_int(rng, 252, 260) : -1;
        }
        if (tb::chance(rng, 0.002)) {
          in.cmd_init = tb::chance(rng, 0.5);  // refused under hold
          in.cmd_fine = !in.cmd_init;
        }
        if (--hold_left <= 0 && hist_delay < 0) {
          phase = tb::chance(rng, 0.3) ? kLoop : kIdle;
          wait = tb::rand_int(rng, 1, 50);
          phase_cycles = 0;
        }
        break;
    }
    return in;
  }
};

int run_random(const std::string &name, uint64_t seed, bool random_commands, int segments, int segment_cycles) {
  tb::Result result(name);
  std::printf("seed %llu\n", static_cast<unsigned long long>(seed));
  std::mt19937_64 rng(seed);
  Bench bench;
  if (const char *range = std::getenv("CTLM_TRACE")) std::sscanf(range, "%llu:%llu", (unsigned long long *)&bench.trace_from, (unsigned long long *)&bench.trace_to);
  bench.reset();
  Sequencer seq(rng, random_commands);
  uint32_t ts = 0xFFFFFF - 20000;  // wraps inside the run
  std::array<uint64_t, 7> seen{};  // strobes, settle_done, settled, fine without strobe, relock, late, step 3
  bool prev_settled = false;

  for (int s = 0; s < segments && !result.failed(); ++s) {
    if (s == segments / 2) {
      bench.reset();
      seq.hist_delay = -1;
      seq.disable_left = 0;
    }
    seq.new_config(random_config(rng, !random_commands));
    for (int i = 0; i < segment_cycles; ++i) {
      if (bench.cycle > kWatchdog) {
        result.error(bench.cycle, "cycle watchdog");
        return result.finish();
      }
      GclIn probe;
      probe.cfg = seq.cfg;
      GclIn in = seq.next(bench.cycle, ts, bench.model.out(probe), bench.model.settle_count());
      if (i == 0) in.clear = true;
      bench.cycle_step(in, result);
      ts = (ts + 1) & 0xFFFFFF;

      const GclOut o = bench.model.out(in);
      if (o.rfic_strobe[0] || o.rfic_strobe[1] || o.rfic_strobe[2] || o.rfic_strobe[3]) ++seen[0];
      if (o.settle_done) ++seen[1];
      if (o.settled && !prev_settled) ++seen[2];
      prev_settled = o.settled;
      if (o.relock_valid) ++seen[4];
      if (o.relock_late) ++seen[5];
      if (o.step == 3) ++seen[6];
    }
  }
  std::printf("strobe cycles %llu, settle_done %llu, settled rises %llu, relocks %llu (late %llu), step 3 cycles %llu\n",
              (unsigned long long)seen[0], (unsigned long long)seen[1], (unsigned long long)seen[2],
              (unsigned long long)seen[4], (unsigned long long)seen[5], (unsigned long long)seen[6]);
  std::printf("fine writes that moved the LNA state %llu\n", (unsigned long long)bench.model.fine_lna_moves());
  result.require(seen[0] >= 50, "fewer than 50 strobe cycles");
  result.require(bench.model.fine_lna_moves() >= 10, "fewer than 10 fine writes that moved the LNA state");
  std::printf("relocks dropped without hist_done %llu\n", (unsigned long long)bench.model.relock_drops());
  result.require(seen[2] >= 10, "settled rose fewer than 10 times");
  if (!random_commands) {
    result.require(seen[4] >= 10, "fewer than 10 relocks");
    result.require(seen[5] >= 2, "fewer than 2 late relocks");
    result.require(bench.model.relock_drops() >= 2, "fewer than 2 relocks dropped without hist_done");
  }
  return result.finish();
}

// Fine write cancelled by a command or hold in the two cycles after it.
int run_fine_cancel(const std::string &name) {
  tb::Result result(name);
  Bench bench;
  bench.reset();
  GclIn base;
  base.enable = true;
  base.cfg.chain_mask = 0xF;
  base.cfg.settle = 20;
  base.cfg.lna_gain = {0, 10, 20, 30};
  base.cfg.step_index = {60, 40, 20, 5};
  base.cfg.step_lna = {3, 2, 1, 0};
  base.cfg.ta = -60;
  base.cfg.td = -80;
  for (int n = 0; n < 4; ++n) {
    base.adc_dbfs[n] = -100 + 8 * n;
    base.p20_dbfs[n] = -90;
    base.short_fill[n] = true;
  }
  uint32_t ts = 100;
  auto run = [&](int cycles, auto &&shape) {
    for (int i = 0; i < cycles; ++i) {
      GclIn in = base;
      in.ts_now = ts++;
      in.short_valid = bench.cycle % 16 == 3;
      shape(i, in);
      bench.cycle_step(in, result);
    }
  };

  // second command at c+1 or c+2, then hold at c+1 or c+2
  const char *cases[] = {"fine", "init", "coarse", "hold"};
  for (int which = 0; which < 4; ++which) {
    for (int at = 1; at <= 2; ++at) {
      run(80, [](int i, GclIn &in) { in.cmd_init = i == 0; });
      run(400, [&](int i, GclIn &in) {
        in.cmd_fine = i == 0 || (which == 0 && i == at);
        in.cmd_init = which == 1 && i == at;
        in.cmd_coarse = which == 2 && i == at;
        in.cmd_hold = which == 3 && i == at;
        in.adc_dbfs[0] += i > 0 ? 40 : 0;  // the later command measures a different gain
      });
      std::printf("%s at c+%d: %d mismatches so far\n", cases[which], at, result.errors());
    }
  }
  return result.finish();
}

// Relock outcomes: history answer at the wait limit and one cycle past it, and a
// command or a new request in the hist_done cycle. Each case also checks the
// outputs named in the notes directly.
int run_relock_wait(const std::string &name) {
  tb::Result result(name);
  Bench bench;
  bench.reset();
  GclIn base;
  base.enable = true;
  base.cfg.chain_mask = 0xF;
  base.cfg.settle = 20;
  base.cfg.lna_gain = {0, 10, 20, 30};
  base.cfg.step_index = {60, 40, 20, 5};
  base.cfg.step_lna = {3, 2, 1, 0};
  base.cfg.ta = -60;
  base.cfg.td = -80;
  for (int n = 0; n < 4; ++n) {
    base.adc_dbfs[n] = -70;
    base.p20_dbfs[n] = -90;
    base.short_fill[n] = true;
    base.hist_dbfs[n] = -200 + 10 * n;
  }
  const int kRelockTheta0 = -80 - (-200);
  uint32_t ts = 5000;
  auto theta0 = [&]() { return gdf::ctl::sx(tb::get64(bench.dut->theta, 0, 10), 10); };

  // init, fine, loop to settled, then hold and a relock request
  auto lock = [&]() {
    for (int i = 0; i < 600; ++i) {
      GclIn in = base;
      in.ts_now = ts++;
      in.cmd_init = i == 0;
      in.cmd_fine = i == 100;
      in.short_valid = bench.cycle % 16 == 3;
      bench.cycle_step(in, result);
    }
  };

  enum Case { kAtLimit, kPastLimit, kInit, kFine, kNewRequest, kCases };
  const char *names[] = {"hist_done at r+256", "hist_done at r+257", "init with hist_done", "fine with hist_done",
                         "cmd_relock with hist_done"};
  for (int which = 0; which < kCases; ++which) {
    lock();
    const int done_at = which == kAtLimit ? 256 : which == kPastLimit ? 257 : 40;
    int theta_before = 0, relock_seen = 0, late_seen = 0, late_at = -1;
    for (int i = 0; i < 400; ++i) {
      GclIn in = base;
      in.ts_now = ts++;
      in.cmd_hold = which != kInit && which != kFine;
      in.cmd_relock = i == 0 || (which == kNewRequest && i == done_at);
      in.cmd_stf_ts = (in.ts_now - 1300) & 0xFFFFFF;
      in.cmd_ltf_ts = (in.cmd_stf_ts + 1280) & 0xFFFFFF;
      in.hist_done = i == done_at || (which == kNewRequest && i == done_at + 30);
      in.cmd_init = which == kInit && i == done_at;
      in.cmd_fine = which == kFine && i == done_at;
      if (i == done_at) theta_before = theta0();
      bench.cycle_step(in, result);
      if (bench.dut->relock_valid) ++relock_seen;
      if (bench.dut->relock_late) {
        ++late_seen;
        late_at = i;
      }
      if ((i == done_at && which == kAtLimit) || (i == done_at + 30 && which == kNewRequest))
        result.compare(bench.cycle, "theta[0] after hist_done", theta0(), kRelockTheta0);
      if (i == done_at && (which == kPastLimit || which == kNewRequest))
        result.compare(bench.cycle, "theta[0] after a hist_done that is not taken", theta0(), theta_before);
      if (i == done_at && which == kInit) result.compare(bench.cycle, "theta[0] after init", theta0(), 0);
    }
    const int relocks_expected = which == kAtLimit ? 1 : which == kNewRequest ? 1 : 0;
    result.compare(bench.cycle, (std::string(names[which]) + ": relock_valid pulses").c_str(), relock_seen,
                   relocks_expected);
    if (which == kPastLimit) {
      result.compare(bench.cycle, "dropped relock: relock_late pulses", late_seen, 1);
      result.compare(bench.cycle, "dropped relock: relock_late cycle", late_at, 256);
    } else if (which != kAtLimit) {
      result.compare(bench.cycle, (std::string(names[which]) + ": relock_late pulses").c_str(), late_seen, 0);
    }
    std::printf("%s: %d mismatches so far\n", names[which], result.errors());
  }
  return result.finish();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  const std::string mode = argc > 1 ? argv[1] : "script";
  const uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  if (mode == "script") return run_random("ctlm_gcl_script_" + std::to_string(seed), seed, false, 60, 10000);
  if (mode == "random") return run_random("ctlm_gcl_random_" + std::to_string(seed), seed, true, 60, 10000);
  if (mode == "fine_cancel") return run_fine_cancel("ctlm_gcl_fine_cancel");
  if (mode == "relock_wait") return run_relock_wait("ctlm_gcl_relock_wait");
  std::printf("FAIL ctlm_gcl: unknown mode %s\n", mode.c_str());
  return 2;
}
