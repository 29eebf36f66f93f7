// Unit testbench of gdf_evt: a cycle model from the design notes plus directed checks.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "Vgdf_evt.h"
#include "verilated.h"

namespace {

const char *g_test = "evt";
int g_errors = 0;
uint64_t g_cycle = 0;
const uint64_t kWatchdog = 5000000;

void check(bool ok, const std::string &msg) {
  if (!ok) {
    if (g_errors < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)g_cycle, msg.c_str());
    ++g_errors;
  }
}

int sx12(uint32_t v) { return (v & 0x800) ? (int)(v & 0xFFF) - 4096 : (int)(v & 0xFFF); }
uint32_t tc12(int v) { return (uint32_t)v & 0xFFFu; }

// SHORT_WIN as gdf_pwr clamps it before handing it on
uint32_t clamp_win(uint32_t win) { return win < 4 ? 4 : win > 32 ? 32 : win; }

// INPUTS OF ONE CYCLE
struct In {
  bool enable = true, clear = false;
  uint32_t chain_mask = 0xF, bw = 0, primary = 0, sat_thresh = 4, clip_win = 32;
  int det = -340, rise = 24, loss = -360, margin = 100;
  uint32_t rise_one = 8;  // added to the rise threshold with one active chain
  uint32_t hold = 1280;
  uint32_t clip[4] = {0, 0, 0, 0};
  bool gain_write = false, settling = false, short_valid = false, short_full = true;
  bool dc_load = false;
  uint32_t win = 16;
  int p20 = -400, old = -400;
  bool own_loss = false;  // loss_dbm driven by loss_power, else it follows p20
  int loss_power = -400;
  bool ign_en = false;
  int ign = -2048;
  int sub[8] = {-400, -400, -400, -400, -400, -400, -400, -400};
};

// REFERENCE MODEL, WRITTEN FROM THE EVENTS DESIGN NOTES
struct Model {
  uint32_t m = 0;
  bool sat_s1 = false, sat = false;
  bool v1 = false, full1 = false, q1 = false, ready1 = false, det1 = false, low1 = false;
  int d1 = 0, r1 = 0, r_old1 = 0, r_near1 = 0, sub1[8] = {};
  bool fresh1 = false;
  int other1 = -2048;  // highest other in-channel subchannel, configuration of the sample cycle
  bool take = false;       // an update the level rule acts on, outside the write blank
  int nbr_level = -2048;
  bool detect = false, rise = false, nbr = false, quiet = false, loss = false, below = false;
  uint32_t n = 0;
  uint32_t nbr_hold = 0;  // updates the neighbour block still holds after the last one over the margin
  uint32_t wait = 82;     // updates before a rise may be taken after a settle
  uint32_t onset = 0;     // near updates without a guard hit, up to 4
  uint32_t flight = 0;    // cycles left in which an update from before a write can arrive
  uint32_t load = 0;      // updates left whose window can hold a DC load
  uint32_t inc = 0;

  void step(const In &x) {
    bool ok = x.enable && !x.clear;
    bool write_blank = x.gain_write || x.settling || flight != 0;
    bool load_blank = x.dc_load || load != 0;
    uint32_t win = clamp_win(x.win);
    // Stage 2 decisions from the stage 1 registers and this cycle's configuration.
    uint32_t inch = (1u << (1u << x.bw)) - 1u;
    bool over = false, refill_over = false, over_old = false, near = false;
    for (int k = 0; k < 8; ++k) {
      if (!((inch >> k) & 1u) || (uint32_t)k == x.primary) continue;
      over |= full1 && sub1[k] > r1;
      refill_over |= !full1 && sub1[k] > r1;
      over_old |= sub1[k] > r_old1;
      near |= sub1[k] > r_near1;
    }
    bool nbr_hit = over || nbr_hold != 0;
    bool quiet_hit = !over && nbr_hold <= 16;
    // the hold counts every update, refilling ones included, and a refilling window over the
    // margin restarts a running hold
    bool again = refill_over && nbr_hold != 0;
    uint32_t n_hold = !ok ? 0 : !v1 ? nbr_hold : (over || again) ? 24u : (nbr_hold ? nbr_hold - 1 : nbr_hold);
    bool rise_guard = nbr_hit || over_old || (near && onset != 4);
    uint32_t n_onset = !ok ? 0 : !v1 ? onset : (nbr_hit || over_old || !near) ? 0 : (onset != 4 ? onset + 1 : 4);
    int chains = 0;
    for (int c = 0; c < 4; ++c) chains += (x.chain_mask >> c) & 1u;
    bool rise_hit = d1 >= x.rise + (chains == 1 ? (int)x.rise_one : 0);
    bool arm = v1 && q1 && low1;
    bool restart = v1 && q1 && !low1;

    bool n_detect = v1 ? (det1 && q1 && !nbr_hit) : detect;
    bool n_rise = v1 ? (rise_hit && q1 && ready1 && !rise_guard) : rise;
    bool n_nbr = v1 ? nbr_hit : nbr;
    bool n_quiet = v1 ? quiet_hit : quiet;
    bool n_loss = !restart && !x.gain_write && below && n >= x.hold;
    bool n_below = below;
    uint32_t n_n = n;
    if (!ok || restart || x.gain_write) {
      n_below = false;
      n_n = 0;
      n_loss = false;
    } else {
      if (arm) n_below = true;
      if (!below) n_n = 0;
      else if (!x.settling && x.short_full && n != 0xFFFF) n_n = n + 1;
    }

    bool hit = false;
    for (int c = 0; c < 4; ++c)
      if (((x.chain_mask >> c) & 1u) && x.clip[c] >= x.sat_thresh) hit = true;
    bool mask = x.gain_write || x.settling || m != 0;
    uint32_t n_m = x.clear ? 0 : (x.gain_write || x.settling) ? x.clip_win + 2 : (m ? m - 1 : 0);

    uint32_t level = (sat ? 1u : 0u) | (detect ? 2u : 0u) | (rise ? 4u : 0u) | (loss ? 8u : 0u);
    uint32_t level_d = (sat_s1 ? 1u : 0u) | (n_detect ? 2u : 0u) | (n_rise ? 4u : 0u) | (n_loss ? 8u : 0u);

    bool n_take = v1 && fresh1 && (full1 || nbr_hold != 0);
    int n_level = v1 ? other1 : nbr_level;
    if (!ok) {
      sat = detect = rise = nbr = quiet = loss = false;
      take = false;
      nbr_level = -2048;
      inc = 0;
    } else {
      take = n_take;
      nbr_level = n_level;
      sat = sat_s1;
      detect = n_detect;
      rise = n_rise;
      nbr = n_nbr;
      quiet = n_quiet;
      loss = n_loss;
      inc = level_d & ~level;
    }
    below = n_below;
    n = n_n;
    nbr_hold = n_hold;
    onset = n_onset;
    sat_s1 = ok && hit && !mask;
    m = n_m;

    v1 = x.short_valid && ok;
    if (x.short_valid) {
      full1 = x.short_full;
      q1 = x.short_full && !write_blank && !load_blank;
      ready1 = !x.gain_write && !x.settling && wait == 0;
      det1 = x.p20 >= x.det;
      const int lp = x.own_loss ? x.loss_power : x.p20;
      low1 = lp < x.loss || (x.ign_en && lp < x.ign);
      d1 = x.p20 - x.old;
      r1 = x.p20 + x.margin;
      r_old1 = x.old + x.margin;
      r_near1 = x.old + x.margin - 44;
      for (int k = 0; k < 8; ++k) sub1[k] = x.sub[k];
      fresh1 = !write_blank;
      other1 = -2048;
      for (int k = 0; k < 8; ++k)
        if (((inch >> k) & 1u) && (uint32_t)k != x.primary) other1 = std::max(other1, x.sub[k]);
    }
    if (!ok || x.gain_write || x.settling || load_blank)
      wait = 82;
    else if (x.short_valid && wait > 0)
      --wait;
    flight = (x.gain_write || x.settling) ? 27 : (flight ? flight - 1 : 0);
    load = x.clear ? 0 : x.dc_load ? win + 15 : (x.short_valid && load) ? load - 1 : load;
  }
};

Vgdf_evt *dut = nullptr;
Model model;
bool g_compare = true;

void apply(const In &x) {
  dut->enable = x.enable;
  dut->clear = x.clear;
  dut->cfg_chain_mask = x.chain_mask;
  dut->cfg_bw = x.bw;
  dut->cfg_primary = x.primary;
  dut->cfg_sat_thresh = x.sat_thresh;
  dut->cfg_clip_win = x.clip_win;
  dut->cfg_det_thresh = tc12(x.det);
  dut->cfg_rise_thresh = tc12(x.rise);
  dut->cfg_rise_one = x.rise_one;
  dut->cfg_loss_thresh = tc12(x.loss);
  dut->cfg_loss_hold = x.hold;
  dut->cfg_nbr_margin = tc12(x.margin);
  dut->cfg_nbr_hold = 24;
  dut->cfg_nbr_quiet = 8;
  dut->cfg_rise_wait = 82;
  dut->cfg_onset_drop = 44;
  dut->cfg_onset_wait = 4;
  dut->ign_loss_en = x.ign_en;
  dut->ign_loss_dbm = tc12(x.ign);
  dut->clip_count = x.clip[0] | (x.clip[1] << 8) | (x.clip[2] << 16) | (x.clip[3] << 24);
  dut->gain_write = x.gain_write;
  dut->settling = x.settling;
  dut->dc_load = x.dc_load;
  dut->short_win = clamp_win(x.win);
  dut->short_valid = x.short_valid;
  dut->p20_dbm = tc12(x.p20);
  dut->loss_dbm = tc12(x.own_loss ? x.loss_power : x.p20);
  dut->p20_old_dbm = tc12(x.old);
  uint32_t w[3] = {0, 0, 0};
  for (int k = 0; k < 8; ++k) {
    uint32_t v = tc12(x.sub[k]);
    for (int b = 0; b < 12; ++b)
      if ((v >> b) & 1u) w[(12 * k + b) / 32] |= 1u << ((12 * k + b) % 32);
  }
  for (int i = 0; i < 3; ++i) dut->sub_dbm[i] = w[i];
  dut->short_full = x.short_full;
}

struct Out {
  bool sat, detect, rise, loss, nbr, quiet;
  uint32_t inc;
  bool take;
  int level;
};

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
  Out o{dut->sat != 0,       dut->detect != 0,    dut->rise != 0, dut->loss != 0,
        dut->nbr_block != 0, dut->nbr_quiet != 0, dut->cnt_inc, dut->nbr_take != 0, sx12(dut->nbr_level)};
  if (g_compare) {
    check(o.sat == model.sat, "sat differs from model");
    check(o.detect == model.detect, "detect differs from model");
    check(o.rise == model.rise, "rise differs from model");
    check(o.loss == model.loss, "loss differs from model");
    check(o.nbr == model.nbr, "nbr_block differs from model");
    check(o.quiet == model.quiet, "nbr_quiet differs from model");
    check(o.inc == model.inc, "cnt_inc differs from model");
    check(o.take == model.take, "nbr_take differs from model");
    check(o.level == model.nbr_level, "nbr_level differs from model");
  }
  return o;
}

void reset() {
  In idle;
  apply(idle);
  // Reset is asserted with a falling edge, as the asynchronous reset expects.
  dut->rst_n = 1;
  dut->clk = 0;
  dut->eval();
  dut->rst_n = 0;
  dut->clk = 0;
  dut->eval();
  dut->clk = 1;
  dut->eval();
  dut->clk = 0;
  dut->rst_n = 1;
  dut->eval();
  model = Model();
}

std::mt19937 g_rng(2024);
std::mt19937 g_loss_rng(4711);  // loss power of the random test, apart from the other draws
uint32_t rnd() { return g_rng(); }
int rnd_range(int lo, int hi) { return lo + (int)(rnd() % (uint32_t)(hi - lo + 1)); }

// DIRECTED: SATURATION MASK
void test_sat_mask() {
  for (uint32_t win : {1u, 8u, 32u, 255u}) {
    for (int settle : {0, 1, 64, 300}) {
      reset();
      In x;
      x.clip_win = win;
      x.sat_thresh = 4;
      x.clip[2] = 4;
      for (int i = 0; i < 10; ++i) cycle(x);
      check(dut->sat, "sat not set with clip count at threshold");
      // Gain write at cycle g, settling for `settle` cycles after it.
      x.gain_write = true;
      x.settling = settle > 0;
      Out o = cycle(x);
      uint64_t g = g_cycle - 1;
      x.gain_write = false;
      for (int i = 1; i < settle; ++i) cycle(x);
      x.settling = false;
      uint64_t e = g + (settle > 0 ? settle : 1);  // first cycle without settling
      uint64_t first_high = 0;
      for (int i = 0; i < (int)win + 20; ++i) {
        o = cycle(x);
        uint64_t c = g_cycle - 1;  // this output shows the clip count of cycle c - 1 ... c - 2
        if (o.sat && !first_high) first_high = c + 1;
      }
      // sat in cycle s shows the clip count of cycle s - 2.
      uint64_t used = first_high - 2;
      check(first_high != 0, "sat never returned after the settle");
      check(used >= e + win + 1, "a clip window with pre-settle samples was used");
      check(used == e + win + 2, "first clip count used after a settle is not settle end + win + 2");
    }
  }
  // Inactive chains and chains above NUM_CHAINS never saturate.
  reset();
  In x;
  x.chain_mask = 0x5;
  x.clip[1] = 200;
  x.clip[3] = 200;
  for (int i = 0; i < 50; ++i) check(!cycle(x).sat, "inactive chain saturated");
  x.clip[0] = 3;
  for (int i = 0; i < 50; ++i) check(!cycle(x).sat, "below threshold saturated");
  x.clip[0] = 4;
  check(!cycle(x).sat, "sat earlier than 2 cycles");
  check(cycle(x).sat, "sat not 2 cycles after the clip count");
}

// Present one short-window sample and return the outputs two cycles later.
Out sample(In &x) {
  x.short_valid = true;
  cycle(x);
  x.short_valid = false;
  return cycle(x);
}

void test_detect_rise_nbr() {
  reset();
  In x;
  for (int i = 0; i < 5; ++i) cycle(x);
  // Detect threshold, at and around.
  x.p20 = x.det - 1;
  check(!sample(x).detect, "detect below threshold");
  x.p20 = x.det;
  check(sample(x).detect, "detect at threshold");
  x.p20 = x.det + 1;
  check(sample(x).detect, "detect above threshold");
  // Latency: the level changes exactly two cycles after short_valid.
  x.p20 = x.det - 1;
  x.short_valid = true;
  cycle(x);
  x.short_valid = false;
  check(dut->detect, "detect dropped after one cycle");
  cycle(x);
  check(!dut->detect, "detect not dropped after two cycles");
  // Qualifiers.
  x.p20 = x.det + 40;
  x.short_full = false;
  check(!sample(x).detect, "detect without a full window");
  x.short_full = true;
  x.settling = true;
  check(!sample(x).detect, "detect while settling");
  x.settling = false;
  check(!sample(x).detect, "detect on an update in flight at the settle");
  for (int i = 0; i < 27; ++i) cycle(x);
  check(sample(x).detect, "detect after qualifiers");

  // Neighbour block at 40 MHz, primary 1: subchannel 0 is the neighbour.
  x.bw = 1;
  x.primary = 1;
  x.p20 = -300;
  x.sub[0] = x.p20 + x.margin;
  Out o = sample(x);
  check(!o.nbr && o.detect, "neighbour equal to margin blocked");
  x.sub[0] = x.p20 + x.margin + 1;
  o = sample(x);
  check(o.nbr && !o.detect && !o.rise, "neighbour above margin did not block");
  // The block holds for 24 more updates after the last one over the margin.
  x.sub[0] = -400;
  x.sub[1] = 2047;  // the primary itself
  x.sub[2] = 2047;  // outside a 40 MHz channel
  for (int i = 0; i < 24; ++i) {
    o = sample(x);
    check(o.nbr && !o.detect, "neighbour block released before its hold ended");
  }
  o = sample(x);
  check(!o.nbr && o.detect, "primary or out-of-channel subchannel blocked, or the hold too long");
  check(o.quiet, "nbr_quiet low after the hold");
  x.bw = 3;
  o = sample(x);
  check(o.nbr && !o.detect, "in-channel subchannel 2 at 160 MHz did not block");
  x.sub[1] = x.sub[2] = -400;
  x.bw = 0;
  x.primary = 0;
  for (int i = 0; i < 24; ++i) sample(x);
  check(!sample(x).nbr, "neighbour block still held after 25 updates");

  // Relative rise, with extremes that would overflow 12 bits, once the rise wait after reset is over.
  for (int i = 0; i < 82; ++i) sample(x);
  x.p20 = -300;
  x.old = x.p20 - x.rise + 1;
  check(!sample(x).rise, "rise below threshold");
  x.old = x.p20 - x.rise;
  check(sample(x).rise, "rise at threshold");
  x.p20 = 2047;
  x.old = -2048;
  check(sample(x).rise, "rise of 4095 lost to overflow");
  x.p20 = -2048;
  x.old = 2047;
  x.rise = -100;
  check(!sample(x).rise, "fall of 4095 taken as a rise");
  x.rise = 24;
  // Signed margin: a negative margin blocks a neighbour weaker than the primary.
  x.p20 = -300;
  x.margin = -8;
  x.bw = 1;
  x.sub[1] = -305;
  check(sample(x).nbr, "negative margin");
  x.margin = 100;
  x.bw = 0;
  for (int i = 0; i < 24; ++i) sample(x);
  // Enable low clears the levels within a cycle.
  x.p20 = 0;
  check(sample(x).detect, "detect before disable");
  x.enable = false;
  check(!cycle(x).detect, "detect after disable");
  x.enable = true;
  check(sample(x).detect, "detect after enable");
}

// Rise wait: 82 updates after reset, a gain write, a settle or enable low.
void test_rise_wait() {
  reset();
  In x;
  x.p20 = -300;
  x.old = -400;
  for (int i = 1; i <= 82; ++i) check(!sample(x).rise, "rise inside the wait after reset");
  check(sample(x).rise, "no rise on update 83 after reset");
  // A write alone, then a 40-cycle settle: the count restarts after the last settling cycle.
  for (int settle : {0, 40, 300}) {
    x.gain_write = true;
    x.settling = settle > 0;
    cycle(x);
    x.gain_write = false;
    // The level of the last sample before the settle stands until the first sample inside it.
    for (int i = 1; i < settle; ++i) {
      x.short_valid = (i % 16) == 0;
      Out o = cycle(x);
      if (i > 17) check(!o.rise, "rise while settling");
    }
    x.short_valid = false;
    x.settling = false;
    cycle(x);
    for (int i = 1; i <= 82; ++i) check(!sample(x).rise, "rise inside the wait after a settle");
    check(sample(x).rise, "no rise on update 83 after a settle");
  }
  // A settling cycle at the sample itself restarts the wait as well.
  x.settling = true;
  check(!sample(x).rise, "rise with settling high at the sample");
  x.settling = false;
  for (int i = 1; i <= 82; ++i) check(!sample(x).rise, "rise inside the wait after a settle at the sample");
  check(sample(x).rise, "no rise once the wait after a settle at the sample is over");
  // Enable low and clear restart the wait.
  for (int which = 0; which < 2; ++which) {
    if (which == 0) x.enable = false;
    else x.clear = true;
    cycle(x);
    x.enable = true;
    x.clear = false;
    for (int i = 1; i <= 82; ++i) check(!sample(x).rise, "rise inside the wait after enable low or clear");
    check(sample(x).rise, "no rise after the wait that follows enable low or clear");
  }
  // Detect does not wait beyond the updates in flight at the write.
  x.gain_write = true;
  cycle(x);
  x.gain_write = false;
  for (int i = 0; i < 27; ++i) cycle(x);
  x.p20 = x.det;
  Out o = sample(x);
  check(o.detect && !o.rise, "detect held by the rise wait, or rise not held");
}

// Neighbour level: the highest other in-channel subchannel, flagged on a full window or on a
// refilling one with a hold running, never on an update read within 27 cycles of a gain write.
void test_nbr_level() {
  reset();
  In x;
  x.bw = 2;
  x.primary = 1;
  x.p20 = -300;
  for (int k = 0; k < 8; ++k) x.sub[k] = -700 + 10 * k;
  x.sub[1] = 2047;  // the primary
  x.sub[5] = 2000;  // outside an 80 MHz channel
  x.sub[2] = -380;
  Out o = sample(x);
  check(o.take && o.level == -380, "level of a full window not the highest other subchannel");
  x.sub[2] = -2048;
  x.sub[0] = -2047;
  x.sub[3] = -2048;
  o = sample(x);
  check(o.take && o.level == -2047, "level at the bottom of the range");
  // 20 MHz: no other subchannel, so the level is the lowest value
  x.bw = 0;
  x.primary = 0;
  o = sample(x);
  check(o.take && o.level == -2048, "20 MHz level not the lowest value");
  x.bw = 2;
  x.primary = 1;
  // the level does not move between updates
  x.sub[3] = -100;
  o = cycle(x);
  check(o.level == -2048, "level changed without an update");
  // a refilling window without a hold is not taken, with a hold it is, even under the margin
  x.short_full = false;
  o = sample(x);
  check(!o.take && o.level == -100 && !o.nbr, "refilling window taken without a hold");
  x.short_full = true;
  x.sub[3] = x.p20 + x.margin + 1;
  check(sample(x).nbr, "hold not started");
  x.short_full = false;
  x.sub[3] = -500;
  o = sample(x);
  check(o.take && o.level == -500 && o.nbr, "refilling window under the margin not taken with a hold running");
  x.short_full = true;
  for (int i = 0; i < 30; ++i) sample(x);
  // the write blank: an update read 1 to 27 cycles after the write is not taken, the 28th is
  for (int gap : {0, 1, 26, 27, 28}) {
    for (int i = 0; i < 40; ++i) cycle(x);
    x.gain_write = true;
    if (gap == 0) {
      o = sample(x);
    } else {
      cycle(x);
      x.gain_write = false;
      for (int i = 1; i < gap; ++i) cycle(x);
      o = sample(x);
    }
    x.gain_write = false;
    check(o.take == (gap > 27), "take on an update " + std::to_string(gap) + " cycles after a write");
  }
  // a settle blanks as a write does
  x.settling = true;
  for (int i = 0; i < 20; ++i) cycle(x);
  check(!sample(x).take, "take while settling");
  x.settling = false;
  for (int i = 0; i < 26; ++i) cycle(x);
  check(!sample(x).take, "take on an update in flight at the settle");
  check(sample(x).take, "no take after the settle blank");
  // enable low clears the flag and the level
  x.enable = false;
  o = cycle(x);
  check(!o.take && o.level == -2048, "take or level kept with enable low");
  x.enable = true;
}

// Neighbour quiet: high from the ninth update below the margin, while the block still holds.
void test_nbr_quiet() {
  reset();
  In x;
  x.bw = 2;
  x.primary = 3;
  x.p20 = -380;
  check(sample(x).quiet, "nbr_quiet low without a neighbour");
  x.sub[1] = x.p20 + x.margin + 4;
  Out o = sample(x);
  check(o.nbr && !o.quiet, "nbr_quiet high with a neighbour over the margin");
  x.sub[1] = -400;
  for (int i = 1; i <= 24; ++i) {
    o = sample(x);
    check(o.nbr, "block released inside its hold");
    check(o.quiet == (i >= 9), "nbr_quiet not high from the ninth update below the margin");
  }
  o = sample(x);
  check(!o.nbr && o.quiet, "block or quiet wrong after the hold");
  // A neighbour back over the margin inside the hold clears quiet at once.
  x.sub[1] = x.p20 + x.margin + 1;
  sample(x);
  x.sub[1] = -400;
  for (int i = 1; i <= 12; ++i) sample(x);
  x.sub[1] = x.p20 + x.margin + 1;
  o = sample(x);
  check(o.nbr && !o.quiet, "neighbour back over the margin did not clear nbr_quiet");
  // Levels are cleared by enable low.
  x.enable = false;
  o = cycle(x);
  check(!o.nbr && !o.quiet, "nbr levels not cleared by enable low");
}

// Rise guards against the 4 us reference, the onset wait, and a hold that counts full updates.
void test_nbr_rise() {
  reset();
  In x;
  x.bw = 1;
  x.primary = 0;
  x.p20 = -300;
  x.old = -330;
  for (int i = 0; i < 82; ++i) sample(x);
  check(sample(x).rise, "no rise once the wait after reset is over");
  // A neighbour over the reference plus the margin blocks the rise but not detect.
  x.det = -310;
  x.sub[1] = x.old + x.margin + 1;
  Out o = sample(x);
  check(!o.rise && o.detect && !o.nbr, "neighbour over the 4 us reference did not block only the rise");
  // At the reference plus the margin, a near neighbour holds the rise off for four updates.
  x.sub[1] = x.old + x.margin;
  for (int i = 1; i <= 4; ++i) check(!sample(x).rise, "rise inside the onset wait");
  check(sample(x).rise, "no rise after the onset wait");
  // Just under the near level there is no wait, just over it the wait starts again.
  x.sub[1] = x.old + x.margin - 44;
  check(sample(x).rise, "rise held with a neighbour at the near level");
  x.sub[1] = x.old + x.margin - 43;
  for (int i = 1; i <= 4; ++i) check(!sample(x).rise, "rise inside the onset wait after the near level");
  check(sample(x).rise, "no rise after the second onset wait");
  // A level guard hit inside the wait restarts it.
  x.sub[1] = x.old + x.margin - 20;
  sample(x);
  sample(x);
  x.sub[1] = x.p20 + x.margin + 1;
  check(sample(x).nbr, "level guard not hit");
  x.sub[1] = x.old + x.margin - 20;
  for (int i = 1; i <= 24; ++i) check(!sample(x).rise, "rise inside the hold");
  for (int i = 1; i <= 4; ++i) check(!sample(x).rise, "rise inside the onset wait after the hold");
  check(sample(x).rise, "no rise after the hold and the onset wait");
  // Refilling updates count down the hold too.
  x.sub[1] = x.p20 + x.margin + 1;
  sample(x);
  x.sub[1] = -2048;
  x.short_full = false;
  for (int i = 1; i <= 24; ++i) check(sample(x).nbr, "hold released early on refilling updates");
  x.short_full = true;
  o = sample(x);
  check(!o.nbr && o.detect && o.rise, "hold not released after 24 updates");
  // A refilling window over the margin does not block.
  x.short_full = false;
  x.sub[1] = x.p20 + x.margin + 40;
  check(!sample(x).nbr, "refilling update over the margin blocked");
  x.short_full = true;
  x.sub[1] = -2048;
  check(!sample(x).nbr, "refilling update over the margin started a hold");
  // A refilling window over the margin restarts a running hold.
  x.sub[1] = x.p20 + x.margin + 1;
  check(sample(x).nbr, "level guard not hit before the refill");
  x.sub[1] = -2048;
  x.short_full = false;
  for (int i = 1; i <= 10; ++i) sample(x);
  x.sub[1] = x.p20 + x.margin + 1;
  check(sample(x).nbr, "refilling update over the margin inside a hold released it");
  x.sub[1] = -2048;
  for (int i = 1; i <= 24; ++i) check(sample(x).nbr, "hold not restarted by a refilling update over the margin");
  x.short_full = true;
  o = sample(x);
  check(!o.nbr && o.detect, "restarted hold not released after 24 updates");
}

void test_loss() {
  for (uint32_t hold : {0u, 1u, 5u, 100u, 1280u}) {
    reset();
    In x;
    x.hold = hold;
    x.p20 = x.loss;
    for (int i = 0; i < 3; ++i) sample(x);
    check(!dut->loss, "loss at the threshold");
    x.p20 = x.loss - 1;
    x.short_valid = true;
    cycle(x);
    uint64_t t = g_cycle - 1;
    x.short_valid = false;
    uint64_t rise_at = 0;
    for (uint32_t i = 0; i < hold + 40 && !rise_at; ++i) {
      if (cycle(x).loss) rise_at = g_cycle;
    }
    // Outputs read after edge k belong to cycle k.
    check(rise_at == t + 3 + hold, "loss rise at t + 3 + hold, hold " + std::to_string(hold));
    x.p20 = x.loss;
    x.short_valid = true;
    cycle(x);
    x.short_valid = false;
    check(dut->loss, "loss dropped after one cycle");
    check(!cycle(x).loss, "loss not dropped two cycles after a high sample");
  }
  // Settling and an unfilled window hold the count.
  reset();
  In x;
  x.hold = 200;
  x.p20 = x.loss - 20;
  x.short_valid = true;
  cycle(x);
  uint64_t t = g_cycle - 1;
  x.short_valid = false;
  for (int i = 0; i < 50; ++i) cycle(x);
  x.settling = true;
  for (int i = 0; i < 30; ++i) check(!cycle(x).loss, "loss during a settle");
  x.settling = false;
  x.short_full = false;
  for (int i = 0; i < 10; ++i) {
    x.short_valid = (i == 3);
    x.p20 = 0;  // a sample from an unfilled window is ignored
    cycle(x);
  }
  x.short_valid = false;
  x.short_full = true;
  uint64_t rise_at = 0;
  for (int i = 0; i < 400 && !rise_at; ++i)
    if (cycle(x).loss) rise_at = g_cycle;
  check(rise_at == t + 3 + 200 + 30 + 10, "loss hold count did not stop for settle and refill");

  // A gain write drops a standing loss in the next cycle and restarts the measurement.
  reset();
  x = In();
  x.hold = 20;
  x.p20 = x.loss - 8;
  x.short_valid = true;
  cycle(x);
  x.short_valid = false;
  for (int i = 0; i < 40; ++i) cycle(x);
  check(dut->loss, "loss not up before the gain write");
  x.gain_write = true;
  check(dut->loss, "loss dropped in the write cycle");
  cycle(x);
  x.gain_write = false;
  check(!dut->loss, "loss still up after the gain write");
  for (int i = 0; i < 200; ++i) check(!cycle(x).loss, "loss back without a new low sample");
  x.short_valid = true;
  cycle(x);
  t = g_cycle - 1;
  x.short_valid = false;
  rise_at = 0;
  for (int i = 0; i < 100 && !rise_at; ++i)
    if (cycle(x).loss) rise_at = g_cycle;
  check(rise_at == t + 3 + 20, "loss after the write not at t + 3 + hold");
}

// An update in flight at a write is not judged: with no settle, samples up to 27 cycles after the
// write are ignored by loss and detect, and the first one after that arms the loss.
void test_write_blank() {
  for (int gap : {1, 10, 26, 27, 28, 40}) {
    reset();
    In x;
    x.hold = 0;
    x.p20 = x.loss - 8;
    for (int i = 0; i < 50; ++i) cycle(x);
    x.gain_write = true;
    cycle(x);
    x.gain_write = false;
    for (int i = 1; i < gap; ++i) cycle(x);
    x.short_valid = true;
    cycle(x);
    x.short_valid = false;
    bool seen = false;
    for (int i = 0; i < 10; ++i) seen |= cycle(x).loss;
    check(seen == (gap > 27), "loss after a sample " + std::to_string(gap) + " cycles after a write");
  }
}

// A DC load blanks detect and loss for the window plus 15 updates, and the rise wait restarts
// after the blank.
void test_load_blank() {
  for (uint32_t win : {0u, 4u, 16u, 32u, 63u}) {
    reset();
    In x;
    x.win = win;
    x.hold = 0;
    x.p20 = x.det + 10;
    uint32_t blank = clamp_win(win) + 15;
    for (int i = 0; i < 16 * 100; ++i) {
      x.short_valid = (i % 16) == 0;
      cycle(x);
    }
    check(dut->detect, "no detect before the load");
    x.short_valid = false;
    x.dc_load = true;
    cycle(x);
    x.dc_load = false;
    uint32_t dark = 0;
    bool back = false;
    for (int u = 0; u < 60 && !back; ++u) {
      x.short_valid = true;
      cycle(x);
      x.short_valid = false;
      for (int i = 0; i < 15; ++i) cycle(x);
      if (dut->detect) back = true;
      else ++dark;
    }
    check(back && dark == blank, "detect blanked for " + std::to_string(dark) + " updates, expected " +
                                     std::to_string(blank) + ", window " + std::to_string(win));
    // loss is judged from the same update on
    reset();
    x = In();
    x.win = win;
    x.hold = 0;
    x.p20 = x.loss - 8;
    x.dc_load = true;
    cycle(x);
    x.dc_load = false;
    uint32_t quiet = 0;
    bool lost = false;
    for (int u = 0; u < 60 && !lost; ++u) {
      x.short_valid = true;
      cycle(x);
      x.short_valid = false;
      for (int i = 0; i < 15; ++i) lost |= cycle(x).loss;
      if (!lost) ++quiet;
    }
    check(lost && quiet == blank, "loss judged after " + std::to_string(quiet) + " updates, expected " +
                                      std::to_string(blank));
    // rise waits 82 updates after the blank
    reset();
    x = In();
    x.win = win;
    x.p20 = x.old + x.rise + 4;
    for (int u = 0; u < 100; ++u) {
      x.short_valid = true;
      cycle(x);
      x.short_valid = false;
      for (int i = 0; i < 15; ++i) cycle(x);
    }
    check(dut->rise, "no rise before the load");
    x.dc_load = true;
    cycle(x);
    x.dc_load = false;
    int first = -1;
    for (int u = 0; u < 200 && first < 0; ++u) {
      x.short_valid = true;
      cycle(x);
      x.short_valid = false;
      for (int i = 0; i < 15; ++i)
        if (cycle(x).rise && first < 0) first = u;
    }
    check(first == (int)blank + 82, "rise back at update " + std::to_string(first) + ", expected " +
                                        std::to_string(blank + 82));
  }
}

// IGNORE loss level: a sample under it is low like one under the loss threshold, only while enabled.
void test_ign_loss() {
  reset();
  In x;
  x.hold = 100;
  x.ign = -240;
  x.p20 = -300;
  x.short_valid = true;
  cycle(x);
  x.short_valid = false;
  for (int i = 0; i < 300; ++i) check(!cycle(x).loss, "loss above LOSS_THRESH without the IGNORE level");
  x.ign_en = true;
  x.p20 = x.ign;
  x.short_valid = true;
  cycle(x);
  x.short_valid = false;
  for (int i = 0; i < 300; ++i) check(!cycle(x).loss, "loss at the IGNORE level");
  x.p20 = x.ign - 1;
  x.short_valid = true;
  cycle(x);
  uint64_t t = g_cycle - 1;
  x.short_valid = false;
  uint64_t rise_at = 0;
  for (int i = 0; i < 300 && !rise_at; ++i)
    if (cycle(x).loss) rise_at = g_cycle;
  check(rise_at == t + 3 + 100, "loss under the IGNORE level not at t + 3 + hold");
  // The level is read in the sample cycle only, and a high sample drops the loss.
  x.ign_en = false;
  for (int i = 0; i < 40; ++i) check(cycle(x).loss, "loss dropped without a sample");
  x.short_valid = true;
  cycle(x);
  x.short_valid = false;
  cycle(x);
  check(!dut->loss, "loss kept after a sample above LOSS_THRESH with the level off");
  // The lower of the two thresholds does not hide the higher one.
  x.ign_en = true;
  x.ign = -500;
  x.p20 = x.loss - 1;
  x.short_valid = true;
  cycle(x);
  t = g_cycle - 1;
  x.short_valid = false;
  rise_at = 0;
  for (int i = 0; i < 300 && !rise_at; ++i)
    if (cycle(x).loss) rise_at = g_cycle;
  check(rise_at == t + 3 + 100, "loss under LOSS_THRESH with a lower IGNORE level");
}

// Loss power apart from P20. Loss is judged on loss_dbm against LOSS_THRESH and the IGNORE level,
// sampled on short_valid with p20_dbm, so it comes LOSS_HOLD + 3 cycles after a low sample as on
// P20 alone, while detect keeps reading p20_dbm.
Out arm_and_wait(In &x, uint32_t limit, uint64_t &sample_at, uint64_t &rise_at) {
  x.short_valid = true;
  Out o = cycle(x);
  sample_at = g_cycle - 1;
  x.short_valid = false;
  rise_at = 0;
  for (uint32_t i = 0; i < limit && !rise_at; ++i) {
    o = cycle(x);
    if (o.loss) rise_at = g_cycle;
  }
  return o;
}

void test_loss_power() {
  uint64_t t = 0, rise_at = 0;
  for (uint32_t hold : {0u, 5u, 100u}) {
    const std::string what = ", hold " + std::to_string(hold);
    // P20 above LOSS_THRESH, loss power below it
    reset();
    In x;
    x.hold = hold;
    x.own_loss = true;
    x.p20 = x.loss + 40;
    x.loss_power = x.loss;
    for (int i = 0; i < 3; ++i) sample(x);
    check(!dut->loss, "loss with the loss power at the threshold" + what);
    x.loss_power = x.loss - 1;
    arm_and_wait(x, hold + 40, t, rise_at);
    check(rise_at == t + 3 + hold, "loss on the loss power not at t + 3 + hold" + what);
    // the loss power back at the threshold ends it, P20 kept
    x.loss_power = x.loss;
    x.short_valid = true;
    cycle(x);
    x.short_valid = false;
    check(dut->loss, "loss dropped after one cycle" + what);
    check(!cycle(x).loss, "loss kept after a loss power at the threshold" + what);

    // P20 below LOSS_THRESH, loss power at or above it
    reset();
    x = In();
    x.hold = hold;
    x.own_loss = true;
    x.p20 = x.loss - 40;
    for (int level : {x.loss, x.loss + 1, x.loss + 200}) {
      x.loss_power = level;
      arm_and_wait(x, hold + 300, t, rise_at);
      check(rise_at == 0, "loss with P20 below LOSS_THRESH, loss power " + std::to_string(level) + what);
    }
  }

  // The IGNORE level, above LOSS_THRESH, on the loss power
  reset();
  In x;
  x.hold = 100;
  x.own_loss = true;
  x.ign_en = true;
  x.ign = -240;
  x.p20 = -200;
  x.loss_power = x.ign;
  arm_and_wait(x, 300, t, rise_at);
  check(rise_at == 0, "loss with the loss power at the IGNORE level, P20 above it");
  x.loss_power = x.ign - 1;
  arm_and_wait(x, 300, t, rise_at);
  check(rise_at == t + 3 + 100, "loss under the IGNORE level on the loss power not at t + 3 + hold");
  x.ign_en = false;
  x.short_valid = true;
  cycle(x);
  x.short_valid = false;
  cycle(x);
  check(!dut->loss, "loss kept with the IGNORE level off and the loss power above LOSS_THRESH");
  reset();
  x.ign_en = true;
  x.p20 = x.ign - 60;
  x.loss_power = x.ign;
  arm_and_wait(x, 300, t, rise_at);
  check(rise_at == 0, "loss with P20 under the IGNORE level, loss power at it");
  x.loss_power = x.ign + 100;
  arm_and_wait(x, 300, t, rise_at);
  check(rise_at == 0, "loss with P20 under the IGNORE level, loss power above it");

  // Only the sample cycle counts: a low loss power between samples is not read, nor a high one.
  reset();
  x = In();
  x.hold = 20;
  x.own_loss = true;
  x.p20 = x.loss + 40;
  x.loss_power = x.loss + 40;
  sample(x);
  x.loss_power = x.loss - 40;
  for (int i = 0; i < 200; ++i) check(!cycle(x).loss, "loss on a loss power between samples");
  arm_and_wait(x, 60, t, rise_at);
  check(rise_at == t + 3 + 20, "loss not at t + 3 + hold after a low sample");
  x.loss_power = x.loss + 40;
  for (int i = 0; i < 200; ++i) check(cycle(x).loss, "loss dropped on a loss power between samples");

  // Detect and rise keep P20.
  reset();
  x = In();
  x.own_loss = true;
  x.p20 = x.det + 10;
  x.loss_power = x.det - 200;
  for (int i = 0; i < 4; ++i) sample(x);
  check(dut->detect, "no detect on P20 above DET_THRESH with the loss power below it");
  x.p20 = x.det - 10;
  x.loss_power = x.det + 200;
  check(!sample(x).detect, "detect on the loss power above DET_THRESH");
  for (int i = 0; i < 82; ++i) sample(x);
  x.old = x.p20;
  x.loss_power = x.p20 + x.rise + 100;
  check(!sample(x).rise, "rise on the loss power");
  x.loss_power = x.p20 - 100;
  x.p20 = x.old + x.rise;
  check(sample(x).rise, "no rise on P20");
}

// One-chain margin: the rise threshold is raised by rise_one with exactly one active chain.
void test_rise_one() {
  reset();
  In x;
  for (int i = 0; i < 82; ++i) sample(x);
  x.p20 = -300;
  for (uint32_t mask : {0x1u, 0x2u, 0x4u, 0x8u, 0x3u, 0x6u, 0x9u, 0x7u, 0xFu, 0x0u}) {
    for (uint32_t one : {0u, 1u, 8u, 15u}) {
      x.chain_mask = mask;
      x.rise_one = one;
      const bool single = mask == 1 || mask == 2 || mask == 4 || mask == 8;
      const int thresh = x.rise + (single ? (int)one : 0);
      const std::string what = "mask " + std::to_string(mask) + ", margin " + std::to_string(one);
      x.old = x.p20 - thresh + 1;
      check(!sample(x).rise, "rise under the threshold, " + what);
      x.old = x.p20 - thresh;
      check(sample(x).rise, "no rise at the threshold, " + what);
    }
  }
  // The sum is formed one bit wider, so the largest threshold does not wrap.
  x.chain_mask = 0x1;
  x.rise_one = 15;
  x.rise = 2047;
  x.p20 = 2047;
  x.old = -14;
  check(!sample(x).rise, "rise under 2047 plus the margin");
  x.old = -15;
  check(sample(x).rise, "no rise at 2047 plus the margin");
}

void test_random() {
  reset();
  In x;
  int settle_left = 0;
  uint32_t seen[5] = {0, 0, 0, 0, 0};
  for (int c = 0; c < 400000; ++c) {
    if (c % 5000 == 0) {
      x.chain_mask = rnd() & 0xF;
      x.bw = rnd() & 3;
      x.primary = rnd() & 7;
      x.sat_thresh = rnd_range(0, 12);
      x.clip_win = rnd_range(1, 40);
      x.det = rnd_range(-400, -300);
      x.rise = rnd_range(-10, 40);
      x.rise_one = rnd() & 0xF;
      x.loss = rnd_range(-420, -330);
      x.margin = rnd_range(-20, 120);
      x.hold = rnd_range(0, 600);
      x.win = (rnd() % 2) ? 16 : (uint32_t)rnd_range(0, 63);
    }
    if (c % 3000 == 0) {
      x.ign_en = (rnd() % 3) == 0;
      x.ign = (rnd() % 10) == 0 ? -2048 : rnd_range(-400, -200);
    }
    x.enable = (rnd() % 4000) != 0 ? (x.enable || (rnd() % 50) == 0) : false;
    x.clear = (rnd() % 3000) == 0;
    for (int k = 0; k < 4; ++k) x.clip[k] = (uint32_t)rnd_range(0, (int)x.sat_thresh + 2);
    x.gain_write = settle_left == 0 && (rnd() % 2500) == 0;
    if (x.gain_write) settle_left = rnd_range(0, 80);
    x.settling = settle_left > 0 && !x.gain_write ? true : (x.gain_write && settle_left > 0);
    if (settle_left > 0 && !x.gain_write) --settle_left;
    x.dc_load = (rnd() % 20000) == 0;
    x.short_valid = (c % 16) == 0;
    if (x.short_valid) {
      x.short_full = (rnd() % 20) != 0;
      int base = rnd_range(-450, -250);
      x.p20 = base;
      x.old = base - rnd_range(-30, 60);
      for (int k = 0; k < 8; ++k) x.sub[k] = base + rnd_range(-150, 130);
      if ((rnd() % 50) == 0) x.p20 = (rnd() & 1) ? 2047 : -2048;
      // the loss power mostly a little below P20, now and then far below, above or at either end
      x.own_loss = true;
      const uint32_t kind = g_loss_rng() % 20;
      x.loss_power = x.p20 - (int)(g_loss_rng() % 24);
      if (kind < 4) x.loss_power = x.p20 - 20 - (int)(g_loss_rng() % 200);
      if (kind == 4) x.loss_power = x.p20 + (int)(g_loss_rng() % 16);
      if (kind == 5) x.loss_power = (g_loss_rng() & 1) ? 2047 : -2048;
      x.loss_power = std::max(-2048, std::min(2047, x.loss_power));
    }
    Out o = cycle(x);
    for (int i = 0; i < 4; ++i) seen[i] += (o.inc >> i) & 1u;
    seen[4] += o.nbr ? 1 : 0;
  }
  // The stimulus must reach every event, or the comparison proves little.
  const char *names[5] = {"sat", "detect", "rise", "loss", "nbr_block"};
  std::printf("events: sat %u detect %u rise %u loss %u nbr_block cycles %u\n", seen[0], seen[1], seen[2], seen[3],
              seen[4]);
  for (int i = 0; i < 5; ++i) check(seen[i] > 10, std::string("random stimulus rarely reached ") + names[i]);
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string which = argc > 1 ? argv[1] : "all";
  static std::string name = std::string("evt_") + which;
  g_test = name.c_str();
  dut = new Vgdf_evt;
  bool all = which == "all";
  if (all || which == "sat") test_sat_mask();
  if (all || which == "detect") test_detect_rise_nbr();
  if (all || which == "rise_wait") test_rise_wait();
  if (all || which == "nbr_quiet") test_nbr_quiet();
  if (all || which == "nbr_level") test_nbr_level();
  if (all || which == "nbr_rise") test_nbr_rise();
  if (all || which == "loss") test_loss();
  if (all || which == "ign_loss") test_ign_loss();
  if (all || which == "loss_power") test_loss_power();
  if (all || which == "write_blank") test_write_blank();
  if (all || which == "load_blank") test_load_blank();
  if (all || which == "rise_one") test_rise_one();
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
