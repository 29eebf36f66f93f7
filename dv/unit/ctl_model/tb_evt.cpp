#include <array>
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>

#include "Vgdf_evt.h"
#include "gdf_ctl_model.h"
#include "tb_common.h"

using gdf::ctl::EvtConfig;
using gdf::ctl::EvtIn;
using gdf::ctl::EvtModel;
using gdf::ctl::EvtOut;

namespace {

const uint64_t kWatchdog = 2000000;

struct Bench {
  std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  std::unique_ptr<Vgdf_evt> dut{new Vgdf_evt(context.get())};
  EvtModel model{kChainsBuilt};
  uint64_t cycle = 0;

  void drive(const EvtIn &in) {
    Vgdf_evt &d = *dut;
    d.enable = in.enable;
    d.clear = in.clear;
    d.cfg_chain_mask = in.cfg.chain_mask;
    d.cfg_bw = in.cfg.bw;
    d.cfg_primary = in.cfg.primary;
    d.cfg_sat_thresh = in.cfg.sat_thresh;
    d.cfg_clip_win = in.cfg.clip_win;
    d.cfg_det_thresh = in.cfg.det_thresh & 0xFFF;
    d.cfg_rise_thresh = in.cfg.rise_thresh & 0xFFF;
    d.cfg_rise_one = in.cfg.rise_one & 0xF;
    d.cfg_loss_thresh = in.cfg.loss_thresh & 0xFFF;
    d.cfg_loss_hold = in.cfg.loss_hold;
    d.cfg_nbr_margin = in.cfg.nbr_margin & 0xFFF;
    // the window as gdf_pwr clamps it
    const uint32_t win = in.cfg.short_win & 0x3F;
    d.short_win = win < 4 ? 4 : (win > 32 ? 32 : win);
    d.cfg_nbr_hold = in.cfg.nbr_hold & 0x1F;
    d.cfg_nbr_quiet = in.cfg.nbr_quiet & 0x1F;
    d.cfg_rise_wait = in.cfg.rise_wait & 0x7F;
    d.cfg_onset_drop = in.cfg.onset_drop & 0xFF;
    d.cfg_onset_wait = in.cfg.onset_wait & 7;
    uint32_t clips = 0;
    for (int n = 0; n < 4; ++n) clips |= (in.clip_count[n] & 0xFF) << (8 * n);
    d.clip_count = tb::chains_only(clips, 8);
    d.gain_write = in.gain_write;
    d.settling = in.settling;
    d.dc_load = in.dc_load;
    d.short_valid = in.short_valid;
    d.p20_dbm = in.p20_dbm & 0xFFF;
    d.p20_old_dbm = in.p20_old_dbm & 0xFFF;
    d.loss_dbm = in.loss_dbm & 0xFFF;
    for (int k = 0; k < 8; ++k) tb::put_field(d.sub_dbm, 12 * k, 12, in.sub_dbm[k] & 0xFFF);
    d.short_full = in.short_full;
    d.ign_loss_en = in.ign_loss_en;
    d.ign_loss_dbm = in.ign_loss_dbm & 0xFFF;
  }

  void reset() {
    EvtIn idle;
    drive(idle);
    tb::hold_reset(*dut);
    tb::release_reset(*dut);
    model.reset();
  }

  void cycle_step(const EvtIn &in, tb::Result &result) {
    drive(in);
    dut->clk = 0;
    dut->eval();
    const EvtOut &expect = model.out();
    result.compare(cycle, "sat", (int)dut->sat, (int)expect.sat);
    result.compare(cycle, "detect", (int)dut->detect, (int)expect.detect);
    result.compare(cycle, "rise", (int)dut->rise, (int)expect.rise);
    result.compare(cycle, "loss", (int)dut->loss, (int)expect.loss);
    result.compare(cycle, "nbr_block", (int)dut->nbr_block, (int)expect.nbr_block);
    result.compare(cycle, "nbr_quiet", (int)dut->nbr_quiet, (int)expect.nbr_quiet);
    result.compare(cycle, "nbr_take", (int)dut->nbr_take, (int)expect.nbr_take);
    result.compare(cycle, "nbr_level", (int)dut->nbr_level, (int)((uint32_t)expect.nbr_level & 0xFFFu));
    result.compare(cycle, "cnt_inc", (int)dut->cnt_inc, (int)expect.cnt_inc);
    dut->clk = 1;
    dut->eval();
    model.step(in);
    ++cycle;
  }
};

// RANDOM CONFIGURATION
EvtConfig random_config(std::mt19937_64 &rng) {
  EvtConfig cfg;
  cfg.chain_mask = tb::rand_int(rng, 0, 15);
  cfg.bw = tb::rand_int(rng, 0, 3);
  cfg.primary = tb::chance(rng, 0.85) ? tb::rand_int(rng, 0, (1 << cfg.bw) - 1) : tb::rand_int(rng, 0, 7);
  cfg.sat_thresh = tb::chance(rng, 0.1) ? 0 : tb::rand_int(rng, 0, 255);
  cfg.clip_win = tb::rand_int(rng, 0, 255);
  cfg.det_thresh = tb::rand_int(rng, -2048, 2047);
  cfg.rise_thresh = tb::chance(rng, 0.7) ? tb::rand_int(rng, -64, 200) : tb::rand_int(rng, -2048, 2047);
  cfg.loss_thresh = tb::chance(rng, 0.5) ? tb::clamp12(cfg.det_thresh + tb::rand_int(rng, -200, 50))
                                         : tb::rand_int(rng, -2048, 2047);
  const int hold_kind = tb::rand_int(rng, 0, 3);
  cfg.loss_hold = hold_kind == 0 ? tb::rand_int(rng, 0, 8)
                  : hold_kind == 1 ? tb::rand_int(rng, 0, 400)
                  : hold_kind == 2 ? tb::rand_int(rng, 0, 3000)
                                   : tb::rand_int(rng, 0, 65535);
  cfg.nbr_margin = tb::chance(rng, 0.7) ? tb::rand_int(rng, -100, 200) : tb::rand_int(rng, -2048, 2047);
  cfg.short_win = tb::chance(rng, 0.5) ? 16 : tb::rand_int(rng, 0, 63);
  static std::mt19937_64 one_rng(0x6f6e65ull);
  cfg.rise_one = tb::chance(one_rng, 0.5) ? 8 : tb::rand_int(one_rng, 0, 15);
  // The guard fields draw from their own generator, so the other draws stay as they were.
  static std::mt19937_64 guard_rng(0x67756172ull);
  if (tb::chance(guard_rng, 0.5)) {
    cfg.nbr_hold = tb::rand_int(guard_rng, 0, 31);
    cfg.nbr_quiet = tb::rand_int(guard_rng, 0, 31);
    cfg.onset_wait = tb::rand_int(guard_rng, 0, 7);
    cfg.rise_wait = tb::rand_int(guard_rng, 0, 127);
    cfg.onset_drop = tb::rand_int(guard_rng, 0, 255);
  }
  return cfg;
}

// RANDOM TRAFFIC
struct Traffic {
  std::mt19937_64 &rng;
  EvtConfig cfg;
  int phase = 0;
  int centre = 0;
  int level = 0;
  int write_gap = 1000;
  int settle_left = 0;
  int load_left = -1;  // cycles to the DC load after a settle, none when negative
  int refill_left = 0;
  int disable_left = 0;
  int no_ref_left = 0;  // gdf_pwr reads +2047 for p20_old_dbm without a full reference
  int ignore_left = 0;  // IGNORE loss level in force
  int ignore_dbm = -2048;
  uint64_t no_ref_samples = 0;
  bool garbage = false;
  bool irregular = false;
  std::array<int, 4> clip_base{};
  // The loss power draws from its own generator, so the other draws stay as they were.
  std::mt19937_64 loss_rng;
  uint64_t split_samples = 0;  // qualified samples on which p20_dbm and loss_dbm judge differently

  Traffic(std::mt19937_64 &r, uint64_t seed) : rng(r), loss_rng(seed ^ 0x6c6f7373ull) {}

  void new_segment(const EvtConfig &c) {
    cfg = c;
    phase = tb::rand_int(rng, 0, 15);
    centre = tb::chance(rng, 0.5) ? cfg.det_thresh : cfg.loss_thresh;
    level = centre;
    write_gap = tb::rand_int(rng, 200, 4000);
    garbage = tb::chance(rng, 0.5);
    irregular = tb::chance(rng, 0.2);
    for (auto &b : clip_base) b = tb::rand_int(rng, 0, 255);
  }

  EvtIn next(uint64_t t) {
    EvtIn in;
    in.cfg = cfg;
    in.enable = true;

    // enable drops
    if (disable_left > 0) {
      --disable_left;
      in.enable = false;
    } else if (tb::chance(rng, 1.0 / 4000)) {
      disable_left = tb::rand_int(rng, 1, 60);
    }
    if (tb::chance(rng, 1.0 / 6000)) in.clear = true;
    if (in.clear) no_ref_left = tb::rand_int(rng, 0, 1280);
    if (no_ref_left > 0) --no_ref_left;

    // gain writes and settling
    if (settle_left > 0) {
      in.settling = true;
      if (--settle_left == 0) {
        load_left = tb::chance(rng, 0.7) ? 257 : -1;
        refill_left = tb::chance(rng, 0.8) ? tb::rand_int(rng, 16, 400) : 0;
        if (tb::chance(rng, 0.5)) no_ref_left = tb::rand_int(rng, 0, 1280);
      }
    } else if (tb::chance(rng, 1.0 / write_gap)) {
      in.gain_write = true;
      settle_left = tb::rand_int(rng, 0, 300);
      in.settling = settle_left > 0 && tb::chance(rng, 0.9);
    } else if (tb::chance(rng, 1.0 / 8000)) {
      in.settling = true;
    }
    if (refill_left > 0) --refill_left;
    if (load_left >= 0 && (in.gain_write || in.settling)) load_left = -1;
    if (load_left == 0 || tb::chance(rng, 1.0 / 20000)) in.dc_load = true;
    if (load_left >= 0) --load_left;
    in.short_full = refill_left == 0 && !tb::chance(rng, 0.01);

    // IGNORE loss level around the sample level, above and below LOSS_THRESH
    if (ignore_left > 0) {
      --ignore_left;
    } else if (tb::chance(rng, 1.0 / 3000)) {
      ignore_left = tb::rand_int(rng, 50, 3000);
      ignore_dbm = tb::chance(rng, 0.1) ? -2048 : tb::clamp12(level + tb::rand_int(rng, -40, 40));
    }
    in.ign_loss_en = ignore_left > 0;
    in.ign_loss_dbm = ignore_dbm;

    // clip counts near the threshold
    for (int n = 0; n < 4; ++n) {
      const int base = tb::chance(rng, 0.5) ? (int)cfg.sat_thresh : clip_base[n];
      in.clip_count[n] = tb::chance(rng, 0.05) ? tb::rand_int(rng, 0, 255)
                                               : std::max(0, std::min(255, base + tb::rand_int(rng, -3, 2)));
    }

    // short window samples
    const bool due = ((int)(t % 16) == phase);
    in.short_valid = irregular ? tb::chance(rng, 0.1) : due;
    if (in.short_valid || garbage) {
      if (tb::chance(rng, 0.01)) centre = tb::chance(rng, 0.5) ? cfg.det_thresh : cfg.loss_thresh;
      if (tb::chance(rng, 0.02))
        level = tb::rand_int(rng, -2048, 2047);
      else
        level = tb::clamp12(level + tb::rand_int(rng, -6, 6) + (centre > level ? 1 : -1));
      in.p20_dbm = level;
      // mostly the noise reading a little under p20_dbm, often a DC residual that p20_dbm holds
      // and the loss power does not, now and then any value
      const int drop = tb::chance(loss_rng, 0.6) ? tb::rand_int(loss_rng, -1, 3) : tb::rand_int(loss_rng, 4, 400);
      in.loss_dbm = tb::chance(loss_rng, 0.02) ? tb::rand_int(loss_rng, -2048, 2047) : tb::clamp12(level - drop);
      if (tb::chance(loss_rng, 0.01)) in.loss_dbm = -2048;
      const bool p20_low = in.p20_dbm < cfg.loss_thresh || (in.ign_loss_en && in.p20_dbm < in.ign_loss_dbm);
      const bool loss_low = in.loss_dbm < cfg.loss_thresh || (in.ign_loss_en && in.loss_dbm < in.ign_loss_dbm);
      if (in.short_valid && in.short_full && !in.settling && p20_low != loss_low) ++split_samples;
      const int rise_step = tb::chance(rng, 0.5) ? cfg.rise_thresh + tb::rand_int(rng, -2, 2) +
                                                       (tb::chance(rng, 0.5) ? (int)cfg.rise_one : 0)
                                                 : tb::rand_int(rng, -100, 100);
      in.p20_old_dbm = tb::chance(rng, 0.03) ? tb::rand_int(rng, -2048, 2047) : tb::clamp12(level - rise_step);
      if (no_ref_left > 0) {
        in.p20_old_dbm = 2047;
        if (in.short_valid && in.short_full && !in.settling) ++no_ref_samples;
      }
      for (int k = 0; k < 8; ++k) {
        const int margin_ref = level + cfg.nbr_margin;
        in.sub_dbm[k] = tb::chance(rng, 0.04) ? tb::clamp12(margin_ref + tb::rand_int(rng, -2, 2))
                        : tb::chance(rng, 0.02) ? tb::rand_int(rng, -2048, 2047)
                                                : tb::clamp12(level - tb::rand_int(rng, 10, 300));
      }
    }
    return in;
  }
};

int run_random(const std::string &name, uint64_t seed, int segments, int segment_cycles) {
  tb::Result result(name);
  std::printf("seed %llu\n", static_cast<unsigned long long>(seed));
  std::mt19937_64 rng(seed);
  Bench bench;
  bench.reset();
  Traffic traffic(rng, seed);
  EvtIn held;
  std::array<uint64_t, 5> seen{};  // sat, detect, rise, loss, nbr rises
  bool prev_nbr = false;
  std::array<bool, 2> full_back{};  // short_full one and two cycles back
  uint64_t refill_takes = 0;

  for (int s = 0; s < segments && !result.failed(); ++s) {
    EvtConfig cfg = random_config(rng);
    traffic.new_segment(cfg);
    if (s == segments / 2) bench.reset();
    for (int i = 0; i < segment_cycles; ++i) {
      if (bench.cycle > kWatchdog) {
        result.error(bench.cycle, "cycle watchdog");
        return result.finish();
      }
      EvtIn in = traffic.next(bench.cycle);
      if (i == 0) in.clear = true;
      bench.cycle_step(in, result);
      const EvtOut &o = bench.model.out();
      for (int b = 0; b < 4; ++b)
        if ((o.cnt_inc >> b) & 1) ++seen[b];
      if (o.nbr_block && !prev_nbr) ++seen[4];
      prev_nbr = o.nbr_block;
      if (o.nbr_take && !full_back[1]) ++refill_takes;
      full_back[1] = full_back[0];
      full_back[0] = in.short_full;
    }
  }
  std::printf("level rises: sat %llu detect %llu rise %llu loss %llu nbr_block %llu\n",
              (unsigned long long)seen[0], (unsigned long long)seen[1], (unsigned long long)seen[2],
              (unsigned long long)seen[3], (unsigned long long)seen[4]);
  const char *labels[5] = {"sat", "detect", "rise", "loss", "nbr_block"};
  std::printf("qualified samples without a reference: %llu\n", (unsigned long long)traffic.no_ref_samples);
  std::printf("samples on which p20_dbm and loss_dbm judge loss differently: %llu\n",
              (unsigned long long)traffic.split_samples);
  result.require(traffic.split_samples >= 200, "fewer than 200 samples on which p20_dbm and loss_dbm judge differently");
  std::printf("neighbour levels taken on a refilling window: %llu\n", (unsigned long long)refill_takes);
  result.require(refill_takes >= 20, "fewer than 20 neighbour levels taken on a refilling window");
  for (int b = 0; b < 5; ++b) result.require(seen[b] >= 20, std::string(labels[b]) + " rose fewer than 20 times");
  result.require(traffic.no_ref_samples >= 100, "fewer than 100 qualified samples without a reference");
  return result.finish();
}

// DIRECTED TIMING
int run_directed(const std::string &name) {
  tb::Result result(name);
  Bench bench;
  bench.reset();
  EvtIn base;
  base.enable = true;
  base.cfg.chain_mask = 0xF;
  base.cfg.sat_thresh = 10;
  base.cfg.clip_win = 5;
  base.cfg.det_thresh = -300;
  base.cfg.rise_thresh = 40;
  base.cfg.loss_thresh = -400;
  base.cfg.loss_hold = 7;
  base.cfg.nbr_margin = 100;
  base.short_full = true;
  base.p20_dbm = -500;
  base.p20_old_dbm = -500;
  base.loss_dbm = -500;
  base.sub_dbm.fill(-900);

  // the loss power follows p20_dbm unless a shape sets it
  const int kFollow = 1 << 20;
  auto run = [&](int cycles, auto &&shape) {
    for (int i = 0; i < cycles; ++i) {
      EvtIn in = base;
      in.short_valid = (bench.cycle % 16) == 0;
      in.loss_dbm = kFollow;
      shape(i, in);
      if (in.loss_dbm == kFollow) in.loss_dbm = in.p20_dbm;
      bench.cycle_step(in, result);
    }
  };
  auto none = [](int, EvtIn &) {};

  // settle from idle, then a clip burst inside and after the mask
  run(64, none);
  run(40, [](int i, EvtIn &in) {
    in.gain_write = i == 0;
    in.settling = i < 12;
    in.clip_count.fill(i >= 12 && i < 30 ? 20 : 0);
  });
  run(40, none);

  // detect, rise and loss with the block
  run(200, [](int, EvtIn &in) { in.p20_dbm = -200; });
  run(200, [](int, EvtIn &in) {
    in.p20_dbm = -200;
    in.sub_dbm[1] = -99;
  });
  run(400, [](int, EvtIn &in) { in.p20_dbm = -420; });
  run(100, [](int i, EvtIn &in) {
    in.p20_dbm = -420;
    in.settling = i > 20 && i < 60;
  });
  run(100, [](int i, EvtIn &in) {
    in.p20_dbm = -420;
    in.enable = i != 50;
  });
  run(200, none);

  // loss on the loss power with p20_dbm above the threshold, none with it below
  uint64_t loss_cycles = 0;
  auto count_loss = [&](int cycles, auto &&shape) {
    for (int i = 0; i < cycles; ++i) {
      run(1, shape);
      loss_cycles += bench.model.out().loss;
    }
  };
  auto high = [](int, EvtIn &in) { in.p20_dbm = -200; };
  run(100, high);
  count_loss(300, [](int, EvtIn &in) {
    in.p20_dbm = -200;
    in.loss_dbm = -450;
  });
  result.require(loss_cycles > 0, "no loss with loss_dbm under LOSS_THRESH and p20_dbm over it");
  run(100, high);
  loss_cycles = 0;
  count_loss(300, [](int, EvtIn &in) {
    in.p20_dbm = -450;
    in.loss_dbm = -380;
  });
  result.require(loss_cycles == 0, "loss with loss_dbm over LOSS_THRESH and p20_dbm under it");
  // the IGNORE loss level on the loss power
  run(100, high);
  loss_cycles = 0;
  count_loss(300, [](int, EvtIn &in) {
    in.p20_dbm = -200;
    in.loss_dbm = -300;
    in.ign_loss_en = true;
    in.ign_loss_dbm = -250;
  });
  result.require(loss_cycles > 0, "no loss with loss_dbm under the IGNORE level and p20_dbm over it");
  run(200, none);
  return result.finish();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  const std::string mode = argc > 1 ? argv[1] : "random";
  const uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  if (mode == "random") return run_random("ctlm_evt_random_" + std::to_string(seed), seed, 60, 4000);
  if (mode == "directed") return run_directed("ctlm_evt_directed");
  std::printf("FAIL ctlm_evt: unknown mode %s\n", mode.c_str());
  return 2;
}
