#include <array>
#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>
#include <string>

#include "Vgdf_fsm.h"
#include "gdf_ctl_model.h"
#include "tb_common.h"

using namespace gdf::ctl;

namespace {

const uint64_t kWatchdog = 3000000;

struct Bench {
  std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  std::unique_ptr<Vgdf_fsm> dut{new Vgdf_fsm(context.get())};
  FsmModel model;
  uint64_t cycle = 0;
  uint64_t trace_from = ~0ull, trace_to = 0;

  void drive(const FsmIn &in) {
    Vgdf_fsm &d = *dut;
    const FsmConfig &c = in.cfg;
    d.enable = in.enable;
    d.ts_now = in.ts_now & kTsMask;
    d.cfg_band = c.band;
    d.cfg_bw = c.bw;
    d.cfg_dsss_en = c.dsss_en;
    d.cfg_rifs_en = c.rifs_en;
    d.cfg_color_en = c.color_en;
    d.cfg_obss_en = c.obss_en;
    d.cfg_bss_color = c.bss_color;
    d.cfg_wdog = c.wdog;
    d.cfg_sig_to = c.sig_to;
    d.cfg_sfd_to = c.sfd_to;
    d.cfg_hdr_to = c.hdr_to;
    d.cfg_ign_max = c.ign_max;
    d.cfg_rifs_range = c.rifs_range;
    d.cfg_rifs_wait = c.rifs_wait;
    d.cfg_flush = c.flush;
    d.cfg_decode_max = c.decode_max;
    d.cfg_loss_hold = c.loss_hold & 0xFFFF;
    d.cfg_obss_thresh = c.obss_thresh & 0xFFF;
    d.cfg_lock_deadline = c.lock_deadline & 0xFFF;
    d.cfg_ign_drop = c.ign_drop & 0xFF;
    d.cfg_cap_margin = c.cap_margin & 0xFF;
    d.cfg_fine_wait = c.fine_wait & 0x1F;
    d.cfg_rifs_win = c.rifs_win & 0x1F;
    d.cfg_nbr_margin = c.nbr_margin & 0xFFF;
    d.short_win = in.short_win;
    d.evt_sat = in.evt_sat;
    d.evt_detect = in.evt_detect;
    d.evt_rise = in.evt_rise;
    d.evt_loss = in.evt_loss;
    d.evt_nbr_block = in.evt_nbr_block;
    d.evt_nbr_quiet = in.evt_nbr_quiet;
    d.evt_nbr_level = in.evt_nbr_level & 0xFFF;
    d.evt_nbr_take = in.evt_nbr_take;
    d.ofd_detect = in.ofd_detect;
    d.dss_detect = in.dss_detect;
    d.short_valid = in.short_valid;
    d.short_full = in.short_full;
    d.p20_dbm = in.p20_dbm & 0xFFF;
    d.gcl_step = in.gcl_step;
    d.gcl_settle_busy = in.gcl_settle_busy;
    d.gcl_settle_done = in.gcl_settle_done;
    d.gcl_settled = in.gcl_settled;
    d.gcl_relock_done = in.gcl_relock_done;
    d.gcl_relock_late = in.gcl_relock_late;
    d.fb_valid = in.fb_valid;
    d.fb_rx_num = in.fb_rx_num;
    d.fb_kind = in.fb_kind;
    d.fb_ok = in.fb_ok;
    d.fb_format = in.fb_format;
    d.fb_bw = in.fb_bw;
    d.fb_bss_color = in.fb_bss_color;
    d.fb_ppdu_end = in.fb_ppdu_end & kTsMask;
    d.fb_field_end = in.fb_field_end & kTsMask;
    d.streams_idle = in.streams_idle;
    d.evq_room = in.evq_room;
    d.commit_pending = in.commit_pending;
  }

  void compare(const FsmIn &in, tb::Result &r) {
    const FsmOut e = model.out(in);
    const Vgdf_fsm &d = *dut;
    r.compare(cycle, "state", (int)d.state, (int)e.state);
    r.compare(cycle, "cmd_init", (int)d.cmd_init, (int)e.cmd_init);
    r.compare(cycle, "cmd_coarse", (int)d.cmd_coarse, (int)e.cmd_coarse);
    r.compare(cycle, "cmd_fine", (int)d.cmd_fine, (int)e.cmd_fine);
    r.compare(cycle, "cmd_hold", (int)d.cmd_hold, (int)e.cmd_hold);
    r.compare(cycle, "cmd_relock", (int)d.cmd_relock, (int)e.cmd_relock);
    if (e.cmd_relock) {
      r.compare(cycle, "cmd_relock_bw", (int)d.cmd_relock_bw, (int)e.cmd_relock_bw);
      r.compare(cycle, "cmd_stf_ts", (long long)d.cmd_stf_ts, (long long)e.cmd_stf_ts);
      r.compare(cycle, "cmd_ltf_ts", (long long)d.cmd_ltf_ts, (long long)e.cmd_ltf_ts);
    }
    r.compare(cycle, "corr_restart", (int)d.corr_restart, (int)e.corr_restart);
    r.compare(cycle, "dc_hold", (int)d.dc_hold, (int)e.dc_hold);
    r.compare(cycle, "dc_restore", (int)d.dc_restore, (int)e.dc_restore);
    r.compare(cycle, "rx_lock", (int)d.rx_lock, (int)e.rx_lock);
    if (e.rx_lock) {
      r.compare(cycle, "rx_lock_kind", (int)d.rx_lock_kind, (int)e.rx_lock_kind);
      r.compare(cycle, "rx_lock_ts", (long long)d.rx_lock_ts, (long long)e.rx_lock_ts);
      r.compare(cycle, "rx_lock_num", (int)d.rx_lock_num, (int)e.rx_lock_num);
    }
    r.compare(cycle, "rx_close", (int)d.rx_close, (int)e.rx_close);
    if (e.rx_close) {
      r.compare(cycle, "rx_close_abort", (int)d.rx_close_abort, (int)e.rx_close_abort);
      r.compare(cycle, "rx_close_ts", (long long)d.rx_close_ts, (long long)e.rx_close_ts);
    }
    r.compare(cycle, "rx_start", (int)d.rx_start, (int)e.rx_start);
    r.compare(cycle, "rx_end", (int)d.rx_end, (int)e.rx_end);
    if (e.rx_end) r.compare(cycle, "rx_end_reason", (int)d.rx_end_reason, (int)e.rx_end_reason);
    r.compare(cycle, "pd_busy", (int)d.pd_busy, (int)e.pd_busy);
    r.compare(cycle, "swap", (int)d.swap, (int)e.swap);
    r.compare(cycle, "flushing", (int)d.flushing, (int)e.flushing);
    r.compare(cycle, "rx_num", (int)d.rx_num, (int)e.rx_num);
    r.compare(cycle, "rx_open", (int)d.rx_open, (int)e.rx_open);
    r.compare(cycle, "cnt_inc", (int)d.cnt_inc, (int)e.cnt_inc);
    r.compare(cycle, "lock_defer_inc", (int)d.lock_defer_inc, (int)e.lock_defer_inc);
    r.compare(cycle, "ign_loss_en", (int)d.ign_loss_en, (int)(e.state == kIgnore));
    r.compare(cycle, "ign_loss_dbm", (int)d.ign_loss_dbm, (int)((uint32_t)e.ign_loss_dbm & 0xFFFu));
  }

  Bench() {
    if (const char *range = std::getenv("CTLM_TRACE"))
      std::sscanf(range, "%llu:%llu", (unsigned long long *)&trace_from, (unsigned long long *)&trace_to);
  }

  void reset() {
    FsmIn idle;
    drive(idle);
    tb::hold_reset(*dut);
    tb::release_reset(*dut);
    model.reset();
  }

  void cycle_step(const FsmIn &in, tb::Result &result) {
    drive(in);
    dut->clk = 0;
    dut->eval();
    if (cycle >= trace_from && cycle <= trace_to) {
      const FsmOut e = model.out(in);
      if (cycle == trace_from) std::printf("cfg ign_max %u wdog %u rifs_en %d\n", in.cfg.ign_max, in.cfg.wdog, in.cfg.rifs_en);
      std::printf("%llu ts %06x en %d sat %d det %d rise %d loss %d ofd %d dss %d sv %d full %d step %d done %d settled %d fb %d/%d/%d ok %d fmt %d | state %d/%d cnt %04x/%04x hold %d/%d fine %d/%d\n",
                  (unsigned long long)cycle, in.ts_now, in.enable, in.evt_sat, in.evt_detect, in.evt_rise, in.evt_loss,
                  in.ofd_detect, in.dss_detect, in.short_valid, in.short_full, in.gcl_step, in.gcl_settle_done,
                  in.gcl_settled, in.fb_valid, in.fb_kind, in.fb_rx_num, in.fb_ok, in.fb_format, dut->state, e.state,
                  dut->cnt_inc, e.cnt_inc, dut->cmd_hold, e.cmd_hold, dut->cmd_fine, e.cmd_fine);
    }
    compare(in, result);
    dut->clk = 1;
    dut->eval();
    model.step(in);
    ++cycle;
  }
};

FsmConfig random_config(std::mt19937_64 &rng) {
  FsmConfig c;
  c.band = tb::rand_int(rng, 0, 1);
  c.bw = tb::rand_int(rng, 0, c.band ? 3 : 1);
  c.dsss_en = tb::chance(rng, 0.8);
  c.rifs_en = tb::chance(rng, 0.5);
  c.color_en = tb::chance(rng, 0.6);
  c.obss_en = tb::chance(rng, 0.6);
  c.bss_color = tb::rand_int(rng, 0, 63);
  c.wdog = tb::chance(rng, 0.1) ? tb::rand_int(rng, 0, 40) : tb::rand_int(rng, 300, 6000);
  c.sig_to = tb::rand_int(rng, 200, 12000);
  c.sfd_to = tb::rand_int(rng, 100, 6000);
  c.hdr_to = tb::rand_int(rng, 100, 6000);
  c.ign_max = tb::rand_int(rng, 50, 30000);
  c.rifs_range = tb::rand_int(rng, 0, 120);
  c.rifs_wait = tb::rand_int(rng, 0, 800);
  c.flush = tb::chance(rng, 0.2) ? 0 : tb::rand_int(rng, 1, 1500);
  c.decode_max = tb::chance(rng, 0.7) ? tb::rand_int(rng, 0, 1200) : tb::rand_int(rng, 0, 65535);
  c.obss_thresh = tb::rand_int(rng, -500, -100);
  // These fields draw from their own generator, so the other draws stay as they were.
  static std::mt19937_64 field_rng(0x6c6f636bull);
  if (tb::chance(field_rng, 0.5)) {
    c.lock_deadline = tb::rand_int(field_rng, 0, 4095);
    c.ign_drop = tb::rand_int(field_rng, 0, 255);
    c.cap_margin = tb::rand_int(field_rng, 0, 255);
    c.fine_wait = tb::rand_int(field_rng, 0, 31);
    c.rifs_win = tb::rand_int(field_rng, 0, 31);
  }
  // early loss span of OFDM_SIG, LOSS_HOLD + 4416 cycles from the lock
  static std::mt19937_64 hold_rng(0x686f6c64ull);
  c.loss_hold = tb::chance(hold_rng, 0.5) ? tb::rand_int(hold_rng, 0, 4000) : 1280;
  static std::mt19937_64 margin_rng(0x6d617267ull);
  c.nbr_margin = tb::chance(margin_rng, 0.5) ? 64 : tb::rand_int(margin_rng, -20, 300);
  return c;
}

// Input processes acting as events, gain control, detectors and demodulator.
struct Env {
  std::mt19937_64 &rng;
  FsmConfig cfg;
  FsmConfig pending_cfg;
  uint32_t ts;

  int enable_off = 0;
  bool commit = false;
  int sat_left = 0, det_left = 0, rise_left = 0, loss_left = 0, ofd_left = 0, dss_left = 0, nbr_left = 0;
  int full_gap = 0;
  bool refilling = false;
  bool sat_high = false;
  bool rise_high = false;  // window restarts at a gain write and refills after its settle
  bool update_clean = false;  // the last update had a full window outside a settle
  int p20 = -300;

  uint32_t step = 0;
  int done_in = -1;
  int settled_in = -1;
  bool settled = false;
  int relock_in = -1;
  bool relock_late = false;

  struct Report {
    int at;
    FsmIn fields;
  };
  std::deque<Report> reports;

  bool stray_fail = false;  // stray reports may carry ok = 0
  bool full_glitch = false;  // short_full drops outside a refill

  Env(std::mt19937_64 &r, uint32_t ts0) : rng(r), ts(ts0) {}

  static int hold_time(std::mt19937_64 &rng, int lo, int hi) { return tb::rand_int(rng, lo, hi); }

  uint32_t add_report(int delay, uint32_t num, uint32_t kind, bool ok, uint32_t format, uint32_t end, uint32_t field,
                      bool keep_num = false) {
    Report r;
    r.at = delay;
    r.fields.fb_valid = true;
    r.fields.fb_rx_num = !keep_num && tb::chance(rng, 0.08) ? tb::rand_int(rng, 0, 15) : num;
    r.fields.fb_kind = kind;
    r.fields.fb_ok = ok;
    r.fields.fb_format = format;
    r.fields.fb_bw = tb::rand_int(rng, 0, 3);
    r.fields.fb_bss_color = tb::chance(rng, 0.5) ? cfg.bss_color : tb::rand_int(rng, 0, 63);
    r.fields.fb_ppdu_end = end & kTsMask;
    r.fields.fb_field_end = field & kTsMask;
    reports.push_back(r);
    return r.fields.fb_rx_num;
  }

  // Demodulator script for one reception.
  void plan(const FsmOut &o) {
    const uint32_t num = o.rx_lock_num;
    const uint32_t t0 = o.rx_lock_ts;
    const int d1 = tb::rand_int(rng, 20, 3000);
    const bool ok1 = tb::chance(rng, 0.9);
    const int length = tb::chance(rng, 0.1) ? tb::rand_int(rng, -200, d1) : tb::rand_int(rng, d1 + 100, d1 + 12000);
    const uint32_t end = t0 + length;
    if (o.rx_lock_kind) {
      const int sfd_at = tb::rand_int(rng, 20, 800);
      add_report(sfd_at, num, kSfd, ok1, kDsss, 0, 0);
      add_report(sfd_at + tb::rand_int(rng, 10, 800), num, kHdr, tb::chance(rng, 0.9), kDsss, end + 2000, 0);
      return;
    }
    const uint32_t format = tb::rand_int(rng, 0, 6);
    if (format == kHtGf) {
      add_report(d1, num, kHtSig, ok1, kHtGf, end, t0 + d1);
      return;
    }
    add_report(d1, num, kLsig, ok1, format, end, t0 + d1);
    const int d2 = d1 + tb::rand_int(rng, 10, 2500);
    const bool ok2 = tb::chance(rng, 0.9);
    const uint32_t field = t0 + d2 - tb::rand_int(rng, 1216, 2600);
    switch (format) {
      case kHtMf:
        add_report(d2, num, kHtSig, ok2, kHtMf, end, field);
        break;
      case kVht:
        add_report(d2, num, kVhtSigA, ok2, kVht, end, field);
        break;
      case kHeSu:
      case kHeErSu:
        add_report(d2, num, kHeSigA, ok2, format, end, field);
        break;
      case kHeMu: {
        // SIG-B carries the number its SIG-A had, so it never relocks without a stored bandwidth (open question).
        const uint32_t sent = add_report(d2, num, kHeSigA, ok2, format, end, field);
        add_report(d2 + tb::rand_int(rng, 10, 1500), sent, kHeSigB, tb::chance(rng, 0.9), format, end, field + 600, true);
        break;
      }
      default:
        break;
    }
  }

  FsmIn next(uint64_t cycle, const FsmOut &o, bool end_stored) {
    FsmIn in;

    // react to the outputs of this cycle's registers
    if (o.cmd_init || o.cmd_coarse) {
      step = o.cmd_init ? 0 : (step < 3 ? step + 1 : 3);
      done_in = tb::rand_int(rng, 2, 80);
      refilling = true;
      settled = false;
      settled_in = -1;
    }
    if (o.cmd_fine) {
      settled = false;
      done_in = tb::chance(rng, 0.6) ? tb::rand_int(rng, 4, 80) : -1;
      refilling = done_in >= 0;
      settled_in = tb::chance(rng, 0.9) ? tb::rand_int(rng, 20, 900) : -1;
    }
    if (o.cmd_relock) {
      relock_in = tb::rand_int(rng, 3, 400);
      relock_late = tb::chance(rng, 0.3);
    }
    if (o.rx_lock) plan(o);

    in.cfg = cfg;
    in.ts_now = ts;
    ts = (ts + 1) & kTsMask;

    // enable and commit
    in.enable = true;
    if (enable_off > 0) {
      --enable_off;
      in.enable = false;
    } else if (tb::chance(rng, 1.0 / 25000)) {
      enable_off = tb::rand_int(rng, 1, 40);
    }
    if (!commit && tb::chance(rng, 1.0 / 12000)) {
      commit = true;
      pending_cfg = random_config(rng);
    }
    in.commit_pending = commit;
    in.streams_idle = tb::chance(rng, 0.9);
    in.evq_room = tb::chance(rng, 0.7);

    // events
    auto episode = [&](int &left, double p, int lo, int hi) {
      if (left > 0) {
        --left;
        return true;
      }
      if (tb::chance(rng, p)) left = tb::rand_int(rng, lo, hi);
      return false;
    };
    in.evt_sat = episode(sat_left, 1.0 / 1500, 1, 60);
    in.evt_detect = episode(det_left, 1.0 / 900, 2, 300);
    in.evt_rise = episode(rise_left, 1.0 / 1500, 2, 100);
    in.evt_loss = episode(loss_left, 1.0 / 5000, 1, tb::chance(rng, 0.5) ? 40 : 3000);
    // Neighbour blocks start more often in the gain phase, where the lock rules read them.
    const bool gain_phase = o.state == kFine || o.state == kClassify;
    in.evt_nbr_block = episode(nbr_left, gain_phase ? 1.0 / 300 : 1.0 / 2000, 1, 200);
    in.evt_nbr_quiet = !in.evt_nbr_block || nbr_left < 100;
    // neighbour levels two cycles after an update, from their own generator, and noise between them
    static std::mt19937_64 level_rng(0x6c76656cull);
    in.evt_nbr_take = cycle % 16 == 11 && tb::chance(level_rng, update_clean ? 0.7 : 0.05);
    if (!in.evt_nbr_take)
      in.evt_nbr_level = tb::rand_int(level_rng, -2048, 2047);
    else if (tb::chance(level_rng, gain_phase ? 0.006 : 0.002))
      in.evt_nbr_level = tb::clamp12(p20 + cfg.nbr_margin + tb::rand_int(level_rng, -4, tb::chance(level_rng, 0.5) ? 12 : 160));
    else
      in.evt_nbr_level = tb::clamp12(p20 - tb::rand_int(level_rng, 0, 400));
    in.ofd_detect = episode(ofd_left, 1.0 / 900, 1, 600);
    in.dss_detect = episode(dss_left, 1.0 / 1200, 1, 2000);
    in.short_valid = cycle % 16 == 9;
    if (full_gap > 0) --full_gap;
    in.short_full = !refilling && full_gap == 0 && !(full_glitch && tb::chance(rng, 0.005));
    // detect and rise are qualified by a full window in gdf_evt
    if (!in.short_full && !full_glitch) in.evt_detect = in.evt_rise = false;
    // No new phase out of IGNORE while an end is stored, because the notes leave open whether that end still applies.
    if (o.state == kIgnore && end_stored) {
      in.evt_sat = sat_high;
      in.evt_rise = rise_high;
    }
    sat_high = in.evt_sat;
    rise_high = in.evt_rise;
    if (in.short_valid && tb::chance(rng, 0.3)) p20 = tb::clamp12(p20 + tb::rand_int(rng, -30, 30));
    if (tb::chance(rng, 0.0005)) p20 = tb::rand_int(rng, -600, 0);
    in.p20_dbm = p20;

    // gain control
    in.gcl_step = step;
    in.gcl_settle_busy = done_in > 0;
    if (done_in >= 0 && done_in-- == 0) {
      in.gcl_settle_done = true;
      refilling = false;
      full_gap = tb::rand_int(rng, 1, 300);
    }
    // The clip mask keeps saturation low through a settle and its end cycle.
    if (done_in >= 0 || in.gcl_settle_done) in.evt_sat = false;
    if (settled_in >= 0 && settled_in-- == 0) settled = true;
    in.gcl_settled = settled;
    if (in.short_valid) update_clean = in.short_full && !in.gcl_settle_busy;
    if (relock_in >= 0 && relock_in-- == 0) {
      in.gcl_relock_done = true;
      in.gcl_relock_late = relock_late;
    }

    // demodulator
    for (auto &r : reports) --r.at;
    if (!reports.empty() && reports.front().at <= 0) {
      const FsmIn &f = reports.front().fields;
      in.fb_valid = true;
      in.fb_rx_num = f.fb_rx_num;
      in.fb_kind = f.fb_kind;
      in.fb_ok = f.fb_ok;
      in.fb_format = f.fb_format;
      in.fb_bw = f.fb_bw;
      in.fb_bss_color = f.fb_bss_color;
      in.fb_ppdu_end = f.fb_ppdu_end;
      in.fb_field_end = f.fb_field_end;
      reports.pop_front();
    } else if (tb::chance(rng, stray_fail ? 1.0 / 800 : 1.0 / 4000)) {
      // stray report of a kind the state cannot take
      in.fb_valid = true;
      in.fb_rx_num = tb::chance(rng, 0.5) ? o.rx_num : tb::rand_int(rng, 0, 15);
      const bool dsss_state = o.state == kDsssSfd || o.state == kDsssHdr || (o.state == kRxHold && o.rx_lock_kind);
      const bool ofdm_state = o.state == kOfdmSig || o.state == kRxHold;
      in.fb_kind = dsss_state ? kLsig : ofdm_state ? tb::rand_int(rng, kSfd, kHdr) : tb::rand_int(rng, 0, 6);
      in.fb_ok = stray_fail ? tb::chance(rng, 0.5) : true;
      in.fb_format = tb::rand_int(rng, 0, 7);
      in.fb_ppdu_end = ts + tb::rand_int(rng, 0, 5000);
    }
    return in;
  }

  void restart() {
    step = 0;
    done_in = settled_in = relock_in = -1;
    settled = refilling = false;
    reports.clear();
    ts = 0;
  }

  void after_swap(bool swapped) {
    if (swapped) {
      cfg = pending_cfg;
      commit = false;
    }
  }
};

int run_random(const std::string &name, uint64_t seed, int cycles, bool stray_fail) {
  tb::Result result(name);
  std::printf("seed %llu\n", static_cast<unsigned long long>(seed));
  std::mt19937_64 rng(seed);
  Bench bench;
  bench.reset();
  Env env(rng, 0xFFFFFF - 60000);
  env.cfg = random_config(rng);
  env.stray_fail = stray_fail;
  env.full_glitch = stray_fail;
  std::array<uint64_t, 16> counts{};
  std::array<uint64_t, 8> reasons{};
  std::array<uint64_t, 12> states{};
  uint64_t swaps = 0, locks = 0;
  uint64_t nbr_ignores = 0, nbr_over_detect = 0, level_ignores = 0;
  uint64_t defers = 0, late = 0;

  FsmIn probe;
  for (int i = 0; i < cycles; ++i) {
    if (bench.cycle > kWatchdog) {
      result.error(bench.cycle, "cycle watchdog");
      return result.finish();
    }
    if (i == cycles / 2) {
      bench.reset();
      env.restart();
    }
    probe.cfg = env.cfg;
    const FsmOut before = bench.model.out(probe);
    FsmIn in = env.next(bench.cycle, before, bench.model.end_stored());
    const FsmOut now = bench.model.out(in);
    const bool nbr_case = in.enable && !now.swap && in.evt_nbr_block && in.gcl_settled &&
                          (now.state == kFine || now.state == kClassify);
    bench.cycle_step(in, result);
    const FsmOut after = bench.model.out(in);
    if (nbr_case && after.state == kIgnore) {
      ++nbr_ignores;
      if (in.ofd_detect || in.dss_detect) ++nbr_over_detect;
    }
    // an OFDM lock decision without a block that the neighbour level sends to IGNORE
    const bool level_case = in.enable && !now.swap && !in.evt_nbr_block && in.gcl_settled && in.ofd_detect &&
                            !now.cmd_fine && (now.state == kFine || now.state == kClassify);
    if (level_case && after.state == kIgnore && !after.lock_late_inc && !((after.cnt_inc >> kCntWatchdog) & 1))
      ++level_ignores;
    env.after_swap(now.swap);
    if (now.swap) ++swaps;
    if (now.rx_lock) ++locks;
    if (now.lock_defer_inc) ++defers;
    if (now.lock_late_inc) ++late;
    if (now.rx_end) ++reasons[now.rx_end_reason & 7];
    ++states[now.state < 12 ? now.state : 0];
    for (int b = 0; b < 16; ++b)
      if ((now.cnt_inc >> b) & 1) ++counts[b];
    if (result.errors() > 40) break;
  }

  std::printf("locks %llu swaps %llu\nrx_end reasons:", (unsigned long long)locks, (unsigned long long)swaps);
  for (int r = 0; r < 6; ++r) std::printf(" %llu", (unsigned long long)reasons[r]);
  std::printf("\ncounter pulses:");
  for (int b = 0; b < 16; ++b) std::printf(" %llu", (unsigned long long)counts[b]);
  std::printf("\nstate cycles:");
  for (int s = 0; s < 12; ++s) std::printf(" %llu", (unsigned long long)states[s]);
  std::printf("\nneighbour blocks to IGNORE %llu, with a detector high %llu\n", (unsigned long long)nbr_ignores,
              (unsigned long long)nbr_over_detect);
  std::printf("neighbour levels to IGNORE %llu\n", (unsigned long long)level_ignores);
  std::printf("lock deferrals %llu\n", (unsigned long long)defers);
  std::printf("OFDM detections past the lock deadline %llu\n", (unsigned long long)late);
  result.require(locks >= 20, "fewer than 20 locks");
  result.require(defers >= 5, "fewer than 5 lock deferrals");
  result.require(nbr_ignores >= 10, "fewer than 10 neighbour blocks in the lock rules");
  result.require(nbr_over_detect >= 5, "fewer than 5 neighbour blocks over a detector");
  result.require(level_ignores >= 1, "no lock decision refused on the neighbour level");
  result.require(counts[kCntRxStart] >= 10, "fewer than 10 rx_start");
  result.require(counts[kCntStale] >= 10, "fewer than 10 stale reports");
  result.require(reasons[kEnd] >= 1, "no normal end");
  return result.finish();
}

// FINE in count mode entered with the short window still refilling.
int run_count_full(const std::string &name) {
  tb::Result result(name);
  Bench bench;
  bench.reset();
  FsmIn base;
  base.cfg.flush = 0;
  base.cfg.wdog = 100000;
  base.enable = true;
  base.p20_dbm = -300;
  uint32_t ts = 0;
  int done_in = -1;
  for (int i = 0; i < 1200; ++i) {
    FsmIn in = base;
    in.ts_now = ts++;
    in.short_valid = i % 16 == 4;
    const FsmOut o = bench.model.out(in);
    if (o.cmd_init) done_in = 30;
    if (done_in >= 0 && done_in-- == 0) in.gcl_settle_done = true;
    in.short_full = i >= 800;
    in.evt_detect = i == 200;
    bench.cycle_step(in, result);
  }
  return result.finish();
}

// A report of a kind the reception cannot take, with ok = 0, in OFDM_SIG and RX_HOLD.
int run_stray_fail(const std::string &name) {
  tb::Result result(name);
  Bench bench;
  bench.reset();
  FsmIn base;
  base.cfg.flush = 0;
  base.enable = true;
  base.p20_dbm = -300;
  base.short_full = true;
  uint32_t ts = 0;
  int starts = 0;
  for (int format : {int(kLegacy), int(kVht)}) {
    int done_in = -1, settled_in = -1, report = 0;
    bool settled = false;
    for (int i = 0; i < 3000; ++i) {
      FsmIn in = base;
      in.ts_now = ts++;
      in.short_valid = i % 16 == 4;
      const FsmOut o = bench.model.out(in);
      if (o.cmd_init) done_in = 30;
      if (o.cmd_fine) settled_in = 100;
      if (done_in >= 0 && done_in-- == 0) in.gcl_settle_done = true;
      if (settled_in >= 0 && settled_in-- == 0) settled = true;
      in.gcl_settled = settled;
      in.evt_detect = i == 200;
      in.ofd_detect = i > 300 && i < 2000;
      if (o.state == kOfdmSig && report == 0) report = i + 100;
      if (i == report) {
        in.fb_valid = true;
        in.fb_rx_num = o.rx_num;
        in.fb_kind = kLsig;
        in.fb_ok = true;
        in.fb_format = format;
        in.fb_ppdu_end = ts + 20000;
        in.fb_field_end = ts;
      }
      if (report != 0 && i == report + 200) {
        in.fb_valid = true;
        in.fb_rx_num = o.rx_num;
        in.fb_kind = kHdr;
        in.fb_ok = false;
        in.fb_format = kDsss;
      }
      in.enable = i < 2900;
      bench.cycle_step(in, result);
      if (bench.model.out(in).rx_start) ++starts;
    }
    std::printf("format %d: %d mismatches so far\n", format, result.errors());
  }
  result.require(starts == 2, "the script did not reach rx_start twice");
  return result.finish();
}

// Neighbour block in the lock rules: over an OFDM and a DSSS detect, in CLASSIFY, after a saturating
// start through COARSE, and a clean lock as control.
int run_nbr_block(const std::string &name) {
  tb::Result result(name);
  Bench bench;
  bench.reset();
  FsmIn base;
  base.cfg.flush = 0;
  base.cfg.band = 0;
  base.cfg.dsss_en = true;
  base.cfg.wdog = 100000;
  base.cfg.ign_max = 300;
  base.cfg.sig_to = 500;
  base.enable = true;
  base.p20_dbm = -300;
  base.short_full = true;
  uint32_t ts = 0;

  struct Case {
    const char *what;
    bool sat, ofd, dss, nbr, lock;
  };
  const Case cases[] = {
      {"nbr over ofd_detect", false, true, false, true, false},
      {"nbr over dss_detect", false, false, true, true, false},
      {"nbr in CLASSIFY", false, false, false, true, false},
      {"nbr after COARSE", true, true, false, true, false},
      {"no nbr, ofd_detect", false, true, false, false, true},
  };
  for (const Case &c : cases) {
    int done_in = -1, settled_in = -1, step = 0;
    bool settled = false, reached = false, locked = false;
    uint32_t counts = 0;
    for (int i = 0; i < 2000; ++i) {
      FsmIn in = base;
      in.ts_now = ts++;
      in.short_valid = i % 16 == 4;
      const FsmOut o = bench.model.out(in);
      if (o.cmd_init || o.cmd_coarse) {
        step = o.cmd_init ? 0 : step + 1;
        done_in = 30;
        settled = false;
      }
      if (o.cmd_fine) {
        done_in = 10;
        settled_in = 100;
        settled = false;
      }
      if (done_in >= 0 && done_in-- == 0) in.gcl_settle_done = true;
      if (settled_in >= 0 && settled_in-- == 0) settled = true;
      in.gcl_settled = settled;
      in.gcl_step = step;
      const bool gain = o.state == kCoarse || o.state == kFine || o.state == kClassify;
      in.evt_sat = c.sat && i >= 200 && i < 210 && o.state == kListen;
      in.evt_detect = !c.sat && i == 200;
      in.ofd_detect = c.ofd && gain && i > 300;
      in.dss_detect = c.dss && gain && i > 300;
      // in CLASSIFY the block comes after the first settled decision
      in.evt_nbr_block = c.nbr && i > 210 && (o.state != kFine || c.ofd || c.dss);
      in.enable = i < 1950;
      const bool decide = (o.state == kFine || o.state == kClassify) && settled && !o.cmd_fine && in.evt_nbr_block;
      bench.cycle_step(in, result);
      const FsmOut next = bench.model.out(in);
      if (decide && next.state == kIgnore && !next.rx_lock) reached = true;
      if (next.rx_lock) locked = true;
      counts |= next.cnt_inc;
    }
    result.require(c.lock ? locked : (reached && !locked), std::string(c.what) + ": path not taken");
    if (!c.lock) result.require(counts == 0, std::string(c.what) + ": counter pulse");
    std::printf("%s: %d mismatches so far\n", c.what, result.errors());
  }
  return result.finish();
}

// Neighbour level against the packet reference at the lock decision: the level of an update before or
// after the start, at and one above the margin, without its take flag, cleared by a restart at coarse
// step 1, and against a reference that rises after the level was taken.
int run_nbr_level(const std::string &name) {
  tb::Result result(name);
  Bench bench;
  bench.reset();
  FsmIn base;
  base.cfg.flush = 0;
  base.cfg.wdog = 100000;
  base.cfg.ign_max = 300;
  base.cfg.sig_to = 400;
  base.cfg.nbr_margin = 64;
  base.enable = true;
  base.short_full = true;
  const int kPrimary = -300;
  uint32_t ts = 0;

  struct Case {
    const char *what;
    int start;  // cycle of the detect, updates fall on cycles 4 mod 16
    int restart;  // cycle of a saturation in FINE at coarse step 0, or -1
    uint32_t update;  // update after the latest start whose level is sent, 0 for the last one not after it
    int over;  // level above the primary reading less the margin
    bool take;
    int raise;  // primary step after the level, toward the lock decision
    bool lock;
  };
  const Case cases[] = {
      {"update before the start", 213, -1, 0, 1, true, 0, true},
      {"update in the start cycle", 212, -1, 0, 1, true, 0, true},
      {"first update after the start", 213, -1, 1, 1, true, 0, false},
      {"first update after a start on an update", 212, -1, 1, 1, true, 0, false},
      {"late update at the margin", 200, -1, 40, 0, true, 0, true},
      {"late update over the margin", 200, -1, 40, 1, true, 0, false},
      {"level without its take flag", 200, -1, 5, 200, false, 0, true},
      {"level before a restart", 200, 300, 0, 1, true, 0, true},
      {"level after a restart", 200, 300, 1, 1, true, 0, false},
      {"reference rising past the level", 200, -1, 3, 1, true, 1, true},
      {"reference rising short of the level", 200, -1, 3, 10, true, 8, false},
  };
  for (const Case &c : cases) {
    bench.reset();
    ts = 0;
    int done_in = -1, fine_at = -1, pulse_at = -1, step = 0;
    bool reached = false, locked = false;
    uint32_t counts = 0;
    const int first = c.restart >= 0 ? c.restart : c.start;
    if (c.update == 0) {
      for (int u = first; pulse_at < 0; --u)
        if (u % 16 == 4) pulse_at = u + 2;
    } else {
      for (int u = first + 1, k = 0; pulse_at < 0; ++u)
        if (u % 16 == 4 && ++k == static_cast<int>(c.update)) pulse_at = u + 2;
    }
    const int decide_from = std::max(pulse_at + 20, first + 400);
    for (int i = 0; i < decide_from + 600; ++i) {
      FsmIn in = base;
      in.ts_now = ts++;
      in.short_valid = i % 16 == 4;
      in.p20_dbm = kPrimary + (i > pulse_at ? c.raise : 0);
      const FsmOut o = bench.model.out(in);
      if (o.cmd_init || o.cmd_coarse) {
        step = o.cmd_init ? 0 : step + 1;
        done_in = 30;
      }
      if (o.cmd_fine) {
        done_in = 10;
        fine_at = i;
      }
      if (done_in >= 0 && done_in-- == 0) in.gcl_settle_done = true;
      in.gcl_settle_busy = done_in >= 0;
      in.gcl_settled = fine_at >= 0 && i >= fine_at + 40 && i >= decide_from;
      in.gcl_step = step;
      const bool gain = o.state == kCoarse || o.state == kFine || o.state == kClassify;
      in.evt_detect = i == c.start;
      in.evt_sat = i == c.restart;
      in.ofd_detect = gain && i >= decide_from;
      in.evt_nbr_take = i == pulse_at && c.take;
      in.evt_nbr_level = i == pulse_at ? kPrimary + base.cfg.nbr_margin + c.over : -2048;
      in.enable = i < decide_from + 550;
      const bool decide = gain && in.gcl_settled && !o.cmd_fine;
      bench.cycle_step(in, result);
      const FsmOut next = bench.model.out(in);
      if (decide && next.state == kIgnore && !next.rx_lock) reached = true;
      if (next.rx_lock) locked = true;
      if (i > c.start) counts |= next.cnt_inc;
    }
    result.require(c.lock ? locked : (reached && !locked),
                   std::string(c.what) + ": expected " + (c.lock ? "a lock" : "IGNORE"));
    if (!c.lock) result.require((counts & ~(1u << kCntStale)) == 0, std::string(c.what) + ": counter pulse");
    std::printf("%s: %s, %d mismatches so far\n", c.what, locked ? "lock" : reached ? "IGNORE" : "neither",
                result.errors());
  }
  return result.finish();
}

// A RIFS match takes the fine gain at once: cmd_fine comes with the RIFS count, whatever FINE_WAIT.
int run_rifs_fine(const std::string &name) {
  tb::Result result(name);
  Bench bench;
  bench.reset();
  FsmIn base;
  base.cfg.flush = 0;
  base.cfg.wdog = 100000;
  base.cfg.rifs_en = true;
  base.cfg.rifs_wait = 100;
  base.cfg.rifs_range = 40;
  base.enable = true;
  base.p20_dbm = -300;
  base.short_full = true;
  uint32_t ts = 0;

  for (uint32_t win : {4u, 16u, 32u}) {
    for (uint32_t wait : {0u, 16u, 31u}) {
      bench.reset();
      ts = 0;
      int done_in = -1, fine_at = -1, report = -1;
      int matches = 0, prompt = 0, locks = 0;
      for (int i = 0; i < 4000; ++i) {
        FsmIn in = base;
        in.cfg.fine_wait = wait;
        in.short_win = win;
        in.ts_now = ts++;
        in.short_valid = i % 16 == 4;
        const FsmOut o = bench.model.out(in);
        if (o.cmd_init || o.cmd_coarse) done_in = 30;
        if (o.cmd_fine) {
          done_in = 10;
          fine_at = i;
        }
        if (o.rx_lock) {
          ++locks;
          report = i + 60;
          fine_at = -1;
        }
        if ((o.cnt_inc >> kCntRifs) & 1) {
          ++matches;
          if (o.cmd_fine) ++prompt;
        }
        if (done_in >= 0 && done_in-- == 0) in.gcl_settle_done = true;
        in.gcl_settle_busy = done_in >= 0;
        in.gcl_settled = fine_at >= 0 && i >= fine_at + 60;
        const bool gain = o.state == kFine || o.state == kClassify;
        in.evt_detect = i == 200;
        in.ofd_detect = gain && in.gcl_settled;
        if (i == report && locks == 1) {
          in.fb_valid = true;
          in.fb_rx_num = o.rx_num;
          in.fb_kind = kLsig;
          in.fb_ok = true;
          in.fb_format = kLegacy;
          in.fb_ppdu_end = (in.ts_now + 200) & kTsMask;
          in.fb_field_end = in.ts_now;
        }
        in.enable = i < 3950;
        bench.cycle_step(in, result);
      }
      const std::string what = "W " + std::to_string(win) + " FINE_WAIT " + std::to_string(wait);
      result.require(matches == 1 && prompt == 1, what + ": no RIFS match with its fine write");
      result.require(locks == 2, what + ": the second packet did not lock");
      std::printf("%s: matches %d, with cmd_fine %d, locks %d, %d mismatches so far\n", what.c_str(), matches, prompt,
                  locks, result.errors());
    }
  }
  return result.finish();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  const std::string mode = argc > 1 ? argv[1] : "random";
  const uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  if (mode == "random") return run_random("ctlm_fsm_random_" + std::to_string(seed), seed, 400000, false);
  if (mode == "stray") return run_random("ctlm_fsm_stray_" + std::to_string(seed), seed, 400000, true);
  if (mode == "stray_fail") return run_stray_fail("ctlm_fsm_stray_fail");
  if (mode == "nbr_block") return run_nbr_block("ctlm_fsm_nbr_block");
  if (mode == "nbr_level") return run_nbr_level("ctlm_fsm_nbr_level");
  if (mode == "rifs_fine") return run_rifs_fine("ctlm_fsm_rifs_fine");
  if (mode == "count_full") return run_count_full("ctlm_fsm_count_full");
  std::printf("FAIL ctlm_fsm: unknown mode %s\n", mode.c_str());
  return 2;
}
