// Directed and random tests of gdf_gcl against a model written from the design notes.
#include "Vgdf_gcl.h"
#include "verilated.h"
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

static const int NCH = 4;
static const int DATA_LAT = 1216;
static const long WATCHDOG = 200000;

struct Tb {
  Vgdf_gcl *m;
  long cycle = 0;
  uint32_t ts = 0;
  std::string test;
  int errors = 0;
  explicit Tb(const std::string &name) : test(name) {
    m = new Vgdf_gcl;
    m->clk = 0;
    m->rst_n = 0;
    m->enable = 0;
    m->clear = 0;
    m->cfg_chain_mask = 0xF;
    m->cfg_bw = 0;
    m->cfg_settle = 64;
    m->cfg_lna_gain = 0x2D1E0F00u;
    // steps 30,15,0,0 and LNA 3,2,1,0
    m->cfg_step_index = (30u) | (15u << 7) | (0u << 14) | (0u << 21);
    m->cfg_step_lna = 3u | (2u << 2) | (1u << 4) | (0u << 6);
    m->cfg_ta = (uint16_t)(-60) & 0xFFF;
    m->cfg_td = (uint16_t)(-60) & 0xFFF;
    m->cfg_loop_n = 16;
    m->cfg_loop_dev = 6;
    m->cfg_loop_large = 1;
    m->cfg_loop_small = 4;
    m->cfg_track_en = 0;
    m->cfg_hist_wait = 255;
    idle();
    m->eval();
    tick();
    tick();
    m->rst_n = 1;
    m->enable = 1;
    m->eval();
  }
  ~Tb() {
    m->final();
    delete m;
  }
  void idle() {
    m->cmd_init = 0;
    m->cmd_coarse = 0;
    m->cmd_fine = 0;
    m->cmd_hold = 0;
    m->cmd_relock = 0;
    m->short_valid = 0;
    m->hist_done = 0;
  }
  // advance one clock: the inputs set before the call belong to the current cycle
  void tick() {
    m->ts_now = ts & 0xFFFFFF;
    m->eval();
    m->clk = 1;
    m->eval();
    m->clk = 0;
    cycle++;
    ts++;
    m->ts_now = ts & 0xFFFFFF;
    m->eval();
    if (cycle > WATCHDOG) {
      printf("FAIL %s: cycle watchdog\n", test.c_str());
      exit(1);
    }
  }
  void check(bool ok, const char *what, long a = 0, long b = 0) {
    if (!ok) {
      if (errors < 10) printf("  mismatch at cycle %ld: %s (got %ld expected %ld)\n", cycle, what, a, b);
      errors++;
    }
  }
  int index(int n) { return (int)((m->rfic_index >> (7 * n)) & 0x7F); }
  int lna(int n) { return (int)((m->rfic_lna >> (2 * n)) & 3); }
  int rho(int n) { return (int)((m->rho >> (8 * n)) & 0xFF); }
  int theta(int n) {
    int v = (int)((m->theta >> (10 * n)) & 0x3FF);
    return v >= 512 ? v - 1024 : v;
  }
  void set_db(uint64_t &bus, int n, int v) {
    bus &= ~(0xFFFull << (12 * n));
    bus |= ((uint64_t)(v & 0xFFF)) << (12 * n);
  }
  int finish() {
    if (errors) {
      printf("FAIL %s: %d mismatches\n", test.c_str(), errors);
      return 1;
    }
    printf("PASS %s\n", test.c_str());
    return 0;
  }
};

// MODEL HELPERS
static int lna_gain(uint32_t cfg, int s) { return (cfg >> (8 * s)) & 0xFF; }
static int floordiv4(int v) { return v >= 0 ? v / 4 : -((-v + 3) / 4); }
static int sat10(int v) { return v > 511 ? 511 : (v < -512 ? -512 : v); }
static int rshift_round(int e, int k) {
  if (k == 0) return e;
  int num = e + (1 << (k - 1));
  // arithmetic shift, floor
  return num >= 0 ? (num >> k) : -(((-num) + (1 << k) - 1) >> k);
}

// write a command and return the cycle of the first strobe
static void pulse(Tb &t, CData &cmd) {
  cmd = 1;
  t.tick();
  cmd = 0;
}

static int test_coarse() {
  Tb t("gcl_coarse");
  const int step_index[4] = {30, 15, 0, 0};
  const int step_lna[4] = {3, 2, 1, 0};
  t.m->cfg_chain_mask = 0xB;  // chain 2 off
  t.m->cfg_settle = 20;
  for (int s = 0; s < 5; s++) {
    if (s == 0) pulse(t, t.m->cmd_init);
    else pulse(t, t.m->cmd_coarse);
    int expect_step = s > 3 ? 3 : s;
    bool writes = s <= 3;
    // strobe in the cycle after the command
    t.check(t.m->rfic_strobe == (writes ? 0xBu : 0u), "strobe mask", t.m->rfic_strobe, writes ? 0xB : 0);
    t.check(t.m->step == expect_step, "step", t.m->step, expect_step);
    for (int n = 0; n < 4; n++) {
      if (n == 2) continue;
      t.check(t.index(n) == step_index[expect_step], "index", t.index(n), step_index[expect_step]);
      t.check(t.lna(n) == step_lna[expect_step], "lna", t.lna(n), step_lna[expect_step]);
      int r = step_index[expect_step] + lna_gain(t.m->cfg_lna_gain, step_lna[expect_step]);
      t.check(t.rho(n) == r, "rho", t.rho(n), r);
    }
    t.check(t.index(2) == 0 && t.rho(2) == 0, "inactive chain untouched");
    if (!writes) {
      t.check(t.m->settling == 0, "no settle at step 3");
      for (int i = 0; i < 30; i++) {
        t.tick();
        t.check(t.m->settle_done == 0 && t.m->rfic_strobe == 0, "quiet at step 3");
      }
      continue;
    }
    // settling from the strobe cycle for SETTLE cycles, end pulse after
    for (int k = 0; k < 20; k++) {
      t.check(t.m->settling == 0xB, "settling", t.m->settling, 0xB);
      t.check(t.m->dc_freeze == 0xB, "dc_freeze");
      t.check(t.m->settle_busy == 1, "settle_busy");
      t.check(t.m->settle_end == 0 && t.m->settle_done == 0, "early end");
      t.tick();
      t.check(t.m->rfic_strobe == 0, "single strobe");
    }
    t.check(t.m->settling == 0, "settling over", t.m->settling, 0);
    t.check(t.m->settle_end == 0xB, "settle_end", t.m->settle_end, 0xB);
    t.check(t.m->settle_done == 1, "settle_done");
    t.tick();
    t.check(t.m->settle_end == 0 && t.m->settle_done == 0, "end is one cycle");
    t.check(t.theta(0) == 0, "theta zero after coarse");
  }
  // hold blocks a command
  t.m->cmd_hold = 1;
  pulse(t, t.m->cmd_init);
  t.check(t.m->rfic_strobe == 0 && t.m->step == 3, "init ignored under hold");
  t.m->cmd_hold = 0;
  pulse(t, t.m->cmd_init);
  t.check(t.m->rfic_strobe == 0xB && t.m->step == 0, "init after hold");
  return t.finish();
}

// fine write: random measurements, model from the notes
static int test_fine() {
  Tb t("gcl_fine");
  std::mt19937 rng(11);
  t.m->cfg_settle = 8;
  for (int iter = 0; iter < 400; iter++) {
    t.idle();
    int ta = (int)(rng() % 401) - 300;
    int td = (int)(rng() % 401) - 300;
    t.m->cfg_ta = ta & 0xFFF;
    t.m->cfg_td = td & 0xFFF;
    pulse(t, t.m->cmd_init);
    for (int k = 0; k < 12; k++) t.tick();
    // start from every coarse step, so the LNA change is reached both ways
    const int steps = (int)(rng() % 4);
    for (int c = 0; c < steps; c++) {
      pulse(t, t.m->cmd_coarse);
      for (int k = 0; k < 12; k++) t.tick();
    }
    int idx0[NCH], l0[NCH], ca[NCH], cd[NCH], th0[NCH];
    uint64_t adc = 0, p20 = 0;
    for (int n = 0; n < NCH; n++) {
      idx0[n] = t.index(n);
      l0[n] = t.lna(n);
      th0[n] = t.theta(n);
      int mode = rng() % 6;
      if (mode == 0) ca[n] = -2048;
      else if (mode == 1) ca[n] = 2047;
      else if (mode == 2) ca[n] = ta - 4 * (int)(rng() % 3) + 1;  // near target, rounding edges
      else ca[n] = (int)(rng() % 4096) - 2048;
      cd[n] = (mode == 3) ? -2048 : (int)(rng() % 4096) - 2048;
      t.set_db(adc, n, ca[n]);
      t.set_db(p20, n, cd[n]);
    }
    t.m->adc_dbfs = adc;
    t.m->p20_dbfs = p20;
    t.m->cmd_fine = 1;
    t.tick();
    t.m->cmd_fine = 0;
    t.m->adc_dbfs = 0;
    t.m->p20_dbfs = 0;
    // nothing changes for two cycles, then index, strobe and theta together
    for (int k = 0; k < 2; k++) {
      t.check(t.m->rfic_strobe == 0, "no early strobe");
      for (int n = 0; n < NCH; n++) t.check(t.theta(n) == th0[n], "theta before write");
      t.tick();
    }
    unsigned want_strobe = 0;
    for (int n = 0; n < NCH; n++) {
      int delta = floordiv4(ta - ca[n] + 2);
      int ix = idx0[n] + delta;
      int ln = l0[n];
      const int goal = ix + lna_gain(t.m->cfg_lna_gain, l0[n]);
      if (ix < 0) {
        ln = 0;
        for (int s = 0; s < l0[n]; s++)
          if (goal - lna_gain(t.m->cfg_lna_gain, s) >= 0) ln = s;
        ix = goal - lna_gain(t.m->cfg_lna_gain, ln);
      } else if (ix > 127) {
        ln = 3;
        for (int s = 3; s > l0[n]; s--)
          if (goal - lna_gain(t.m->cfg_lna_gain, s) <= 127) ln = s;
        ix = goal - lna_gain(t.m->cfg_lna_gain, ln);
      }
      ix = ix < 0 ? 0 : (ix > 127 ? 127 : ix);
      const int step = ix + lna_gain(t.m->cfg_lna_gain, ln) - idx0[n] - lna_gain(t.m->cfg_lna_gain, l0[n]);
      int th = sat10(td - cd[n] - 4 * step);
      if (ix != idx0[n] || ln != l0[n]) want_strobe |= 1u << n;
      t.check(t.index(n) == ix, "fine index", t.index(n), ix);
      t.check(t.lna(n) == ln, "fine lna", t.lna(n), ln);
      int r = ix + lna_gain(t.m->cfg_lna_gain, ln);
      r = r > 255 ? 255 : r;
      t.check(t.rho(n) == r, "fine rho", t.rho(n), r);
      t.check(t.theta(n) == th, "fine theta", t.theta(n), th);
    }
    t.check(t.m->rfic_strobe == want_strobe, "fine strobe mask", t.m->rfic_strobe, want_strobe);
    t.check(t.m->settling == want_strobe, "fine settling", t.m->settling, want_strobe);
    t.tick();
  }
  return t.finish();
}

// digital loop on a constant primary 20 power, then settled and frozen
static int test_loop(bool track) {
  Tb t(track ? "gcl_loop_track" : "gcl_loop");
  t.m->cfg_settle = 10;
  t.m->cfg_track_en = track;
  t.m->cfg_loop_n = 5;
  t.m->cfg_loop_dev = 6;
  t.m->cfg_loop_large = 1;
  t.m->cfg_loop_small = 2;
  t.m->cfg_chain_mask = 0x5;
  const int td = -60;
  pulse(t, t.m->cmd_init);
  for (int k = 0; k < 20; k++) t.tick();
  // fine write moves chain 0 (Ca far from TA) and leaves chain 2 (Ca at TA)
  uint64_t adc = 0, p20 = 0;
  t.set_db(adc, 0, -20);
  t.set_db(adc, 2, -60);
  int cd0 = -100, cd2 = -140;
  t.set_db(p20, 0, cd0);
  t.set_db(p20, 2, cd2);
  t.m->adc_dbfs = adc;
  t.m->p20_dbfs = p20;
  t.m->cmd_fine = 1;
  t.tick();
  t.m->cmd_fine = 0;
  t.tick();
  t.tick();
  int th[NCH] = {t.theta(0), 0, t.theta(2), 0};
  // chain 0 went down 10 dB: theta = -60 + 100 + 40
  t.check(th[0] == 80, "chain 0 fine theta", th[0], 80);
  t.check(th[2] == 80, "chain 2 fine theta", th[2], 80);
  t.check(t.m->rfic_strobe == 0x1, "only chain 0 written", t.m->rfic_strobe, 1);
  // loop: chain 0 sees the post-write power, chain 2 an offset of 7 dB
  int p[NCH] = {-100 + 40 - 40 + 12, 0, -140 + 28, 0};
  t.set_db(p20, 0, p[0]);
  t.set_db(p20, 2, p[2]);
  t.m->p20_dbfs = p20;
  t.m->short_fill = 0x5;
  int run[NCH] = {0, 0, 0, 0};
  bool settled[NCH] = {false, false, false, false};
  bool loop_on[NCH] = {false, false, true, false};
  bool settled_seen = false;
  for (long c = 0; c < 16 * 40; c++) {
    bool sv = (c % 16) == 7;
    // settle_end of chain 0 starts its loop
    if (t.m->settle_end & 1) loop_on[0] = true;
    t.m->short_valid = sv;
    unsigned char sfill = 0x5;
    t.m->short_fill = sfill;
    if (sv) {
      for (int n = 0; n < NCH; n += 2) {
        if (!loop_on[n]) continue;
        if (settled[n] && !track) continue;
        int e = td - (p[n] + th[n]);
        int k = settled[n] ? 2 : 1;
        int nt = sat10(th[n] + rshift_round(e, k));
        if (!settled[n]) {
          run[n] = (std::abs(e) <= 6) ? run[n] + 1 : 0;
          if (run[n] >= 5) settled[n] = true;
        }
        th[n] = nt;
      }
    }
    t.tick();
    t.m->short_valid = 0;
    if (sv) {
      t.tick();
      t.tick();
      c += 2;
      for (int n = 0; n < NCH; n += 2) t.check(t.theta(n) == th[n], "loop theta", t.theta(n), th[n]);
      bool want = settled[0] && settled[2];
      t.check(t.m->settled == want, "settled", t.m->settled, want);
      if (want) settled_seen = true;
    }
  }
  t.check(settled_seen, "loop settled");
  // frozen under hold
  int h0 = t.theta(0);
  t.m->cmd_hold = 1;
  t.set_db(p20, 0, p[0] + 200);
  t.m->p20_dbfs = p20;
  for (int c = 0; c < 64; c++) {
    t.m->short_valid = (c % 16) == 3;
    t.tick();
  }
  t.check(t.theta(0) == h0, "theta frozen under hold", t.theta(0), h0);
  return t.finish();
}

// A relock valid in cycle v is on time when its RELOCK tag, placed on the first beat at or after
// max(ltf, v - L + 19), is the first beat at or after ltf on every stream.
static bool relock_on_time(uint32_t ltf, uint32_t valid) {
  const int spacing[] = {16, 16, 8, 4, 2};
  int64_t first = (int64_t)valid - DATA_LAT + 19;
  int64_t tag = first > (int64_t)ltf ? first : (int64_t)ltf;
  for (int s : spacing) {
    int64_t ltf_beat = ((int64_t)ltf + s - 1) / s * s;
    int64_t tag_beat = (tag + s - 1) / s * s;
    if (tag_beat != ltf_beat) return false;
  }
  return true;
}

// relock: on time and late
static int test_relock() {
  Tb t("gcl_relock");
  t.m->cfg_chain_mask = 0x7;
  int fails = 0;
  for (int late = 0; late < 2; late++) {
    t.m->cmd_hold = 1;
    for (int k = 0; k < 5000; k++) t.tick();
    uint32_t now = t.ts;
    // on time: LTF beat enters the FIFOs well after the answer
    uint32_t stf = late ? now - DATA_LAT - 1400 : now - DATA_LAT + 200;
    uint32_t ltf = stf + 1280;
    t.m->cmd_relock = 1;
    t.m->cmd_relock_bw = 2;
    t.m->cmd_stf_ts = stf & 0xFFFFFF;
    t.m->cmd_ltf_ts = ltf & 0xFFFFFF;
    t.tick();
    t.m->cmd_relock = 0;
    t.check(t.m->hist_req == 1, "hist_req");
    t.check(t.m->hist_bw == 2, "hist_bw");
    t.check(t.m->hist_ts == (stf & 0xFFFFFF), "hist_ts");
    t.tick();
    t.check(t.m->hist_req == 0, "hist_req pulse");
    for (int k = 0; k < 150; k++) t.tick();
    uint64_t h = 0;
    int cd[3] = {-300, -120, 700};
    for (int n = 0; n < 3; n++) t.set_db(h, n, cd[n]);
    t.m->hist_dbfs = h;
    t.m->hist_done = 1;
    uint32_t done_cycle = t.ts;
    t.tick();
    t.m->hist_done = 0;
    uint32_t valid_cycle = done_cycle + 1;
    t.check(t.m->relock_valid == 1 && t.m->relock_done == 1, "relock_valid");
    bool is_late = !relock_on_time(ltf, valid_cycle);
    t.check(is_late == (bool)late, "scenario lateness");
    t.check(t.m->relock_late == late, "relock_late", t.m->relock_late, late);
    uint32_t want_ts = late ? (valid_cycle - DATA_LAT + 19) : ltf;
    t.check(t.m->relock_ts == (want_ts & 0xFFFFFF), "relock_ts", t.m->relock_ts, want_ts & 0xFFFFFF);
    for (int n = 0; n < 3; n++) t.check(t.theta(n) == sat10(-60 - cd[n]), "relock theta", t.theta(n), sat10(-60 - cd[n]));
    t.check(t.theta(3) == 0, "inactive chain theta");
    t.check(t.m->rfic_strobe == 0, "no strobe on relock");
    t.tick();
    t.check(t.m->relock_valid == 0, "relock_valid pulse");
  }
  (void)fails;
  // clear returns theta to zero
  t.m->clear = 1;
  t.tick();
  t.m->clear = 0;
  t.check(t.theta(0) == 0 && t.theta(1) == 0, "clear resets theta");
  return t.finish();
}

// relocks around the last on-time answer, each offset with the LTF time of both parities
static int test_relock_edge() {
  Tb t("gcl_relock_edge");
  t.m->cfg_chain_mask = 0xF;
  t.m->cmd_hold = 1;
  for (int k = 0; k < 3000; k++) t.tick();
  int late_seen = 0, on_time_seen = 0;
  int parity_seen[13] = {0};
  for (int trial = 0; trial < 26; trial++) {
    const int j = trial / 2 - 6;
    // a trial takes 103 cycles, so the two trials of an offset have LTF times of opposite parity
    const uint32_t now = t.ts;
    const uint32_t done_cycle = now + 62;
    const uint32_t valid_cycle = done_cycle + 1;
    const uint32_t ltf = valid_cycle - DATA_LAT + 19 + j;
    t.m->cmd_relock = 1;
    t.m->cmd_relock_bw = 3;
    t.m->cmd_stf_ts = (ltf - 1280) & 0xFFFFFF;
    t.m->cmd_ltf_ts = ltf & 0xFFFFFF;
    t.tick();
    t.m->cmd_relock = 0;
    while (t.ts != done_cycle) t.tick();
    uint64_t h = 0;
    for (int n = 0; n < NCH; n++) t.set_db(h, n, -200 + 8 * n + j);
    t.m->hist_dbfs = h;
    t.m->hist_done = 1;
    t.tick();
    t.m->hist_done = 0;
    const bool late = !relock_on_time(ltf, valid_cycle);
    late_seen += late;
    on_time_seen += !late;
    parity_seen[j + 6] |= 1 << (ltf & 1);
    t.check(t.m->relock_valid == 1, "relock_valid", t.m->relock_valid, 1);
    t.check(t.m->relock_late == late, "relock_late", t.m->relock_late, late);
    const uint32_t want_ts = late ? valid_cycle - DATA_LAT + 19 : ltf;
    t.check(t.m->relock_ts == (want_ts & 0xFFFFFF), "relock_ts", t.m->relock_ts, want_ts & 0xFFFFFF);
    for (int n = 0; n < NCH; n++) t.check(t.theta(n) == sat10(-60 + 200 - 8 * n - j), "relock theta", t.theta(n));
    for (int k = 0; k < 40; k++) t.tick();
  }
  // both sides of the edge are taken, every offset with an even and an odd LTF time
  t.check(late_seen >= 8 && on_time_seen >= 8, "both sides of the edge", late_seen, on_time_seen);
  for (int k = 0; k < 13; k++) t.check(parity_seen[k] == 3, "LTF time of both parities", k - 6, parity_seen[k]);
  return t.finish();
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string which = argc > 1 ? argv[1] : "";
  if (which == "coarse") return test_coarse();
  if (which == "fine") return test_fine();
  if (which == "loop") return test_loop(false);
  if (which == "loop_track") return test_loop(true);
  if (which == "relock") return test_relock();
  if (which == "relock_edge") return test_relock_edge();
  printf("FAIL gcl: unknown test '%s'\n", which.c_str());
  return 2;
}
