// Unit testbench of gdf_csr: APB4 access, register map, shadow swap and counters.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "Vgdf_csr.h"
#include "verilated.h"

#ifndef TB_NUM_CHAINS
#define TB_NUM_CHAINS 4
#endif

namespace {

const char *g_test = "csr";
int g_errors = 0;
uint64_t g_cycle = 0;
const uint64_t kWatchdog = 40000000;

void fail(const std::string &msg) {
  if (g_errors < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)g_cycle, msg.c_str());
  ++g_errors;
}

void check(bool ok, const std::string &msg) {
  if (!ok) fail(msg);
}

std::string hex(uint64_t v) {
  char b[32];
  std::snprintf(b, sizeof b, "0x%08llx", (unsigned long long)v);
  return b;
}

// REGISTER MAP AS WRITTEN IN THE INTERFACE SPECIFICATION
enum Access { RO, RW, W1, W1C };

struct Field {
  uint32_t addr;
  const char *name;
  int lsb;
  int width;
  Access access;
  uint32_t reset;
};

constexpr int kCfgWords = 42;  // 0x100 to 0x1A4
constexpr uint32_t kCfgLast = 0x100 + 4 * (kCfgWords - 1);
constexpr int kCounters = 37;

uint32_t tc12(int v) { return (uint32_t)v & 0xFFFu; }

std::vector<Field> spec_fields() {
  std::vector<Field> f = {
      {0x000, "ID", 0, 32, RO, 0x47444645u},
      {0x004, "VERSION", 0, 32, RO, 0x00010000u},
      {0x008, "ENABLE", 0, 1, RW, 0},
      {0x008, "COMMIT", 1, 1, W1, 0},
      {0x008, "CNT_CLEAR", 2, 1, W1, 0},
      {0x00C, "COMMIT_PENDING", 0, 1, RO, 0},
      {0x00C, "REFUSED", 1, 1, W1C, 0},
      {0x00C, "SWAPPED", 2, 1, W1C, 0},
      {0x00C, "OVF", 3, 5, W1C, 0},
      {0x010, "STATE", 0, 4, RO, 0},
      {0x010, "RX_NUM", 4, 4, RO, 0},
      {0x010, "RX_OPEN", 8, 1, RO, 0},
      {0x010, "SETTLED", 9, 1, RO, 0},
      {0x010, "OFDM_EN", 10, 1, RO, 0},
      {0x010, "DSSS_EN", 11, 1, RO, 0},
      {0x010, "PD_BUSY", 12, 1, RO, 0},
      {0x014, "TS", 0, 24, RO, 0},
      {0x018, "PRIMARY", 0, 1, RO, 1},
      {0x018, "SEC", 1, 3, RO, 0},
      {0x018, "ED_BITMAP", 8, 8, RO, 0},
      {0x01C, "P20_DBM", 0, 12, RO, 0},
      {0x100, "CHAIN_MASK", 0, 4, RW, 0xF},
      {0x100, "BW", 4, 2, RW, 0},
      {0x100, "BAND", 6, 1, RW, 0},
      {0x100, "PRIMARY", 8, 3, RW, 0},
      {0x100, "DSSS_EN", 11, 1, RW, 1},
      {0x100, "RIFS_EN", 12, 1, RW, 0},
      {0x100, "TRACK_EN", 13, 1, RW, 0},
      {0x100, "COLOR_EN", 14, 1, RW, 0},
      {0x100, "OBSS_EN", 15, 1, RW, 0},
      {0x100, "BSS_COLOR", 16, 6, RW, 0},
      {0x104, "DC_EN", 0, 1, RW, 1},
      {0x104, "DC_ACQ", 1, 1, RW, 1},
      {0x104, "DC_SHIFT", 4, 4, RW, 10},
      {0x104, "CLIP_WIN", 8, 8, RW, 32},
      {0x104, "SAT_THRESH", 16, 8, RW, 4},
      {0x108, "SETTLE", 0, 10, RW, 64},
      {0x10C, "LNA_GAIN", 0, 32, RW, 0x2D1E0F00u},
      {0x130, "SHORT_WIN", 0, 6, RW, 16},
      {0x130, "LONG_WIN", 8, 6, RW, 40},
      {0x134, "DET_THRESH", 0, 12, RW, tc12(-340)},
      {0x134, "RISE_THRESH", 16, 12, RW, 24},
      {0x138, "LOSS_THRESH", 0, 12, RW, tc12(-360)},
      {0x138, "LOSS_HOLD", 16, 16, RW, 1280},
      {0x13C, "NBR_MARGIN", 0, 12, RW, 64},
      {0x140, "TA", 0, 12, RW, tc12(-60)},
      {0x140, "TD", 16, 12, RW, tc12(-60)},
      {0x144, "N", 0, 6, RW, 16},
      {0x144, "DEV", 8, 8, RW, 6},
      {0x144, "LARGE", 16, 4, RW, 1},
      {0x144, "SMALL", 20, 4, RW, 4},
      {0x148, "WIN", 0, 6, RW, 16},
      {0x148, "PLATEAU", 8, 6, RW, 8},
      {0x148, "PEAKS", 16, 4, RW, 1},
      {0x148, "THRESH", 24, 8, RW, 64},
      {0x14C, "XTHRESH", 0, 8, RW, 64},
      {0x160, "THRESH", 0, 8, RW, 48},
      {0x160, "SYMS", 8, 4, RW, 4},
      {0x164, "WDOG", 0, 20, RW, 7680},
      {0x168, "SIG_TO", 0, 20, RW, 10240},
      {0x16C, "SFD_TO", 0, 20, RW, 51200},
      {0x170, "HDR_TO", 0, 20, RW, 20480},
      {0x174, "IGN_MAX", 0, 24, RW, 1760000},
      {0x178, "RANGE", 0, 12, RW, 40},
      {0x178, "WAIT", 16, 12, RW, 640},
      {0x17C, "FLUSH", 0, 16, RW, 2560},
      {0x180, "DECODE_MAX", 0, 16, RW, 1280},
      {0x184, "ED_THRESH", 0, 12, RW, tc12(-248)},
      {0x184, "HYST", 16, 8, RW, 12},
      {0x188, "S20_THRESH", 0, 12, RW, tc12(-248)},
      {0x188, "S40_THRESH", 16, 12, RW, tc12(-236)},
      {0x18C, "S80_THRESH", 0, 12, RW, tc12(-224)},
      {0x190, "OBSS_THRESH", 0, 12, RW, tc12(-328)},
      {0x194, "NBR_HOLD", 0, 5, RW, 24},
      {0x194, "NBR_QUIET", 8, 5, RW, 8},
      {0x194, "ONSET_WAIT", 16, 3, RW, 4},
      {0x194, "RISE_WAIT", 24, 7, RW, 82},
      {0x198, "ONSET_DROP", 0, 8, RW, 44},
      {0x198, "IGN_DROP", 8, 8, RW, 80},
      {0x198, "CAP_MARGIN", 16, 8, RW, 24},
      {0x19C, "DEADLINE", 0, 12, RW, 2047},
      {0x19C, "HIST_WAIT", 16, 8, RW, 255},
      {0x1A0, "LOG2", 0, 4, RW, 8},
      {0x1A4, "FINE_WAIT", 0, 5, RW, 16},
      {0x1A4, "RIFS_WIN", 8, 5, RW, 28},
      {0x1A4, "TMPL_MISS", 16, 5, RW, 4},
  };
  for (uint32_t n = 0; n < 4; ++n) {
    f.push_back({0x020 + 4 * n, "INDEX", 0, 7, RO, 0});
    f.push_back({0x020 + 4 * n, "LNA", 8, 2, RO, 0});
    f.push_back({0x020 + 4 * n, "THETA", 16, 10, RO, 0});
    f.push_back({0x030 + 4 * n, "ADC_DBFS", 0, 12, RO, 0});
    f.push_back({0x030 + 4 * n, "P20_DBFS", 16, 12, RO, 0});
    f.push_back({0x120 + 4 * n, "CAL", 0, 12, RW, 104});
  }
  const uint32_t step_index[4] = {30, 15, 0, 0};
  const uint32_t step_lna[4] = {3, 2, 1, 0};
  const uint32_t tmpl[4] = {0xF7CF0A22u, 0x0ACFF705u, 0x7FFCA022u, 0xA0FC7F50u};
  for (uint32_t s = 0; s < 4; ++s) {
    f.push_back({0x110 + 4 * s, "INDEX", 0, 7, RW, step_index[s]});
    f.push_back({0x110 + 4 * s, "LNA", 8, 2, RW, step_lna[s]});
    f.push_back({0x150 + 4 * s, "TAP", 0, 32, RW, tmpl[s]});
  }
  for (uint32_t k = 0; k < 8; ++k) f.push_back({0x040 + 4 * k, "ED_DBM", 0, 12, RO, 0});
  for (uint32_t i = 0; i < kCounters; ++i) f.push_back({0x200 + 4 * i, "COUNT", 0, 32, RO, 0});
  return f;
}

uint32_t field_mask(const Field &f) {
  return f.width == 32 ? 0xFFFFFFFFu : (((1u << f.width) - 1u) << f.lsb);
}

struct WordSpec {
  bool mapped = false;
  uint32_t reset = 0;
  uint32_t rw_mask = 0;
};

std::vector<WordSpec> g_map(1024);

void build_map() {
  for (const Field &f : spec_fields()) {
    WordSpec &w = g_map[f.addr >> 2];
    w.mapped = true;
    if (f.access != W1) w.reset |= (f.reset << f.lsb) & field_mask(f);
    if (f.access == RW) w.rw_mask |= field_mask(f);
  }
  // Active copies, read-only, same reset values.
  for (uint32_t a = 0x100; a <= kCfgLast; a += 4) {
    WordSpec &w = g_map[(a + 0x200) >> 2];
    w.mapped = true;
    w.reset = g_map[a >> 2].reset;
  }
}

bool is_cfg(uint32_t a) { return a >= 0x100 && a <= kCfgLast; }

// DUT HARNESS
Vgdf_csr *dut = nullptr;

// rst_done rises on the same edge as the synchronized reset, so it follows rst_n.
void eval_low() {
  dut->clk = 0;
  dut->rst_done = dut->rst_n;
  dut->eval();
}

void tick() {
  Verilated::threadContextp()->timeInc(1);
  dut->clk = 1;
  dut->rst_done = dut->rst_n;
  dut->eval();
  Verilated::threadContextp()->timeInc(1);
  dut->clk = 0;
  dut->eval();
  ++g_cycle;
  if (g_cycle > kWatchdog) {
    std::printf("FAIL %s: cycle watchdog\n", g_test);
    std::exit(1);
  }
}

void apb_idle() {
  dut->psel = 0;
  dut->penable = 0;
  dut->pwrite = 0;
  dut->paddr = 0;
  dut->pwdata = 0;
  dut->pstrb = 0;
  dut->pprot = 0;
}

void pulses_off() {
  dut->swap = 0;
  dut->cnt_inc = 0;
  dut->lock_defer_inc = 0;
  dut->lock_late_inc = 0;
  dut->st_ovf = 0;
}

struct ApbResult {
  uint32_t rdata;
  bool ready;
  bool err;
};

// One transfer: setup phase, then access phase checked before the edge that ends it.
// "during" runs just before the closing edge of the access phase, to line other
// inputs up with it.
template <typename F>
ApbResult apb(bool write, uint32_t addr, uint32_t wdata, uint32_t strb, F during) {
  dut->psel = 1;
  dut->penable = 0;
  dut->pwrite = write;
  dut->paddr = addr;
  dut->pwdata = wdata;
  dut->pstrb = strb;
  dut->pprot = (uint32_t)(g_cycle & 7);
  eval_low();
  check(!dut->pready && !dut->pslverr, "pready or pslverr in setup phase at " + hex(addr));
  tick();
  pulses_off();
  dut->penable = 1;
  during();
  eval_low();
  ApbResult r{dut->prdata, dut->pready != 0, dut->pslverr != 0};
  tick();
  pulses_off();
  apb_idle();
  eval_low();
  return r;
}

ApbResult apb(bool write, uint32_t addr, uint32_t wdata, uint32_t strb) {
  return apb(write, addr, wdata, strb, [] {});
}

uint32_t rd(uint32_t addr) {
  ApbResult r = apb(false, addr, 0, 0);
  check(r.ready, "no pready on read " + hex(addr));
  check(!r.err == g_map[addr >> 2].mapped, "pslverr mismatch on read " + hex(addr));
  return r.rdata;
}

void wr(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
  ApbResult r = apb(true, addr, data, strb);
  check(r.ready, "no pready on write " + hex(addr));
  check(!r.err == g_map[addr >> 2].mapped, "pslverr mismatch on write " + hex(addr));
}

void expect_rd(uint32_t addr, uint32_t exp, const std::string &what) {
  uint32_t v = rd(addr);
  check(v == exp, what + ": " + hex(addr) + " read " + hex(v) + " expected " + hex(exp));
}

void status_inputs_idle() {
  dut->st_state = 0;
  dut->st_rx_num = 0;
  dut->st_rx_open = 0;
  dut->st_settled = 0;
  dut->st_ofdm_en = 0;
  dut->st_dsss_en = 0;
  dut->st_pd_busy = 0;
  dut->st_gain_index = 0;
  dut->st_lna_state = 0;
  dut->st_theta = 0;
  dut->st_adc_dbfs = 0;
  dut->st_p20_dbfs = 0;
  dut->st_p20_dbm = 0;
  for (int i = 0; i < 3; ++i) dut->st_ed_dbm[i] = 0;
  dut->st_cca_primary = 1;
  dut->st_cca_bitmap = 0;
  dut->st_cca_sec = 0;
}

// Reset is released between edges, so the next cycle is the first cycle after reset.
void do_reset(int cycles) {
  // Reset is asserted with a falling edge, as the asynchronous reset expects.
  dut->rst_n = 1;
  eval_low();
  dut->rst_n = 0;
  eval_low();
  for (int i = 0; i < cycles; ++i) tick();
}

void release_reset() {
  dut->rst_n = 1;
  eval_low();
}

// SOFTWARE VIEW OF THE BLOCK
uint32_t g_prog[kCfgWords];
uint32_t g_act[kCfgWords];
uint64_t g_count[kCounters];

void model_reset() {
  for (int w = 0; w < kCfgWords; ++w) {
    g_prog[w] = g_map[(0x100 >> 2) + w].reset;
    g_act[w] = g_prog[w];
  }
  for (int i = 0; i < kCounters; ++i) g_count[i] = 0;
}

bool mode_valid(uint32_t mode) {
  uint32_t chains = mode & 0xF;
  uint32_t bw = (mode >> 4) & 3;
  uint32_t band = (mode >> 6) & 1;
  uint32_t primary = (mode >> 8) & 7;
  if ((chains & ((1u << TB_NUM_CHAINS) - 1u)) == 0) return false;
  if (bw >= 2 && band == 0) return false;
  if (primary >= (1u << bw)) return false;
  return true;
}

void prog_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
  wr(addr, data, strb);
  uint32_t bytes = 0;
  for (int b = 0; b < 4; ++b)
    if (strb & (1u << b)) bytes |= 0xFFu << (8 * b);
  uint32_t m = bytes & g_map[addr >> 2].rw_mask;
  uint32_t &p = g_prog[(addr - 0x100) >> 2];
  p = (p & ~m) | (data & m);
}

void check_all_cfg(const std::string &what) {
  for (int w = 0; w < kCfgWords; ++w) {
    expect_rd(0x100 + 4 * w, g_prog[w], what + " program");
    expect_rd(0x300 + 4 * w, g_act[w], what + " active");
  }
}

void check_counters(const std::string &what) {
  for (int i = 0; i < kCounters; ++i) expect_rd(0x200 + 4 * i, (uint32_t)g_count[i], what + " counter " + std::to_string(i));
}

void do_swap() {
  // Swap pulse in an idle cycle.
  dut->swap = 1;
  eval_low();
  tick();
  dut->swap = 0;
  eval_low();
  for (int w = 0; w < kCfgWords; ++w) g_act[w] = g_prog[w];
  ++g_count[34];
}

uint32_t field_of(uint32_t word_addr, int lsb, int width) {
  uint32_t w = g_act[(word_addr - 0x100) >> 2];
  return width == 32 ? w : (w >> lsb) & ((1u << width) - 1u);
}

uint64_t wide(const uint32_t *p, int lsb, int width) {
  uint64_t v = 0;
  for (int b = 0; b < width; ++b) {
    int bit = lsb + b;
    if ((p[bit / 32] >> (bit % 32)) & 1u) v |= 1ull << b;
  }
  return v;
}

// cfg_* outputs against the active copy, field positions from the specification.
void check_cfg_outputs(const std::string &what) {
  struct Out {
    const char *name;
    uint64_t got;
    uint32_t addr;
    int lsb;
    int width;
  };
  std::vector<Out> outs = {
      {"chain_mask", dut->cfg_chain_mask, 0x100, 0, 4},
      {"bw", dut->cfg_bw, 0x100, 4, 2},
      {"band", dut->cfg_band, 0x100, 6, 1},
      {"primary", dut->cfg_primary, 0x100, 8, 3},
      {"dsss_en", dut->cfg_dsss_en, 0x100, 11, 1},
      {"rifs_en", dut->cfg_rifs_en, 0x100, 12, 1},
      {"track_en", dut->cfg_track_en, 0x100, 13, 1},
      {"color_en", dut->cfg_color_en, 0x100, 14, 1},
      {"obss_en", dut->cfg_obss_en, 0x100, 15, 1},
      {"bss_color", dut->cfg_bss_color, 0x100, 16, 6},
      {"dc_en", dut->cfg_dc_en, 0x104, 0, 1},
      {"dc_acq", dut->cfg_dc_acq, 0x104, 1, 1},
      {"dc_shift", dut->cfg_dc_shift, 0x104, 4, 4},
      {"clip_win", dut->cfg_clip_win, 0x104, 8, 8},
      {"sat_thresh", dut->cfg_sat_thresh, 0x104, 16, 8},
      {"settle", dut->cfg_settle, 0x108, 0, 10},
      {"lna_gain", dut->cfg_lna_gain, 0x10C, 0, 32},
      {"short_win", dut->cfg_short_win, 0x130, 0, 6},
      {"long_win", dut->cfg_long_win, 0x130, 8, 6},
      {"det_thresh", dut->cfg_det_thresh, 0x134, 0, 12},
      {"rise_thresh", dut->cfg_rise_thresh, 0x134, 16, 12},
      {"loss_thresh", dut->cfg_loss_thresh, 0x138, 0, 12},
      {"loss_hold", dut->cfg_loss_hold, 0x138, 16, 16},
      {"nbr_margin", dut->cfg_nbr_margin, 0x13C, 0, 12},
      {"ta", dut->cfg_ta, 0x140, 0, 12},
      {"td", dut->cfg_td, 0x140, 16, 12},
      {"loop_n", dut->cfg_loop_n, 0x144, 0, 6},
      {"loop_dev", dut->cfg_loop_dev, 0x144, 8, 8},
      {"loop_large", dut->cfg_loop_large, 0x144, 16, 4},
      {"loop_small", dut->cfg_loop_small, 0x144, 20, 4},
      {"ofd_win", dut->cfg_ofd_win, 0x148, 0, 6},
      {"ofd_plateau", dut->cfg_ofd_plateau, 0x148, 8, 6},
      {"ofd_peaks", dut->cfg_ofd_peaks, 0x148, 16, 4},
      {"ofd_thresh", dut->cfg_ofd_thresh, 0x148, 24, 8},
      {"ofd_xthresh", dut->cfg_ofd_xthresh, 0x14C, 0, 8},
      {"dss_thresh", dut->cfg_dss_thresh, 0x160, 0, 8},
      {"dss_syms", dut->cfg_dss_syms, 0x160, 8, 4},
      {"wdog", dut->cfg_wdog, 0x164, 0, 20},
      {"sig_to", dut->cfg_sig_to, 0x168, 0, 20},
      {"sfd_to", dut->cfg_sfd_to, 0x16C, 0, 20},
      {"hdr_to", dut->cfg_hdr_to, 0x170, 0, 20},
      {"ign_max", dut->cfg_ign_max, 0x174, 0, 24},
      {"rifs_range", dut->cfg_rifs_range, 0x178, 0, 12},
      {"rifs_wait", dut->cfg_rifs_wait, 0x178, 16, 12},
      {"flush", dut->cfg_flush, 0x17C, 0, 16},
      {"decode_max", dut->cfg_decode_max, 0x180, 0, 16},
      {"ed_thresh", dut->cfg_ed_thresh, 0x184, 0, 12},
      {"cca_hyst", dut->cfg_cca_hyst, 0x184, 16, 8},
      {"s20_thresh", dut->cfg_s20_thresh, 0x188, 0, 12},
      {"s40_thresh", dut->cfg_s40_thresh, 0x188, 16, 12},
      {"s80_thresh", dut->cfg_s80_thresh, 0x18C, 0, 12},
      {"obss_thresh", dut->cfg_obss_thresh, 0x190, 0, 12},
      {"nbr_hold", dut->cfg_nbr_hold, 0x194, 0, 5},
      {"nbr_quiet", dut->cfg_nbr_quiet, 0x194, 8, 5},
      {"onset_wait", dut->cfg_onset_wait, 0x194, 16, 3},
      {"rise_wait", dut->cfg_rise_wait, 0x194, 24, 7},
      {"onset_drop", dut->cfg_onset_drop, 0x198, 0, 8},
      {"ign_drop", dut->cfg_ign_drop, 0x198, 8, 8},
      {"cap_margin", dut->cfg_cap_margin, 0x198, 16, 8},
      {"lock_deadline", dut->cfg_lock_deadline, 0x19C, 0, 12},
      {"hist_wait", dut->cfg_hist_wait, 0x19C, 16, 8},
      {"dc_acq_len", dut->cfg_dc_acq_len, 0x1A0, 0, 4},
      {"fine_wait", dut->cfg_fine_wait, 0x1A4, 0, 5},
      {"rifs_win", dut->cfg_rifs_win, 0x1A4, 8, 5},
      {"tmpl_miss", dut->cfg_tmpl_miss, 0x1A4, 16, 5},
  };
  for (const Out &o : outs) {
    uint64_t exp = field_of(o.addr, o.lsb, o.width);
    check(o.got == exp, what + " cfg_" + o.name + " " + hex(o.got) + " expected " + hex(exp));
  }
  for (int s = 0; s < 4; ++s) {
    check(((dut->cfg_step_index >> (7 * s)) & 0x7F) == field_of(0x110 + 4 * s, 0, 7), what + " cfg_step_index");
    check(((dut->cfg_step_lna >> (2 * s)) & 3) == field_of(0x110 + 4 * s, 8, 2), what + " cfg_step_lna");
    check(((dut->cfg_cal >> (12 * s)) & 0xFFF) == field_of(0x120 + 4 * s, 0, 12), what + " cfg_cal");
    check(dut->cfg_ofd_tmpl[s] == field_of(0x150 + 4 * s, 0, 32), what + " cfg_ofd_tmpl");
  }
}

std::mt19937 g_rng(12345);

uint32_t rnd() { return g_rng(); }

// TESTS
void test_reset_first_cycle() {
  // Setup phase in the last reset cycle, access phase in the first cycle after reset.
  apb_idle();
  pulses_off();
  status_inputs_idle();
  dut->rst_n = 0;
  eval_low();
  for (int i = 0; i < 3; ++i) {
    dut->psel = 1;
    dut->penable = (i & 1);
    dut->paddr = 0x000;
    eval_low();
    check(!dut->pready && !dut->pslverr, "pready or pslverr in reset");
    tick();
  }
  dut->psel = 1;
  dut->penable = 0;
  dut->pwrite = 0;
  dut->paddr = 0x014;
  eval_low();
  tick();
  dut->penable = 1;
  release_reset();
  check(dut->ts_now == 0, "ts_now not 0 in the first cycle after reset");
  check(dut->pready == 1, "no pready in the first cycle after reset");
  check(dut->pslverr == 0, "pslverr in the first cycle after reset");
  check(dut->prdata == 0, "TIMESTAMP not 0 in the first cycle after reset");
  check(dut->cfg_enable == 0, "cfg_enable after reset");
  check(dut->commit_pending == 0, "commit_pending after reset");
  tick();
  apb_idle();
  eval_low();
  check(dut->ts_now == 1, "ts_now not 1 in the second cycle");

  // Write whose access phase is the first cycle after reset.
  do_reset(2);
  dut->psel = 1;
  dut->pwrite = 1;
  dut->paddr = 0x13C;
  dut->pwdata = 0x123;
  dut->pstrb = 0xF;
  eval_low();
  tick();
  dut->penable = 1;
  release_reset();
  check(dut->pready == 1 && dut->pslverr == 0, "write not ready in the first cycle after reset");
  tick();
  apb_idle();
  eval_low();
  expect_rd(0x13C, 0x123, "write in the first cycle after reset");

  // Write whose setup phase is the first cycle after reset.
  do_reset(2);
  release_reset();
  ApbResult r = apb(true, 0x13C, 0x456, 0xF);
  check(r.ready && !r.err, "write from the first cycle after reset not ready at once");
  expect_rd(0x13C, 0x456, "write set up in the first cycle after reset");
}

void test_reset_values() {
  do_reset(3);
  release_reset();
  model_reset();
  for (uint32_t a = 0; a < 0x400; a += 4) {
    const WordSpec &w = g_map[a >> 2];
    if (!w.mapped || a == 0x014) continue;
    expect_rd(a, w.reset, "reset value");
  }
  check_cfg_outputs("reset");
}

void test_unmapped() {
  std::vector<uint32_t> holes = {0x060, 0x064, 0x0FC, 0x1A8, 0x1FC, 0x294, 0x2FC, 0x3A8, 0x3FC, 0x400, 0x7F0, 0xFFC};
  for (int i = 0; i < 40; ++i) {
    uint32_t a = rnd() & 0xFFC;
    if (!g_map[a >> 2].mapped) holes.push_back(a);
  }
  for (uint32_t a : holes) {
    ApbResult r = apb(false, a, 0, 0);
    check(r.ready && r.err, "unmapped read without pslverr " + hex(a));
    check(r.rdata == 0, "unmapped read not 0 " + hex(a));
    r = apb(true, a, 0xFFFFFFFFu, 0xF);
    check(r.ready && r.err, "unmapped write without pslverr " + hex(a));
    // Byte offsets in paddr[1:0] are ignored.
    r = apb(false, a | 3, 0, 0);
    check(r.ready && r.err, "unmapped read with offset " + hex(a));
  }
  check_all_cfg("after unmapped writes");
  expect_rd(0x008, 0, "CTRL after unmapped writes");
  expect_rd(0x00C, 0, "STATUS after unmapped writes");
  ApbResult r = apb(false, 0x001, 0, 0);
  check(r.rdata == 0x47444645u && !r.err, "ID with paddr[1:0] = 1");
}

void test_rw_and_pstrb() {
  for (int round = 0; round < 6; ++round) {
    for (uint32_t a = 0x100; a <= kCfgLast; a += 4) {
      if (a == 0x100) continue;  // MODE is exercised with the commit tests
      uint32_t strb = round < 2 ? 0xF : (rnd() & 0xF);
      prog_write(a, rnd(), strb);
    }
    check_all_cfg("rw round " + std::to_string(round));
  }
  // MODE bytes with a valid value, nothing pending.
  prog_write(0x100, 0x00150F01u | (rnd() & 0x003FF000u), 0xF);
  prog_write(0x100, rnd(), 0x4);
  expect_rd(0x100, g_prog[0], "MODE after byte 2 write");
  check_cfg_outputs("no swap yet");
  // Read-only registers ignore writes.
  std::vector<uint32_t> ro = {0x000, 0x004, 0x010, 0x014, 0x018, 0x01C, 0x020, 0x02C, 0x030, 0x040, 0x05C, 0x200, 0x288, 0x300, 0x390, 0x3A4};
  for (uint32_t a : ro) wr(a, 0xFFFFFFFFu);
  expect_rd(0x000, 0x47444645u, "ID after write");
  expect_rd(0x004, 0x00010000u, "VERSION after write");
  check_all_cfg("after read-only writes");
  check_counters("after read-only writes");
  // STATUS COMMIT_PENDING is read-only.
  wr(0x00C, 0x1);
  expect_rd(0x00C, 0, "STATUS after write of bit 0");
  check(dut->commit_pending == 0, "commit_pending after STATUS write");
}

void test_status_reads() {
  for (int round = 0; round < 50; ++round) {
    uint32_t v[16];
    for (int i = 0; i < 16; ++i) v[i] = rnd();
    dut->st_state = v[0] & 0xF;
    dut->st_rx_num = v[1] & 0xF;
    dut->st_rx_open = v[2] & 1;
    dut->st_settled = (v[2] >> 1) & 1;
    dut->st_ofdm_en = (v[2] >> 2) & 1;
    dut->st_dsss_en = (v[2] >> 3) & 1;
    dut->st_pd_busy = (v[2] >> 4) & 1;
    dut->st_gain_index = v[3] & 0x0FFFFFFF;
    dut->st_lna_state = v[4] & 0xFF;
    uint64_t theta = ((uint64_t)v[5] << 32 | v[6]) & 0xFFFFFFFFFFull;
    dut->st_theta = theta;
    uint64_t adc = ((uint64_t)v[7] << 32 | v[8]) & 0xFFFFFFFFFFFFull;
    uint64_t p20 = ((uint64_t)v[9] << 32 | v[10]) & 0xFFFFFFFFFFFFull;
    dut->st_adc_dbfs = adc;
    dut->st_p20_dbfs = p20;
    dut->st_p20_dbm = v[11] & 0xFFF;
    uint32_t ed[3] = {v[12], v[13], v[14]};
    for (int i = 0; i < 3; ++i) dut->st_ed_dbm[i] = ed[i];
    dut->st_cca_primary = v[15] & 1;
    dut->st_cca_bitmap = (v[15] >> 8) & 0xFF;
    dut->st_cca_sec = (v[15] >> 1) & 7;
    uint32_t exp_rx = (v[0] & 0xF) | ((v[1] & 0xF) << 4) | ((v[2] & 0x1F) << 8);
    expect_rd(0x010, exp_rx, "RX_STATUS");
    expect_rd(0x018, (v[15] & 0xF) | (((v[15] >> 8) & 0xFF) << 8), "CCA_STATUS");
    expect_rd(0x01C, v[11] & 0xFFF, "P20_POWER");
    uint32_t gi = v[3] & 0x0FFFFFFF;
    for (int n = 0; n < 4; ++n) {
      uint32_t exp_gain = ((gi >> (7 * n)) & 0x7F) | (((v[4] >> (2 * n)) & 3) << 8) |
                          ((uint32_t)((theta >> (10 * n)) & 0x3FF) << 16);
      uint32_t exp_pow = (uint32_t)((adc >> (12 * n)) & 0xFFF) | ((uint32_t)((p20 >> (12 * n)) & 0xFFF) << 16);
      if (n >= TB_NUM_CHAINS) exp_gain = exp_pow = 0;
      expect_rd(0x020 + 4 * n, exp_gain, "CHAIN_GAIN");
      expect_rd(0x030 + 4 * n, exp_pow, "CHAIN_POWER");
    }
    for (int k = 0; k < 8; ++k) expect_rd(0x040 + 4 * k, (uint32_t)wide(ed, 12 * k, 12), "ED_POWER");
  }
  // A status read shows its source one cycle before the access phase.
  dut->st_state = 5;
  eval_low();
  ApbResult r = apb(false, 0x010, 0, 0, [] { dut->st_state = 9; });
  check((r.rdata & 0xF) == 5, "RX_STATUS did not read the previous cycle's value");
  // TIMESTAMP reads the counter in the access phase.
  uint32_t ts_at_access = 0;
  r = apb(false, 0x014, 0, 0, [&] { eval_low(); ts_at_access = dut->ts_now; });
  check(r.rdata == ts_at_access, "TIMESTAMP not the access-phase value");
  status_inputs_idle();
  eval_low();
  tick();
}

void test_ctrl_enable() {
  wr(0x008, 0x1);
  check(dut->cfg_enable == 1, "cfg_enable after ENABLE write");
  expect_rd(0x008, 0x1, "CTRL after ENABLE");
  wr(0x008, 0x1, 0xE);
  expect_rd(0x008, 0x1, "CTRL after write without byte 0");
  wr(0x008, 0x0, 0xE);
  check(dut->cfg_enable == 1, "cfg_enable changed without pstrb[0]");
  wr(0x008, 0x0);
  check(dut->cfg_enable == 0, "cfg_enable after clear");
}

void test_commit_refuse() {
  struct Case {
    uint32_t mode;
  };
  // Every combination of width, band, primary and a few chain masks.
  for (uint32_t mask : {0x0u, 0x1u, 0x8u, 0xFu, 0x6u}) {
    for (uint32_t bw = 0; bw < 4; ++bw) {
      for (uint32_t band = 0; band < 2; ++band) {
        for (uint32_t primary = 0; primary < 8; ++primary) {
          uint32_t mode = mask | (bw << 4) | (band << 6) | (primary << 8) | (rnd() & 0x003FF800u);
          prog_write(0x100, mode);
          bool ok = mode_valid(mode);
          wr(0x008, 0x2);
          check(dut->commit_pending == ok, "commit_pending for MODE " + hex(mode));
          uint32_t st = rd(0x00C);
          check((st & 1) == ok, "STATUS.COMMIT_PENDING for MODE " + hex(mode));
          check(((st >> 1) & 1) == !ok, "STATUS.REFUSED for MODE " + hex(mode));
          expect_rd(0x008, ok ? 0x2 : 0x0, "CTRL.COMMIT reads pending");
          if (!ok) {
            ++g_count[33];
            wr(0x00C, 0x2);
            expect_rd(0x00C, 0, "STATUS after REFUSED W1C");
          } else {
            do_swap();
            check(dut->commit_pending == 0, "pending after swap");
            expect_rd(0x00C, 0x4, "STATUS.SWAPPED");
            wr(0x00C, 0x4);
            check_cfg_outputs("after swap");
          }
        }
      }
    }
  }
  expect_rd(0x200 + 4 * 33, (uint32_t)g_count[33], "REFUSED counter");
  expect_rd(0x200 + 4 * 34, (uint32_t)g_count[34], "SWAP counter");
}

void test_swap_all_fields() {
  for (int round = 0; round < 4; ++round) {
    for (uint32_t a = 0x104; a <= kCfgLast; a += 4) prog_write(a, rnd());
    prog_write(0x100, 0x00000070u | (rnd() & 0x003FF800u) | (rnd() & 0xF) | 1u);
    check_all_cfg("before commit");
    wr(0x008, 0x2);
    check(dut->commit_pending, "pending with a valid MODE");
    check_all_cfg("pending");
    do_swap();
    check_all_cfg("after swap");
    check_cfg_outputs("after swap round " + std::to_string(round));
    wr(0x00C, 0x4);
  }
}

void test_meeting_cases() {
  prog_write(0x100, 0x0000080Fu);
  // COMMIT written while a commit is pending: one swap follows.
  wr(0x008, 0x2);
  wr(0x008, 0x2);
  wr(0x008, 0x3);
  check(dut->commit_pending, "pending after repeated COMMIT");
  expect_rd(0x00C, 0x1, "STATUS after repeated COMMIT");
  do_swap();
  check(!dut->commit_pending, "pending after the single swap");
  tick();
  check(!dut->commit_pending, "pending reappeared");
  wr(0x00C, 0x4);
  wr(0x008, 0x0);

  // COMMIT written in the swap cycle: the swap completes and a new request is pending.
  prog_write(0x134, 0x00111222u);
  wr(0x008, 0x2);
  apb(true, 0x008, 0x2, 0xF, [] { dut->swap = 1; });
  for (int w = 0; w < kCfgWords; ++w) g_act[w] = g_prog[w];
  ++g_count[34];
  check(dut->commit_pending, "COMMIT in the swap cycle did not make a new request");
  expect_rd(0x334, g_act[(0x134 - 0x100) >> 2], "active after swap with COMMIT");
  prog_write(0x134, 0x00333444u);
  do_swap();
  check(!dut->commit_pending, "second swap left pending");
  expect_rd(0x334, g_act[(0x134 - 0x100) >> 2], "second swap copied");
  check(g_act[(0x134 - 0x100) >> 2] == 0x00330444u, "model mask of DETECT");
  wr(0x00C, 0x4);

  // Program write in the swap cycle is not copied, earlier writes are.
  wr(0x008, 0x2);
  prog_write(0x13C, 0x0AB);
  uint32_t before = g_prog[(0x140 - 0x100) >> 2];
  ApbResult r = apb(true, 0x140, 0x05550666u, 0xF, [] { dut->swap = 1; });
  (void)r;
  for (int w = 0; w < kCfgWords; ++w) g_act[w] = g_prog[w];
  g_act[(0x140 - 0x100) >> 2] = before;
  g_prog[(0x140 - 0x100) >> 2] = 0x05550666u & 0x0FFF0FFFu;
  ++g_count[34];
  check_all_cfg("write in swap cycle");
  check(!dut->commit_pending, "pending after swap with a program write");
  wr(0x00C, 0x4);

  // A MODE write in the swap cycle never withdraws the request being swapped.
  wr(0x008, 0x2);
  apb(true, 0x100, 0x0, 0xF, [] { dut->swap = 1; });
  for (int w = 0; w < kCfgWords; ++w) g_act[w] = g_prog[w];
  g_prog[0] = 0;
  ++g_count[34];
  expect_rd(0x00C, 0x4, "MODE write in swap cycle: SWAPPED only");
  check_all_cfg("MODE write in swap cycle");
  wr(0x00C, 0x4);
  prog_write(0x100, 0x0000080Fu);

  // A program write that makes the request invalid withdraws it.
  std::vector<uint32_t> bad = {0x00000800u, 0x00000021u, 0x00000031u, 0x0000014Fu, 0x0000024Fu | 0x10u, 0x0000045Fu};
  for (uint32_t m : bad) {
    check(!mode_valid(m), "test MODE expected invalid " + hex(m));
    wr(0x008, 0x2);
    check(dut->commit_pending, "pending before withdraw");
    prog_write(0x100, m);
    ++g_count[33];
    check(!dut->commit_pending, "pending not withdrawn by MODE " + hex(m));
    expect_rd(0x00C, 0x2, "STATUS after withdraw");
    wr(0x00C, 0x2);
    prog_write(0x100, 0x0000080Fu);
    check(!dut->commit_pending, "pending came back");
  }
  // A valid program write while pending keeps the request, and the swap takes it.
  wr(0x008, 0x2);
  prog_write(0x100, 0x00000552u | 0x30u);  // 160 MHz, 5 GHz, primary 5, chain 1
  check(dut->commit_pending, "valid MODE write withdrew the request");
  prog_write(0x100, 0x00000102u, 0x2);  // byte 1 only: primary 1
  check(dut->commit_pending, "valid byte write withdrew the request");
  do_swap();
  check_cfg_outputs("after pending writes");
  wr(0x00C, 0x4);
  // Byte write that makes MODE invalid through the merge.
  wr(0x008, 0x2);
  prog_write(0x100, 0x00000000u, 0x1);  // chain mask 0 in byte 0
  ++g_count[33];
  check(!dut->commit_pending, "byte write to an invalid MODE did not withdraw");
  wr(0x00C, 0x2);
  prog_write(0x100, 0x0000080Fu);

  // ENABLE cleared while a commit is pending: the request stays.
  wr(0x008, 0x1);
  wr(0x008, 0x3);
  wr(0x008, 0x0);
  check(dut->commit_pending && !dut->cfg_enable, "ENABLE clear dropped the request");
  for (int i = 0; i < 10; ++i) tick();
  check(dut->commit_pending, "request lost while disabled");
  wr(0x008, 0x1);
  do_swap();
  check(!dut->commit_pending && dut->cfg_enable, "swap after ENABLE set");
  wr(0x008, 0x0);
  wr(0x00C, 0x4);

  // W1C in the cycle a sticky bit is set again.
  wr(0x008, 0x2);
  apb(true, 0x00C, 0x4, 0xF, [] {
    dut->swap = 1;
    dut->st_ovf = 0x5;
  });
  for (int w = 0; w < kCfgWords; ++w) g_act[w] = g_prog[w];
  ++g_count[34];
  expect_rd(0x00C, 0x4 | (0x5 << 3), "SWAPPED and OVF set in the W1C cycle");
  apb(true, 0x00C, 0xFC, 0xF, [] { dut->st_ovf = 0x10; });
  expect_rd(0x00C, 0x10 << 3, "OVF bit set in the W1C cycle stays");
  wr(0x00C, 0xFE, 0xE);
  expect_rd(0x00C, 0x10 << 3, "W1C without pstrb[0]");
  wr(0x00C, 0xFE);
  expect_rd(0x00C, 0, "STATUS after full W1C");
  // Each OVF bit on its own.
  for (int b = 0; b < 5; ++b) {
    dut->st_ovf = 1u << b;
    eval_low();
    tick();
    dut->st_ovf = 0;
    eval_low();
    expect_rd(0x00C, 1u << (3 + b), "OVF bit " + std::to_string(b));
    wr(0x00C, 1u << (3 + b));
  }
  expect_rd(0x00C, 0, "STATUS after OVF clears");
  check_counters("after meeting cases");
  check_all_cfg("after meeting cases");
}

void set_inc(int i, bool on) {
  if (i == 35) dut->lock_defer_inc = on;
  else if (i == 36) dut->lock_late_inc = on;
  else if (on) dut->cnt_inc |= 1ull << i;
  else dut->cnt_inc &= ~(1ull << i);
}

void test_counters() {
  // Random pulses on every unit counter, several in one cycle.
  for (int c = 0; c < 3000; ++c) {
    for (int i = 0; i < kCounters; ++i) {
      if (i == 33 || i == 34) continue;
      bool on = (rnd() % (2 + i % 5)) == 0;
      set_inc(i, on);
      if (on) ++g_count[i];
    }
    eval_low();
    tick();
  }
  pulses_off();
  eval_low();
  check_counters("random pulses");
  // Pulses while reading keep counting.
  for (int i = 0; i < 33; ++i) set_inc(i, true);
  set_inc(35, true);
  set_inc(36, true);
  ApbResult r = apb(false, 0x200, 0, 0, [] {
    for (int i = 0; i < 33; ++i) set_inc(i, true);
    set_inc(35, true);
    set_inc(36, true);
  });
  for (int i = 0; i < 33; ++i) g_count[i] += 2;
  g_count[35] += 2;
  g_count[36] += 2;
  check(r.rdata == (uint32_t)(g_count[0] - 1), "counter 0 read during pulses");
  check_counters("pulses during reads");
  // Clear and increment in the same cycle: the clear wins.
  apb(true, 0x008, 0x4, 0xF, [] {
    for (int i = 0; i < 33; ++i) set_inc(i, true);
    dut->st_ovf = 0;
  });
  for (int i = 0; i < kCounters; ++i) g_count[i] = 0;
  check_counters("clear against increment");
  // CNT_CLEAR without pstrb[0] does nothing.
  set_inc(3, true);
  eval_low();
  tick();
  pulses_off();
  eval_low();
  g_count[3] = 1;
  wr(0x008, 0x4, 0xE);
  check_counters("CNT_CLEAR without byte 0");
  // CNT_CLEAR reads 0 and also clears REFUSED and SWAP.
  wr(0x008, 0x4);
  g_count[3] = 0;
  expect_rd(0x008, 0, "CTRL after CNT_CLEAR");
  // Refusal and clear in the same cycle cannot coincide (one APB port), so check
  // swap against clear instead.
  wr(0x008, 0x2);
  apb(true, 0x008, 0x4, 0xF, [] { dut->swap = 1; });
  for (int w = 0; w < kCfgWords; ++w) g_act[w] = g_prog[w];
  check_counters("swap against clear");
  wr(0x00C, 0xFE);
}

void test_timestamp_wrap() {
  do_reset(2);
  release_reset();
  model_reset();
  uint64_t start = g_cycle;
  while (g_cycle - start < (1ull << 24) - 3) tick();
  eval_low();
  check(dut->ts_now == 0xFFFFFD, "ts_now before wrap " + hex(dut->ts_now));
  uint32_t ts = 0;
  ApbResult r = apb(false, 0x014, 0, 0, [&] { eval_low(); ts = dut->ts_now; });
  check(ts == 0xFFFFFE && r.rdata == 0xFFFFFE, "TIMESTAMP at 2^24 - 2");
  check(dut->ts_now == 0xFFFFFF, "ts_now at 2^24 - 1");
  tick();
  check(dut->ts_now == 0, "ts_now did not wrap to 0");
  expect_rd(0x014, 1, "TIMESTAMP after the wrap");
}

void test_reset_mid_traffic() {
  wr(0x008, 0x1);
  prog_write(0x184, 0x00550123u);
  wr(0x008, 0x3);
  for (int i = 0; i < 33; ++i) set_inc(i, true);
  dut->st_ovf = 0x1F;
  eval_low();
  tick();
  // Reset in the middle of an access phase.
  dut->psel = 1;
  dut->pwrite = 1;
  dut->paddr = 0x104;
  dut->pwdata = 0;
  dut->pstrb = 0xF;
  eval_low();
  tick();
  dut->penable = 1;
  dut->rst_n = 0;
  eval_low();
  check(!dut->pready && !dut->pslverr, "pready in reset during an access");
  tick();
  pulses_off();
  apb_idle();
  tick();
  release_reset();
  model_reset();
  check(!dut->commit_pending && !dut->cfg_enable, "control after reset in traffic");
  for (uint32_t a = 0; a < 0x400; a += 4) {
    const WordSpec &w = g_map[a >> 2];
    if (!w.mapped || a == 0x014) continue;
    expect_rd(a, w.reset, "reset value after reset in traffic");
  }
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string which = argc > 1 ? argv[1] : "all";
  static std::string name = argc > 2 ? std::string(argv[2]) : std::string("csr_") + which;
  g_test = name.c_str();
  build_map();
  dut = new Vgdf_csr;
  apb_idle();
  pulses_off();
  status_inputs_idle();
  dut->rst_n = 0;
  eval_low();
  do_reset(3);
  release_reset();
  model_reset();

  bool all = which == "all";
  if (all || which == "reset") {
    test_reset_first_cycle();
    test_reset_values();
    test_reset_mid_traffic();
  }
  if (all || which == "regs") {
    test_unmapped();
    test_rw_and_pstrb();
    test_status_reads();
    test_ctrl_enable();
  }
  if (all || which == "commit") {
    test_commit_refuse();
    test_swap_all_fields();
    test_meeting_cases();
  }
  if (all || which == "counters") test_counters();
  if (which == "timestamp") test_timestamp_wrap();

  dut->final();
  delete dut;
  if (g_errors) {
    std::printf("FAIL %s: %d errors\n", g_test, g_errors);
    return 1;
  }
  std::printf("PASS %s\n", g_test);
  return 0;
}
