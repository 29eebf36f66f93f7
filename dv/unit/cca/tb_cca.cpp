// Unit testbench of gdf_cca: a cycle model from the design notes plus directed checks.
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "Vgdf_cca.h"
#include "verilated.h"

namespace {

const char *g_test = "cca";
int g_errors = 0;
uint64_t g_cycle = 0;
const uint64_t kWatchdog = 5000000;

void check(bool ok, const std::string &msg) {
  if (!ok) {
    if (g_errors < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)g_cycle, msg.c_str());
    ++g_errors;
  }
}

uint32_t tc12(int v) { return (uint32_t)v & 0xFFFu; }

struct In {
  bool enable = true, clear = false, long_valid = false, long_full = true, pd_busy = false;
  uint32_t bw = 0, primary = 0, hyst = 12;
  int ed_thresh = -248, s20 = -248, s40 = -236, s80 = -224;
  int ed[8] = {-400, -400, -400, -400, -400, -400, -400, -400};
  int p40 = -400, p80 = -400;
};

// REFERENCE MODEL, WRITTEN FROM THE CCA DESIGN NOTES
struct Model {
  bool v1 = false;
  int d1[11] = {};
  bool state[11] = {};
  bool fresh = false;
  bool primary = true;
  uint32_t bitmap = 0;
  bool sec20 = false, sec40 = false, sec80 = false;

  void step(const In &x) {
    bool ok = x.enable && !x.clear;
    uint32_t inch = (1u << (1u << x.bw)) - 1u;
    bool has20 = x.bw >= 1, has40 = x.bw >= 2, has80 = x.bw == 3;
    bool force = !x.enable || x.clear || !x.long_full || !fresh;
    if (force) {
      primary = true;
      bitmap = inch;
      sec20 = has20;
      sec40 = has40;
      sec80 = has80;
    } else {
      primary = state[x.primary] || x.pd_busy;
      bitmap = 0;
      for (int k = 0; k < 8; ++k)
        if (state[k]) bitmap |= 1u << k;
      bitmap &= inch;
      sec20 = state[8] && has20;
      sec40 = state[9] && has40;
      sec80 = state[10] && has80;
    }
    if (!ok || !x.long_full) {
      for (bool &s : state) s = false;
      fresh = false;
    } else if (v1) {
      for (int i = 0; i < 11; ++i) {
        if (d1[i] >= 0) state[i] = true;
        else if (d1[i] + (int)x.hyst < 0) state[i] = false;
      }
      fresh = true;
    }
    v1 = x.long_valid && x.long_full && ok;
    if (x.long_valid) {
      for (int k = 0; k < 8; ++k) d1[k] = x.ed[k] - x.ed_thresh;
      d1[8] = x.ed[x.primary ^ 1u] - x.s20;
      d1[9] = x.p40 - x.s40;
      d1[10] = x.p80 - x.s80;
    }
  }
};

Vgdf_cca *dut = nullptr;
Model model;

struct Out {
  bool primary;
  uint32_t bitmap;
  bool sec20, sec40, sec80;
};

void apply(const In &x) {
  dut->enable = x.enable;
  dut->clear = x.clear;
  dut->cfg_bw = x.bw;
  dut->cfg_primary = x.primary;
  dut->cfg_ed_thresh = tc12(x.ed_thresh);
  dut->cfg_cca_hyst = x.hyst;
  dut->cfg_s20_thresh = tc12(x.s20);
  dut->cfg_s40_thresh = tc12(x.s40);
  dut->cfg_s80_thresh = tc12(x.s80);
  dut->long_valid = x.long_valid;
  uint32_t w[3] = {0, 0, 0};
  for (int k = 0; k < 8; ++k) {
    uint32_t v = tc12(x.ed[k]);
    for (int b = 0; b < 12; ++b)
      if ((v >> b) & 1u) w[(12 * k + b) / 32] |= 1u << ((12 * k + b) % 32);
  }
  for (int i = 0; i < 3; ++i) dut->ed_dbm[i] = w[i];
  dut->s40_dbm = tc12(x.p40);
  dut->s80_dbm = tc12(x.p80);
  dut->long_full = x.long_full;
  dut->pd_busy = x.pd_busy;
}

Out outputs() {
  return Out{dut->primary_busy != 0, dut->ed_bitmap, dut->sec20_busy != 0, dut->sec40_busy != 0,
             dut->sec80_busy != 0};
}

Out cycle(const In &x) {
  apply(x);
  dut->clk = 0;
  dut->eval();
  dut->clk = 1;
  dut->eval();
  dut->clk = 0;
  dut->eval();
  model.step(x);
  ++g_cycle;
  if (g_cycle > kWatchdog) {
    std::printf("FAIL %s: cycle watchdog\n", g_test);
    std::exit(1);
  }
  Out o = outputs();
  check(o.primary == model.primary, "primary_busy differs from model");
  check(o.bitmap == model.bitmap, "ed_bitmap differs from model");
  check(o.sec20 == model.sec20 && o.sec40 == model.sec40 && o.sec80 == model.sec80,
        "secondary busy differs from model");
  return o;
}

void reset(const In &x) {
  apply(x);
  // Reset is asserted with a falling edge, as the asynchronous reset expects.
  dut->rst_n = 1;
  dut->clk = 0;
  dut->eval();
  dut->rst_n = 0;
  dut->clk = 0;
  dut->eval();
  Out o = outputs();
  check(o.primary && o.bitmap == 0 && !o.sec20 && !o.sec40 && !o.sec80, "outputs in reset");
  dut->clk = 1;
  dut->eval();
  dut->clk = 0;
  dut->rst_n = 1;
  dut->eval();
  model = Model();
}

// One long-window update every 32 cycles.
Out block(In &x) {
  x.long_valid = true;
  Out o = cycle(x);
  x.long_valid = false;
  for (int i = 0; i < 31; ++i) o = cycle(x);
  return o;
}

std::mt19937 g_rng(99);
uint32_t rnd() { return g_rng(); }
int rnd_range(int lo, int hi) { return lo + (int)(rnd() % (uint32_t)(hi - lo + 1)); }

void test_wander() {
  // Primary power wandering around -62 dBm with the default 3 dB hysteresis.
  In x;
  reset(x);
  for (int i = 0; i < 4; ++i) block(x);
  check(!outputs().primary, "idle channel reads busy");
  int transitions = 0;
  bool last = false;
  int busy_blocks = 0;
  for (int n = 0; n < 2000; ++n) {
    // Wander of +/-2.5 dB around -62 dBm after a first crossing, so it never drops below -65 dBm.
    double wander = 10.0 * std::sin(n * 0.07) + rnd_range(-2, 2);
    x.ed[0] = n < 20 ? -300 : -248 + (int)std::lround(wander) - (n < 40 ? 0 : 0);
    Out o = block(x);
    if (o.primary != last) ++transitions;
    last = o.primary;
    busy_blocks += o.primary ? 1 : 0;
    // The busy state may only have been entered at or above the threshold.
    if (o.primary && transitions == 1 && n >= 20) check(x.ed[0] >= -260, "busy below the idle threshold");
  }
  check(transitions == 1, "CCA chattered: " + std::to_string(transitions) + " transitions");
  // Now wander around the idle threshold, -65 dBm: busy until it first goes below.
  for (int n = 0; n < 400; ++n) {
    x.ed[0] = -260 + (int)std::lround(6.0 * std::sin(n * 0.05));
    block(x);
  }
  check(!outputs().primary, "not idle after power below -65 dBm");
  // Plain crossings: at threshold busy, one below threshold but above idle holds.
  x.ed[0] = -249;
  check(!block(x).primary, "busy below the busy threshold from idle");
  x.ed[0] = -248;
  check(block(x).primary, "not busy at the threshold");
  x.ed[0] = -260;
  check(block(x).primary, "idle at threshold minus hysteresis");
  x.ed[0] = -261;
  check(!block(x).primary, "busy below threshold minus hysteresis");
  // Latency: a long_valid in cycle t changes the output in cycle t + 3.
  x.ed[0] = -200;
  x.long_valid = true;
  check(!cycle(x).primary, "output one cycle after long_valid");
  x.long_valid = false;
  check(!cycle(x).primary, "output two cycles after long_valid");
  check(cycle(x).primary, "output not changed three cycles after long_valid");
  // pd_busy reaches the primary one cycle later.
  x.ed[0] = -400;
  block(x);
  x.pd_busy = true;
  check(cycle(x).primary, "pd_busy not on the primary after one cycle");
  x.pd_busy = false;
  check(!cycle(x).primary, "pd_busy held");
  // Hysteresis 0 and large.
  x.hyst = 0;
  x.ed[0] = -248;
  block(x);
  x.ed[0] = -249;
  check(!block(x).primary, "hysteresis 0 holds below threshold");
  x.hyst = 255;
  x.ed_thresh = 2000;
  x.ed[0] = 2000;
  check(block(x).primary, "threshold near the top");
  x.ed[0] = 1745;
  check(block(x).primary, "hysteresis 255 released too early");
  x.ed[0] = 1744;
  check(!block(x).primary, "hysteresis 255 did not release");
}

void test_refill_and_bitmap() {
  In x;
  reset(x);
  // Enable low after reset: in-channel busy from the second cycle.
  x.enable = false;
  Out o = cycle(x);
  check(o.primary && o.bitmap == 0x01 && !o.sec20, "disabled outputs at 20 MHz");
  for (uint32_t bw = 0; bw < 4; ++bw) {
    for (uint32_t primary = 0; primary < (1u << bw); ++primary) {
      x.bw = bw;
      x.primary = primary;
      uint32_t inch = (1u << (1u << bw)) - 1u;
      // Refill: everything in channel busy, nothing outside.
      x.enable = true;
      x.long_full = false;
      for (int k = 0; k < 8; ++k) x.ed[k] = -400;
      x.p40 = x.p80 = -400;
      for (int i = 0; i < 3; ++i) o = block(x);
      check(o.primary && o.bitmap == inch, "refill bitmap, bw " + std::to_string(bw));
      check(o.sec20 == (bw >= 1) && o.sec40 == (bw >= 2) && o.sec80 == (bw == 3), "refill secondaries");
      // Window full: the next cycles still read busy until the first full update lands.
      x.long_full = true;
      o = cycle(x);
      check(o.primary && o.bitmap == inch, "idle shown before the first full update");
      o = block(x);
      o = block(x);
      check(!o.primary && o.bitmap == 0 && !o.sec20 && !o.sec40 && !o.sec80, "quiet channel after refill");
      // Every subchannel strong: only in-channel bits set.
      for (int k = 0; k < 8; ++k) x.ed[k] = -100;
      x.p40 = x.p80 = -100;
      o = block(x);
      o = block(x);
      check(o.bitmap == inch, "bitmap outside the channel, bw " + std::to_string(bw));
      check(o.sec20 == (bw >= 1) && o.sec40 == (bw >= 2) && o.sec80 == (bw == 3), "secondary presence");
      // Only the secondary 20 strong.
      for (int k = 0; k < 8; ++k) x.ed[k] = -400;
      x.p40 = x.p80 = -400;
      block(x);
      x.ed[primary ^ 1u] = -240;
      o = block(x);
      o = block(x);
      check(!o.primary, "primary busy from the secondary 20");
      check(o.sec20 == (bw >= 1), "secondary 20 from subchannel primary xor 1");
      // Clear restarts the states idle but the outputs read busy while the window refills.
      x.clear = true;
      o = cycle(x);
      x.clear = false;
      check(o.primary && o.bitmap == inch, "clear did not force busy");
      x.long_full = false;
      o = block(x);
      check(o.primary && o.bitmap == inch, "refill after clear");
      x.long_full = true;
      x.ed[primary ^ 1u] = -400;
      block(x);
      o = block(x);
      check(!o.primary && o.bitmap == 0, "states not cleared");
    }
  }
}

void test_random() {
  In x;
  reset(x);
  int base = -250;
  for (int c = 0; c < 300000; ++c) {
    if (c % 4000 == 0) {
      x.bw = rnd() & 3;
      x.primary = rnd() & 7;
      x.hyst = rnd_range(0, 30);
      x.ed_thresh = rnd_range(-260, -240);
      x.s20 = rnd_range(-260, -240);
      x.s40 = rnd_range(-250, -230);
      x.s80 = rnd_range(-240, -220);
      base = rnd_range(-270, -225);
    }
    x.enable = (rnd() % 3000) ? (x.enable || (rnd() % 40) == 0) : false;
    x.clear = (rnd() % 5000) == 0;
    if ((rnd() % 2000) == 0) x.long_full = !x.long_full;
    if (!x.long_full && (rnd() % 300) == 0) x.long_full = true;
    x.pd_busy = (rnd() % 500) == 0 ? !x.pd_busy : x.pd_busy;
    x.long_valid = (c % 32) == 0;
    if (x.long_valid) {
      for (int k = 0; k < 8; ++k) x.ed[k] = base + rnd_range(-20, 20);
      x.p40 = base + 12 + rnd_range(-20, 20);
      x.p80 = base + 24 + rnd_range(-20, 20);
      if ((rnd() % 100) == 0) x.ed[rnd() & 7] = (rnd() & 1) ? 2047 : -2048;
    }
    cycle(x);
  }
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string which = argc > 1 ? argv[1] : "all";
  static std::string name = std::string("cca_") + which;
  g_test = name.c_str();
  dut = new Vgdf_cca;
  bool all = which == "all";
  if (all || which == "wander") test_wander();
  if (all || which == "refill") test_refill_and_bitmap();
  if (all || which == "random") test_random();
  dut->final();
  delete dut;
  if (g_errors) {
    std::printf("FAIL %s: %d errors\n", g_test, g_errors);
    return 1;
  }
  std::printf("PASS %s\n", g_test);
  return 0;
}
