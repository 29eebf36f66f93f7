// Directed tests of gdf_fsm with scripted events and a small gain-control stand-in.
#include "Vgdf_fsm.h"
#include "gdf_ctl_model.h"
#include "verilated.h"
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>

static const int DATA_LAT = 1216;
static const long WATCHDOG = 400000;
enum { INIT = 0, SETTLE, LISTEN, COARSE, FINE, CLASSIFY, OFDM_SIG, RX_HOLD, DSSS_SFD, DSSS_HDR, RIFS, IGNORE };
enum { R_END = 0, R_LOSS, R_OBSS, R_SIG, R_TIMEOUT, R_DISABLE };
enum { K_LSIG = 0, K_HTSIG, K_VHTSIGA, K_HESIGA, K_HESIGB, K_SFD, K_HDR };
enum { F_LEG = 0, F_HTMF, F_HTGF, F_VHT, F_HESU, F_HEER, F_HEMU, F_DSSS };
enum { C_LEGACY = 0, C_HT, C_VHT, C_HE, C_DSSS, C_DSSS5G, C_WDOG, C_SIGFAIL, C_TIMEOUT, C_OBSS, C_STALE, C_LATE, C_STEP3, C_RXSTART, C_RXABORT, C_RIFS };

struct Fsm {
  Vgdf_fsm *m;
  std::string test;
  long cycle = 0;
  uint32_t ts = 0;
  int errors = 0;
  // gain control stand-in
  int step = 0, settle_timer = -1, settled_timer = -1;
  bool auto_settled = true;
  bool auto_short = true;
  // observed
  int n_lock = 0, n_close = 0, n_start = 0, n_end = 0, n_swap = 0, n_fine = 0, n_coarse = 0, n_init = 0, n_restart = 0, n_relock = 0;
  int cnt[16] = {0};
  int last_reason = -1, last_abort = -1;
  uint32_t last_close_ts = 0, last_lock_ts = 0, lock_cycle_ts = 0, start_ts = 0, end_ts = 0;
  uint32_t relock_stf = 0, relock_ltf = 0;
  int relock_bw = -1;
  explicit Fsm(const std::string &name) : test(name) {
    m = new Vgdf_fsm;
    m->clk = 0;
    m->rst_n = 0;
    m->enable = 0;
    m->cfg_band = 1;
    m->cfg_bw = 0;
    m->cfg_dsss_en = 1;
    m->cfg_rifs_en = 0;
    m->cfg_color_en = 1;
    m->cfg_obss_en = 1;
    m->cfg_bss_color = 5;
    m->cfg_wdog = 7680;
    m->cfg_sig_to = 10240;
    m->cfg_sfd_to = 51200;
    m->cfg_hdr_to = 20480;
    m->cfg_ign_max = 1760000;
    m->cfg_rifs_range = 40;
    m->cfg_rifs_wait = 640;
    m->cfg_flush = 100;
    m->cfg_decode_max = 1280;
    m->cfg_loss_hold = 1280;
    m->cfg_obss_thresh = (uint16_t)(-328) & 0xFFF;
    m->cfg_lock_deadline = 2047;
    m->cfg_ign_drop = 80;
    m->cfg_cap_margin = 24;
    m->cfg_fine_wait = 16;
    m->cfg_rifs_win = 28;
    m->cfg_nbr_margin = 64;
    m->evt_nbr_level = 0x800;
    m->short_win = 16;
    m->streams_idle = 1;
    m->evq_room = 1;
    m->p20_dbm = (uint16_t)(-200) & 0xFFF;
    m->eval();
    tick();
    tick();
    m->rst_n = 1;
    m->eval();
  }
  ~Fsm() {
    m->final();
    delete m;
  }
  void check(bool ok, const char *what, long a = 0, long b = 0) {
    if (!ok) {
      if (errors < 10) printf("  mismatch at cycle %ld state %d: %s (got %ld expected %ld)\n", cycle, m->state, what, a, b);
      errors++;
    }
  }
  void tick() {
    m->ts_now = ts & 0xFFFFFF;
    if (auto_short) m->short_valid = (ts % 16) == 5;
    m->eval();
    if (m->swap) n_swap++;
    // stand-in for gdf_gcl, answering the commands of this cycle
    m->gcl_settle_done = 0;
    if (settle_timer == 0) m->gcl_settle_done = 1;
    if (settle_timer >= 0) settle_timer--;
    if (settled_timer == 0 && auto_settled) m->gcl_settled = 1;
    if (settled_timer >= 0) settled_timer--;
    bool init = m->cmd_init, coarse = m->cmd_coarse, fine = m->cmd_fine;
    m->clk = 1;
    m->eval();
    m->clk = 0;
    cycle++;
    ts++;
    if (init) {
      n_init++;
      step = 0;
      settle_timer = 10;
      m->gcl_settled = 0;
    }
    if (coarse) {
      n_coarse++;
      if (step < 3) step++;
      settle_timer = 10;
      m->gcl_settled = 0;
    }
    if (fine) {
      n_fine++;
      m->gcl_settled = 0;
      settled_timer = 60;
    }
    m->gcl_step = step;
    m->fb_valid = 0;
    m->ts_now = ts & 0xFFFFFF;
    m->eval();
    // registered outputs of the new cycle
    if (m->rx_lock) {
      n_lock++;
      last_lock_ts = m->rx_lock_ts;
      lock_cycle_ts = ts & 0xFFFFFF;
    }
    if (m->rx_close) {
      n_close++;
      last_close_ts = m->rx_close_ts;
      last_abort = m->rx_close_abort;
    }
    if (m->rx_start) {
      n_start++;
      start_ts = ts;
    }
    if (m->rx_end) {
      n_end++;
      last_reason = m->rx_end_reason;
      end_ts = ts;
    }
    if (m->corr_restart) n_restart++;
    if (m->cmd_relock) {
      n_relock++;
      relock_bw = m->cmd_relock_bw;
      relock_stf = m->cmd_stf_ts;
      relock_ltf = m->cmd_ltf_ts;
    }
    for (int j = 0; j < 16; j++)
      if ((m->cnt_inc >> j) & 1) cnt[j]++;
    if (cycle > WATCHDOG) {
      printf("FAIL %s: cycle watchdog\n", test.c_str());
      exit(1);
    }
  }
  void run(long n) {
    for (long i = 0; i < n; i++) tick();
  }
  bool until_state(int s, long max) {
    for (long i = 0; i < max; i++) {
      if (m->state == s) return true;
      tick();
    }
    check(m->state == s, "state reached", m->state, s);
    return m->state == s;
  }
  void report(int kind, int ok, int fmt, uint32_t ppdu_end = 0, uint32_t field_end = 0, int bw = 0, int color = 5, int num = -1) {
    m->fb_valid = 1;
    m->fb_kind = kind;
    m->fb_ok = ok;
    m->fb_format = fmt;
    m->fb_bw = bw;
    m->fb_bss_color = color;
    m->fb_ppdu_end = ppdu_end & 0xFFFFFF;
    m->fb_field_end = field_end & 0xFFFFFF;
    m->fb_rx_num = num < 0 ? m->rx_num : num;
    tick();
  }
  // enable and reach LISTEN
  void listen() {
    m->enable = 1;
    until_state(LISTEN, 2000);
  }
  // one cycle of absolute detect
  void detect_pulse() {
    m->evt_detect = 1;
    tick();
    m->evt_detect = 0;
  }
  // detect and lock, returning in the first OFDM_SIG or DSSS_SFD cycle
  void lock(bool dsss = false) {
    m->short_full = 1;
    detect_pulse();
    check(m->state == FINE, "detect to FINE", m->state, FINE);
    int fines = n_fine;
    for (int i = 0; i < 600 && n_fine == fines; i++) tick();
    check(n_fine == fines + 1, "cmd_fine issued");
    if (dsss) m->dss_detect = 1;
    else m->ofd_detect = 1;
    for (int i = 0; i < 200 && !m->rx_lock; i++) tick();
    check(m->rx_lock == 1, "rx_lock");
    check(m->rx_lock_ts == (ts & 0xFFFFFF), "lock ts", m->rx_lock_ts, ts & 0xFFFFFF);
    check(m->rx_lock_kind == (dsss ? 1 : 0), "lock kind");
    check(m->pd_busy == 1, "pd busy at lock");
    m->ofd_detect = 0;
    m->dss_detect = 0;
  }
  int finish() {
    check(n_end <= n_start, "rx_end without rx_start", n_end, n_start);
    if (errors) {
      printf("FAIL %s: %d mismatches\n", test.c_str(), errors);
      return 1;
    }
    printf("PASS %s\n", test.c_str());
    return 0;
  }
};

// RIFS enabled, a legacy packet at -50 dBm locked and run to its reported end
static void legacy_to_rifs(Fsm &f) {
  f.m->cfg_rifs_en = 1;
  f.listen();
  f.m->p20_dbm = (uint16_t)(-200) & 0xFFF;
  f.lock();
  f.run(1000);
  uint32_t end = f.ts + 3000;
  f.report(K_LSIG, 1, F_LEG, end);
  while (f.ts < end + 1) f.tick();
}

// legacy packet to its reported end
static int t_legacy() {
  Fsm f("fsm_legacy");
  f.m->enable = 1;
  f.tick();
  f.check(f.m->state == SETTLE && f.m->cmd_init == 1, "INIT issues cmd_init in SETTLE");
  f.until_state(LISTEN, 2000);
  f.check(f.m->corr_restart == 1, "corr_restart on LISTEN entry");
  f.check(f.ts >= 100, "flush respected", f.ts, 100);
  f.lock();
  f.check(f.m->state == OFDM_SIG && f.m->cmd_hold == 1, "OFDM_SIG held");
  f.check(f.m->rx_lock_num == 1 && f.m->rx_num == 1, "reception number");
  f.run(3000);
  uint32_t end = f.ts + 2000;
  f.report(K_LSIG, 1, F_LEG, end, f.ts - 10);
  f.check(f.m->rx_start == 1 && f.m->state == RX_HOLD, "rx_start on L-SIG");
  f.check(f.m->rx_open == 1, "rx_open");
  while (f.ts < end + 5) f.tick();
  f.check(f.n_end == 1 && f.end_ts == end, "rx_end at the PPDU end", f.end_ts, end);
  f.check(f.last_reason == R_END, "reason end");
  f.check(f.n_close == 1 && f.last_abort == 0 && f.last_close_ts == end, "normal close at end", f.last_close_ts, end);
  f.check(f.m->state == SETTLE || f.m->state == INIT || f.m->state == LISTEN, "back to INIT");
  f.check(f.m->pd_busy == 0 && f.m->rx_open == 0, "pd and rx_open cleared");
  f.check(f.cnt[C_LEGACY] == 1 && f.cnt[C_RXSTART] == 1 && f.cnt[C_RXABORT] == 0, "counters");
  return f.finish();
}

// HT-MF, VHT, HE-SU and HE-MU relock
static int t_relock(int fmt) {
  const char *names[] = {"", "fsm_relock_htmf", "", "fsm_relock_vht", "fsm_relock_hesu", "", "fsm_relock_hemu"};
  Fsm f(names[fmt]);
  f.listen();
  f.lock();
  f.run(5000);
  uint32_t end = f.ts + 30000;
  f.report(K_LSIG, 1, fmt, end, f.ts - 100);
  f.check(f.m->rx_start == 1 && f.m->state == OFDM_SIG, "rx_start, waiting for the last SIG");
  f.run(2000);
  uint32_t stf = f.ts - 1500;
  if (fmt == F_HTMF) f.report(K_HTSIG, 1, F_HTMF, 0, stf, 1);
  else if (fmt == F_VHT) f.report(K_VHTSIGA, 1, F_VHT, 0, stf, 2);
  else {
    f.report(K_HESIGA, 1, fmt, 0, fmt == F_HEMU ? stf - 3000 : stf, 3, 5);
    if (fmt == F_HEMU) {
      f.check(f.n_relock == 0 && f.m->state == OFDM_SIG, "HE-MU waits for HE-SIG-B");
      f.run(1000);
      f.report(K_HESIGB, 1, F_HEMU, 0, stf, 0);
    }
  }
  f.run(1);
  f.check(f.n_relock == 1, "cmd_relock", f.n_relock, 1);
  int want_bw = fmt == F_HTMF ? 1 : (fmt == F_VHT ? 2 : 3);
  f.check(f.relock_bw == want_bw, "relock bw", f.relock_bw, want_bw);
  f.check(f.relock_stf == (stf & 0xFFFFFF) && f.relock_ltf == ((stf + 1280) & 0xFFFFFF), "relock times");
  f.check(f.m->state == RX_HOLD, "RX_HOLD after relock");
  f.check(f.m->cmd_hold == 1, "hold");
  f.m->gcl_relock_late = 1;
  f.tick();
  f.m->gcl_relock_late = 0;
  f.run(2);
  f.check(f.cnt[C_LATE] == 1, "late relock counted");
  while (f.ts < end + 3) f.tick();
  f.check(f.n_end == 1 && f.last_reason == R_END && f.end_ts == end, "normal end");
  f.check(f.cnt[C_HT] == (fmt == F_HTMF), "HT count");
  f.check(f.cnt[C_VHT] == (fmt == F_VHT), "VHT count");
  f.check(f.cnt[C_HE] == (fmt >= F_HESU), "HE count");
  f.check(f.cnt[C_LEGACY] == 0, "not legacy");
  f.check(f.cnt[C_STALE] == 0, "nothing stale");
  return f.finish();
}

// HT greenfield: rx_start on HT-SIG
static int t_htgf() {
  Fsm f("fsm_htgf");
  f.listen();
  f.lock();
  f.run(4000);
  uint32_t end = f.ts + 5000;
  f.report(K_HTSIG, 1, F_HTGF, end, f.ts - 50, 1);
  f.check(f.m->rx_start == 1 && f.m->state == RX_HOLD, "rx_start on HT-SIG");
  while (f.ts < end + 3) f.tick();
  f.check(f.n_end == 1 && f.end_ts == end && f.n_relock == 0, "end, no relock");
  f.check(f.cnt[C_HT] == 1 && f.cnt[C_RXSTART] == 1, "HT counted");
  return f.finish();
}

// DSSS in 2.4 GHz
static int t_dsss() {
  Fsm f("fsm_dsss_2g4");
  f.m->cfg_band = 0;
  f.listen();
  f.lock(true);
  f.check(f.m->state == DSSS_SFD, "DSSS_SFD");
  f.run(10000);
  f.report(K_SFD, 1, F_DSSS);
  f.check(f.m->state == DSSS_HDR, "DSSS_HDR");
  f.run(5000);
  uint32_t end = f.ts + 20000;
  f.report(K_HDR, 1, F_DSSS, end);
  f.check(f.m->rx_start == 1 && f.m->state == RX_HOLD, "rx_start on header");
  while (f.ts < end + 3) f.tick();
  f.check(f.n_end == 1 && f.last_reason == R_END, "normal end");
  f.check(f.cnt[C_DSSS] == 1, "DSSS counted");
  return f.finish();
}

// DSSS in 5 GHz goes to IGNORE, counted once
static int t_dsss5g() {
  Fsm f("fsm_dsss_5g");
  f.listen();
  f.m->short_full = 1;
  f.detect_pulse();
  f.m->dss_detect = 1;
  f.until_state(IGNORE, 2000);
  f.run(20000);
  f.check(f.m->state == IGNORE, "stays in IGNORE");
  f.check(f.cnt[C_DSSS5G] == 1, "counted once", f.cnt[C_DSSS5G], 1);
  f.check(f.n_lock == 0 && f.m->pd_busy == 0, "no lock");
  f.m->evt_loss = 1;
  f.tick();
  f.m->evt_loss = 0;
  f.check(f.m->state == INIT, "loss leaves IGNORE");
  return f.finish();
}

// L-SIG not found
static int t_sigfail() {
  Fsm f("fsm_sig_fail");
  f.listen();
  f.lock();
  f.run(3000);
  f.report(K_LSIG, 0, F_LEG);
  f.check(f.m->state == IGNORE, "IGNORE");
  f.check(f.n_close == 1 && f.last_abort == 1, "close abort");
  f.check(f.n_start == 0 && f.n_end == 0, "no rx_start or rx_end");
  f.check(f.m->pd_busy == 0, "pd cleared");
  f.check(f.cnt[C_SIGFAIL] == 1, "SIG_FAIL");
  // max duration
  f.m->cfg_ign_max = 500;
  return f.finish();
}

// SIG timeout, SFD timeout, header timeout
static int t_timeouts() {
  Fsm f("fsm_timeouts");
  f.m->cfg_ign_max = 300;
  f.listen();
  f.lock();
  uint32_t lock_ts = f.last_lock_ts;
  f.until_state(IGNORE, 20000);
  f.check(f.ts - 1 == lock_ts + 10240, "SIG timeout from lock", f.ts - 1 - lock_ts, 10240);
  f.check(f.cnt[C_TIMEOUT] == 1 && f.n_close == 1 && f.last_abort == 1 && f.n_end == 0, "SIG timeout close");
  f.until_state(INIT, 400);
  f.m->cfg_band = 0;
  f.until_state(LISTEN, 2000);
  f.lock(true);
  f.until_state(IGNORE, 60000);
  f.check(f.cnt[C_TIMEOUT] == 2, "SFD timeout");
  f.until_state(INIT, 400);
  f.until_state(LISTEN, 2000);
  f.lock(true);
  f.run(100);
  f.report(K_SFD, 1, F_DSSS);
  uint32_t sfd = f.ts;  // first DSSS_HDR cycle
  f.until_state(IGNORE, 30000);
  f.check(f.ts - 1 == sfd + 20480, "header timeout from DSSS_HDR entry", f.ts - 1 - sfd, 20480);
  f.check(f.cnt[C_TIMEOUT] == 3 && f.n_close == 3, "header timeout");

  // HT-MF whose HT-SIG never comes: the open reception ends on TIMEOUT
  f.until_state(INIT, 400);
  f.until_state(LISTEN, 2000);
  f.lock();
  f.run(100);
  f.report(K_LSIG, 1, F_HTMF, f.ts + 30000, f.ts - 100);
  f.check(f.m->rx_start == 1 && f.m->state == OFDM_SIG, "rx_start, waiting for HT-SIG");
  uint32_t lsig = f.ts;
  f.until_state(IGNORE, 20000);
  f.check(f.ts - 1 == lsig + 10240, "HT-SIG timeout from the L-SIG report", f.ts - 1 - lsig, 10240);
  f.check(f.cnt[C_TIMEOUT] == 4 && f.n_end == 1 && f.last_reason == R_TIMEOUT && f.last_abort == 1,
          "HT-SIG timeout ends the reception");
  return f.finish();
}

// watchdog between LISTEN and lock
static int t_watchdog() {
  Fsm f("fsm_watchdog");
  f.auto_settled = false;
  f.listen();
  f.m->short_full = 1;
  uint32_t t0 = f.ts;
  f.detect_pulse();
  f.until_state(IGNORE, 10000);
  f.check(f.ts - 1 - (t0 + 1) == 7680, "watchdog time", f.ts - 1 - (t0 + 1), 7680);
  f.check(f.cnt[C_WDOG] == 1 && f.n_lock == 0, "watchdog counted");
  // a rise at the level of the ignored packet keeps IGNORE
  f.m->evt_rise = 1;
  f.run(40);
  f.check(f.m->state == IGNORE, "rise within the ignored packet leaves IGNORE");
  // the same rise once the power stands 6 dB above the packet captures it
  f.m->p20_dbm = (uint16_t)(-200 + 23) & 0xFFF;
  f.run(40);
  f.check(f.m->state == IGNORE, "rise 5.75 dB above the ignored packet leaves IGNORE");
  f.m->p20_dbm = (uint16_t)(-200 + 24) & 0xFFF;
  f.tick();
  f.check(f.m->state == FINE && f.m->corr_restart == 1, "rise 6 dB above the ignored packet leaves IGNORE to FINE");
  f.m->evt_rise = 0;
  f.m->p20_dbm = (uint16_t)(-200) & 0xFFF;
  return f.finish();
}

// OBSS-PD early termination, then IGNORE to the known end
static int t_obss() {
  Fsm f("fsm_obss");
  f.listen();
  // the power of the lock cycle is compared, not the one at the report
  f.m->p20_dbm = (uint16_t)(-328 - 1) & 0xFFF;
  f.lock();
  f.m->p20_dbm = (uint16_t)(-200) & 0xFFF;
  f.run(4000);
  uint32_t end = f.ts + 9000;
  f.report(K_LSIG, 1, F_HESU, end);
  f.run(2000);
  f.report(K_HESIGA, 1, F_HESU, 0, f.ts, 0, 9);
  f.check(f.m->state == IGNORE && f.n_relock == 0, "IGNORE, no relock");
  f.check(f.n_end == 1 && f.last_reason == R_OBSS, "rx_end OBSS");
  f.check(f.n_close == 1 && f.last_abort == 1, "close abort");
  f.check(f.cnt[C_OBSS] == 1 && f.cnt[C_HE] == 1 && f.cnt[C_RXABORT] == 1, "counts");
  f.check(f.m->pd_busy == 0, "pd cleared");
  f.m->evt_detect = 1;  // absolute detect ignored in IGNORE
  while (f.ts < end - 2) {
    f.tick();
    if (f.m->state != IGNORE) break;
  }
  f.check(f.m->state == IGNORE, "held to end");
  f.run(3);
  f.check(f.m->state == INIT || f.m->state == SETTLE, "leaves at the PPDU end");
  f.m->evt_detect = 0;
  return f.finish();
}

// OBSS-PD not taken when the lock power is at the threshold, whatever the power at the report
static int t_obss_level() {
  Fsm f("fsm_obss_level");
  f.listen();
  f.m->p20_dbm = (uint16_t)(-328) & 0xFFF;
  f.lock();
  f.m->p20_dbm = (uint16_t)(-400) & 0xFFF;
  f.run(4000);
  uint32_t end = f.ts + 9000;
  f.report(K_LSIG, 1, F_HESU, end);
  f.run(2000);
  f.report(K_HESIGA, 1, F_HESU, 0, f.ts, 0, 9);
  f.check(f.m->state == RX_HOLD && f.n_relock == 1, "relock at the threshold");
  f.check(f.cnt[C_OBSS] == 0 && f.cnt[C_HE] == 1, "counts");
  return f.finish();
}

// RIFS: next packet within range goes straight to FINE
static int t_rifs() {
  Fsm f("fsm_rifs");
  legacy_to_rifs(f);
  f.check(f.m->state == RIFS && f.m->cmd_hold == 1, "RIFS held");
  f.m->p20_dbm = (uint16_t)(-200 + 100) & 0xFFF;  // 25 dB away
  f.run(640);
  f.check(f.m->state == RIFS, "waiting");
  f.run(16 * 5);
  f.m->p20_dbm = (uint16_t)(-200 + 38) & 0xFFF;  // within 10 dB
  f.until_state(FINE, 16 * 29 + 40);
  f.check(f.m->cmd_fine == 1, "cmd_fine in the first FINE cycle", f.m->cmd_fine, 1);
  f.check(f.cnt[C_RIFS] == 1, "RIFS counted");
  f.check(f.n_init == 1, "no INIT in between");
  return f.finish();
}

// RIFS match window: a run of SHORT_WIN + 13 updates within RANGE of the stored level whose
// oldest window lies clear of the reported end, 32 x SHORT_WIN + 448 cycles after it. The
// expected decisions are worked from that rule on the updates the bench drives.
struct RifsScript {
  const char *what;
  int win;            // short_win
  int wait;           // cfg_rifs_wait
  int late;           // cycles the reported end lies behind the report, 0 for a report ahead of it
  int tail;           // cycles after the end with the packet's own level
  int gap;            // cycles after the end until the new packet rises
  int ramp;           // q-dB per update of the new packet's rise, 0 for a step
  int level;          // new packet, q-dB relative to the stored level
  int phase = -1;     // reported end mod 16 (updates at 5 mod 16), -1 for any
};

static int rifs_script(Fsm &f, const RifsScript &c) {
  const int stored = -200, noise = -380, range = 40;
  f.m->cfg_rifs_en = 1;
  f.m->cfg_rifs_wait = c.wait;
  f.m->short_win = c.win;
  f.listen();
  f.m->p20_dbm = (uint16_t)stored & 0xFFF;
  f.lock();
  f.run(1000);
  uint32_t end;
  if (c.late) {
    f.run(c.late);
    end = f.ts - c.late;
    f.report(K_LSIG, 1, F_LEG, end);
  } else {
    end = f.ts + 3000;
    if (c.phase >= 0) end += (c.phase - end % 16 + 16) % 16;
    f.report(K_LSIG, 1, F_LEG, end);
  }

  // level the bench drives in the cycle with timestamp ts
  auto level = [&](uint32_t ts) {
    const long after = (long)ts - (long)end;
    if (after < c.tail) return stored;
    if (after < c.gap) return noise;
    if (c.ramp == 0) return stored + c.level;
    const long rise = (after - c.gap) / 16 + 1;
    const long value = noise + rise * c.ramp;
    return (int)std::min<long>(value, stored + c.level);
  };

  // reference of the rule; the stored level has been read on more than 63 updates since the
  // detect, so the run starts saturated
  int run = 63, samples = 0;
  long entry = -1, expect_fine = -1, expect_init = -1;
  int state_seen = -1;
  const int rifs_last = 27;  // cfg_rifs_win 28
  while (f.ts < end + 6000 && state_seen != FINE && state_seen != INIT && state_seen != SETTLE) {
    const uint32_t ts = f.ts;
    f.m->p20_dbm = (uint16_t)level(ts) & 0xFFF;
    const bool update = (ts % 16) == 5;
    const int diff = level(ts) - stored;
    const bool near = (diff < 0 ? -diff : diff) <= range;
    if (entry < 0 && f.m->state == RIFS) entry = ts;
    if (entry >= 0 && update && (long)ts >= entry + c.wait && expect_fine < 0 && expect_init < 0) {
      const bool clean = (long)ts - (long)end >= 32L * c.win + 448;
      if (near && clean && run >= c.win + 12) expect_fine = ts + 1;
      else if (samples >= rifs_last && !near) expect_init = ts + 1;
      if (samples < 31) samples++;
    }
    if (update) run = near ? std::min(run + 1, 63) : 0;
    f.tick();
    if (entry >= 0 && f.m->state != RIFS) state_seen = f.m->state;
  }
  f.check(entry >= 0, c.what);
  if (expect_fine >= 0) {
    f.check(state_seen == FINE && (long)f.ts == expect_fine, c.what, (long)f.ts - (long)end, expect_fine - (long)end);
    f.check(f.m->cmd_fine == 1, "cmd_fine in the first FINE cycle", f.m->cmd_fine, 1);
    f.check(f.cnt[C_RIFS] == 1, "RIFS counted once", f.cnt[C_RIFS], 1);
  } else if (expect_init >= 0) {
    f.check((state_seen == INIT || state_seen == SETTLE) && (long)f.ts == expect_init, c.what,
            (long)f.ts - (long)end, expect_init - (long)end);
    f.check(f.cnt[C_RIFS] == 0, "no RIFS count", f.cnt[C_RIFS], 0);
  } else {
    f.check(false, "RIFS left before the rule decides", (long)f.ts - (long)end, -1);
  }
  printf("  %s: RIFS entry %ld, left %ld cycles after the end to %s\n", c.what, entry - (long)end, (long)f.ts - (long)end,
         state_seen == FINE ? "FINE" : "INIT");
  return f.errors;
}

static int t_rifs_window() {
  const RifsScript scripts[] = {
      {"WAIT 0, the ended PPDU's own level for 400 cycles, then noise", 16, 0, 0, 400, 6000, 0, 0},
      {"a packet 25 dB stronger rising 2 dB an update 700 cycles after the end", 16, 640, 0, 0, 700, 8, 100},
      {"a packet 6 dB stronger 700 cycles after the end", 16, 640, 0, 0, 700, 0, 24},
      {"SHORT_WIN 4, a packet 6 dB weaker 700 cycles after the end", 4, 640, 0, 0, 700, 0, -24},
      {"SHORT_WIN 32, a packet 6 dB stronger 700 cycles after the end", 32, 640, 0, 0, 700, 0, 24},
      {"WAIT 0, the level held through the end", 16, 0, 0, 6000, 6000, 0, 0},
      {"WAIT 0, a report 1500 cycles after the end, the level held", 16, 0, 1500, 6000, 6000, 0, 0},
      {"WAIT 0, the level held, an update 32 x SHORT_WIN + 447 cycles after the end", 16, 0, 0, 6000, 6000, 0, 0, 6},
      {"WAIT 0, the level held, an update 32 x SHORT_WIN + 448 cycles after the end", 16, 0, 0, 6000, 6000, 0, 0, 5},
      {"SHORT_WIN 4, WAIT 0, the level held, an update 32 x SHORT_WIN + 447 cycles after the end", 4, 0, 0, 6000, 6000, 0,
       0, 6},
  };
  int errors = 0;
  for (const RifsScript &c : scripts) {
    Fsm f("fsm_rifs_window");
    errors += rifs_script(f, c);
  }
  if (errors) {
    printf("FAIL fsm_rifs_window: %d mismatches\n", errors);
    return 1;
  }
  printf("PASS fsm_rifs_window\n");
  return 0;
}

// loss in FINE, in OFDM_SIG before rx_start, in RX_HOLD after
static int t_loss() {
  Fsm f("fsm_loss");
  f.listen();
  f.m->short_full = 1;
  f.detect_pulse();
  f.run(20);
  f.m->evt_loss = 1;
  f.tick();
  f.check(f.m->state == INIT, "loss in FINE");
  f.m->evt_loss = 0;
  f.until_state(LISTEN, 2000);
  f.lock();
  uint32_t lock_ts = f.last_lock_ts;
  // a loss from lock + LOSS_HOLD + 4416 on is held off until lock + 20 us + L + DECODE_MAX
  while (f.ts != lock_ts + 1280 + 4416) f.tick();
  f.m->evt_loss = 1;
  uint32_t hold = 6400 + DATA_LAT + 1280;
  f.until_state(INIT, 20000);
  f.check(f.ts - 1 - lock_ts == hold, "loss hold-off before rx_start", f.ts - 1 - lock_ts, hold);
  f.check(f.n_end == 0 && f.n_close == 1 && f.last_abort == 1, "abort without rx_end");
  f.m->evt_loss = 0;
  f.until_state(LISTEN, 2000);
  f.lock();
  f.run(3000);
  f.report(K_LSIG, 1, F_LEG, f.ts + 50000);
  f.run(100);
  f.m->evt_loss = 1;
  f.tick();
  f.m->evt_loss = 0;
  f.check(f.m->state == INIT, "loss in RX_HOLD");
  f.check(f.n_end == 1 && f.last_reason == R_LOSS && f.n_close == 2 && f.last_abort == 1, "rx_end loss");
  return f.finish();
}

// enable low in RX_HOLD
static int t_disable() {
  Fsm f("fsm_disable");
  f.listen();
  f.lock();
  f.run(3000);
  f.report(K_LSIG, 1, F_LEG, f.ts + 50000);
  f.run(100);
  f.m->enable = 0;
  uint32_t d = f.ts;
  f.tick();
  f.check(f.m->state == INIT, "INIT");
  f.check(f.n_end == 1 && f.last_reason == R_DISABLE, "rx_end disable");
  f.check(f.n_close == 1 && f.last_abort == 1 && f.last_close_ts == d, "close at d", f.last_close_ts, d);
  f.check(f.m->pd_busy == 0 && f.m->cmd_hold == 0, "pd cleared");
  int inits = f.n_init;
  f.run(500);
  f.check(f.n_init == inits && f.m->state == INIT, "waits in INIT");
  f.m->enable = 1;
  uint32_t e = f.ts;
  f.until_state(LISTEN, 2000);
  f.check(f.n_init == inits + 1, "step 0 written on enable");
  f.check(f.ts - e >= 100, "flush after enable", f.ts - e, 100);
  return f.finish();
}

// stale reports: wrong number, outside a reception, and on an exit cycle
static int t_stale() {
  Fsm f("fsm_stale");
  f.listen();
  f.report(K_LSIG, 1, F_LEG, f.ts + 100);
  f.check(f.cnt[C_STALE] == 1 && f.n_start == 0, "report outside a reception");
  f.lock();
  f.run(100);
  f.report(K_LSIG, 1, F_LEG, f.ts + 5000, 0, 0, 5, (f.m->rx_num + 15) & 15);
  f.check(f.cnt[C_STALE] == 2 && f.n_start == 0, "wrong number");
  f.run(9000);
  f.m->evt_loss = 1;
  f.report(K_LSIG, 1, F_LEG, f.ts + 5000);
  f.m->evt_loss = 0;
  f.check(f.cnt[C_STALE] == 3 && f.n_start == 0 && f.m->state == INIT, "exit wins over the report");
  return f.finish();
}

// short ACK: the report arrives after the PPDU end
static int t_short_ack() {
  Fsm f("fsm_short_ack");
  f.listen();
  f.lock();
  uint32_t lock_ts = f.last_lock_ts;
  // 24 us ACK starting 4 us before the lock, L-SIG report 2 us after the field leaves the streams
  uint32_t end = lock_ts + 20 * 320;
  uint32_t lsig_end = lock_ts + 16 * 320;
  f.m->evt_loss = 0;
  while (f.ts < end + 1000) f.tick();
  f.m->evt_loss = 1;  // loss already present when the report comes
  while (f.ts < lsig_end + DATA_LAT + 640) f.tick();
  f.check(f.m->state == OFDM_SIG, "loss held off");
  f.report(K_LSIG, 1, F_LEG, end, lsig_end);
  f.check(f.m->rx_start == 1, "rx_start");
  uint32_t s = f.start_ts;
  f.tick();
  f.check(f.n_end == 1 && f.end_ts == s + 1 && f.last_reason == R_END, "normal rx_end next cycle");
  f.check(f.n_close == 1 && f.last_abort == 0 && f.last_close_ts == end, "close at the PPDU end", f.last_close_ts, end);
  f.m->evt_loss = 0;
  return f.finish();
}

// swap only with the streams idle; coarse steps with SAT_STEP3
static int t_swap_coarse() {
  Fsm f("fsm_swap_coarse");
  f.listen();
  f.m->commit_pending = 1;
  f.m->streams_idle = 0;
  f.run(50);
  f.check(f.n_swap == 0 && f.m->state == LISTEN, "no swap while streams busy");
  f.m->streams_idle = 1;
  f.m->eval();
  f.check(f.m->swap == 1, "swap when idle");
  f.tick();
  f.m->commit_pending = 0;
  f.check(f.n_swap == 1 && f.m->state == INIT, "INIT after swap");
  uint32_t sw = f.ts - 1;
  f.until_state(LISTEN, 2000);
  f.check(f.ts - sw >= 100, "flush after swap");
  // saturation on every step
  f.m->evt_sat = 1;
  f.tick();
  f.check(f.m->state == COARSE && f.m->cmd_coarse == 1 && f.m->corr_restart == 1, "coarse step");
  f.until_state(FINE, 500);
  f.check(f.n_coarse == 3 && f.cnt[C_STEP3] == 1, "three steps then SAT_STEP3", f.n_coarse, 3);
  f.m->short_full = 0;
  f.run(200);
  f.check(f.n_fine == 0 && f.n_coarse == 3, "waits for the window, sat ignored at step 3");
  f.m->short_full = 1;
  f.tick();
  f.tick();
  f.check(f.n_fine == 1, "cmd_fine when the window is full");
  f.m->evt_sat = 0;
  f.run(20000);
  f.check(f.cnt[C_STEP3] == 1, "SAT_STEP3 counted once");
  return f.finish();
}

// a loss level carried in from LISTEN is stale until it has been low once
static int t_stale_loss() {
  Fsm f("fsm_stale_loss");
  f.listen();
  f.m->short_full = 1;
  f.m->evt_loss = 1;
  f.run(50);
  f.check(f.m->state == LISTEN, "loss alone does not leave LISTEN");
  f.m->evt_sat = 1;
  f.tick();
  f.m->evt_sat = 0;
  f.check(f.m->state == COARSE && f.m->cmd_coarse == 1, "saturation to COARSE with loss high");
  f.run(5);
  f.check(f.m->state == COARSE, "stale loss ignored in COARSE");
  f.m->evt_loss = 0;
  f.tick();
  f.m->evt_loss = 1;
  f.tick();
  f.check(f.m->state == INIT, "loss that rose in COARSE goes to INIT");
  f.m->evt_loss = 0;
  f.until_state(LISTEN, 2000);
  // detect with loss already high: FINE waits, the fine command is issued
  f.m->evt_loss = 1;
  f.run(20);
  f.detect_pulse();
  f.check(f.m->state == FINE, "detect to FINE with loss high");
  int fines = f.n_fine;
  for (int i = 0; i < 600 && f.n_fine == fines; i++) f.tick();
  f.check(f.n_fine == fines + 1 && f.m->state == FINE, "stale loss ignored in FINE");
  f.m->evt_loss = 0;
  f.run(3);
  f.m->evt_loss = 1;
  f.tick();
  f.check(f.m->state == INIT, "loss that rose in FINE goes to INIT");
  f.m->evt_loss = 0;
  f.until_state(LISTEN, 2000);
  // a stale loss that never falls ends at the watchdog, then IGNORE takes the loss
  f.auto_settled = false;
  f.m->evt_loss = 1;
  uint32_t t0 = f.ts;
  f.detect_pulse();
  f.until_state(IGNORE, 10000);
  f.check(f.ts - 1 - (t0 + 1) == 7680, "watchdog ends a stale loss", f.ts - 1 - (t0 + 1), 7680);
  f.check(f.cnt[C_WDOG] == 1, "watchdog counted");
  f.tick();
  f.check(f.m->state == INIT, "loss leaves IGNORE");
  f.m->evt_loss = 0;
  return f.finish();
}

// the RIFS capture loads the watchdog for the new detect phase
static int t_rifs_wdog() {
  Fsm f("fsm_rifs_wdog");
  legacy_to_rifs(f);
  f.check(f.m->state == RIFS, "RIFS after the end");
  f.auto_settled = false;
  f.until_state(FINE, 2000);
  uint32_t entry = f.ts;  // first FINE cycle
  f.check(f.cnt[C_RIFS] == 1, "RIFS counted");
  f.until_state(IGNORE, 10000);
  f.check(f.ts - 1 == entry + 7680, "watchdog from the RIFS capture", f.ts - 1 - entry, 7680);
  f.check(f.cnt[C_WDOG] == 1, "watchdog counted once");
  return f.finish();
}

// an L-SIG announcing more SIG fields reloads the SIG timer
static int t_sig_reload() {
  Fsm f("fsm_sig_reload");
  f.listen();
  f.lock();
  uint32_t lock_ts = f.last_lock_ts;
  while (f.ts < lock_ts + 10240 - 200) f.tick();
  f.report(K_LSIG, 1, F_HTMF, f.ts + 60000, f.ts - 100);
  uint32_t entry = f.ts;  // first cycle with the reloaded timer
  f.check(f.m->rx_start == 1 && f.m->state == OFDM_SIG, "rx_start, waiting for HT-SIG");
  f.check(f.cnt[C_HT] == 1, "HT-MF counted at the L-SIG");
  f.until_state(IGNORE, 12000);
  f.check(f.ts - 1 == entry + 10240, "SIG timeout from the L-SIG", f.ts - 1 - entry, 10240);
  f.check(f.cnt[C_TIMEOUT] == 1 && f.n_end == 1 && f.last_reason == R_TIMEOUT, "timeout ends the reception");
  return f.finish();
}

// cmd_hold only in the lock-window states
static int t_hold() {
  Fsm f("fsm_hold");
  f.m->enable = 1;
  f.tick();
  f.check(f.m->cmd_hold == 0, "no hold in SETTLE");
  f.until_state(LISTEN, 2000);
  f.run(10);
  f.check(f.m->cmd_hold == 0, "no hold in LISTEN");
  f.m->short_full = 1;
  f.detect_pulse();
  bool held = false;
  for (int i = 0; i < 600 && f.m->state == FINE; i++) {
    held |= f.m->cmd_hold != 0;
    f.tick();
  }
  f.check(!held, "no hold in FINE");
  f.m->ofd_detect = 1;
  f.until_state(OFDM_SIG, 400);
  f.m->ofd_detect = 0;
  f.check(f.m->cmd_hold == 1, "hold in OFDM_SIG");
  f.run(100);
  f.m->enable = 0;
  f.tick();
  f.check(f.m->cmd_hold == 0 && f.m->state == INIT, "no hold after disable");
  return f.finish();
}

// a saturating packet on a stronger neighbour is not locked on the primary
static int t_nbr_lock() {
  Fsm f("fsm_nbr_lock");
  f.listen();
  f.m->short_full = 1;
  f.m->evt_nbr_block = 1;
  f.m->evt_sat = 1;
  f.tick();
  f.m->evt_sat = 0;
  f.check(f.m->state == COARSE, "saturation to COARSE");
  f.until_state(FINE, 500);
  f.m->ofd_detect = 1;
  f.until_state(IGNORE, 2000);
  f.m->ofd_detect = 0;
  f.check(f.n_lock == 0 && f.m->pd_busy == 0, "no lock and no PD with the neighbour block");
  f.check(f.n_fine == 1, "fine write done before the lock rules");
  int counted = 0;
  for (int j = 0; j < 16; j++) counted += f.cnt[j];
  f.check(counted == 0, "nothing counted", counted, 0);
  // without the block the same packet locks
  f.m->evt_nbr_block = 0;
  f.m->evt_loss = 1;
  f.tick();
  f.m->evt_loss = 0;
  f.until_state(LISTEN, 2000);
  f.lock();
  f.check(f.n_lock == 1 && f.m->state == OFDM_SIG, "lock without the block");
  return f.finish();
}

// NEIGHBOUR LEVEL
// gdf_evt hands the fsm the highest other-subchannel level of an update two cycles after its
// short_valid, with a flag for the updates it may be taken from. The acquisition keeps the highest
// level from updates after its start decision, and a lock decision goes to IGNORE when that level
// exceeds the packet reference by more than NBR_MARGIN. The bench tracks both itself.
static const int kNbrMargin = 64;  // 16 dB

enum NbrStart { kStartDetect, kStartRestart, kStartStep2 };

struct NbrCase {
  const char *what;
  NbrStart start;
  int offset;  // cycle of the level pulse after the start decision
  int level;   // level driven, dBm x 4
  bool take;   // the take flag with it
  int p20;     // primary reading of every update, dBm x 4
};

// first update cycle at or after c
static uint32_t next_update(uint32_t c) { return c + (5 - c % 16 + 16) % 16; }

static int nbr_case(const NbrCase &c) {
  Fsm f("fsm_nbr_level");
  f.m->short_full = 1;
  f.auto_settled = false;
  f.listen();
  f.m->p20_dbm = (uint16_t)c.p20 & 0xFFF;

  // bench copy of the rule
  int level = -2048, ref = -2048;
  uint32_t decision = 0;
  int fines = 0;
  auto start = [&]() {
    decision = f.ts;
    level = -2048;
    ref = -2048;
  };
  auto step = [&]() {
    if (f.ts % 16 == 5 && f.ts != decision) ref = std::max(ref, c.p20);
    f.tick();
  };
  auto pulse_at = [&](uint32_t t, int value, bool take) {
    while (f.ts < t) step();
    f.m->evt_nbr_level = (uint16_t)value & 0xFFF;
    f.m->evt_nbr_take = take;
    // an update read in cycle t - 2, taken only when that follows the start decision
    if (take && t - 2 > decision && t != decision) level = std::max(level, value);
    step();
    f.m->evt_nbr_take = 0;
  };

  if (c.start == kStartStep2) {
    // the level is taken while the primary still reads noise, and the primary then joins the
    // acquisition by a coarse step 2 write, which keeps both level and reference
    f.m->p20_dbm = (uint16_t)(-360) & 0xFFF;
    f.m->evt_sat = 1;
    start();
    f.tick();
    f.m->evt_sat = 0;
    f.check(f.m->state == COARSE && f.m->cmd_coarse == 1, "saturation to COARSE", f.m->state, COARSE);
    f.until_state(FINE, 200);
    f.check(f.step == 1, "coarse step 1", f.step, 1);
    const int noise = -360;
    ref = std::max(ref, noise);
    pulse_at(next_update(f.ts) + 2, c.level, c.take);
    f.run(40);
    f.m->p20_dbm = (uint16_t)c.p20 & 0xFFF;
    f.m->evt_sat = 1;
    f.tick();
    f.m->evt_sat = 0;
    f.check(f.m->state == COARSE && f.m->cmd_coarse == 1, "saturation to COARSE", f.m->state, COARSE);
    f.tick();
    f.check(f.step == 2, "coarse step 2", f.step, 2);
    fines = f.n_fine;
  } else {
    start();
    if (c.offset == 0) {
      f.m->evt_nbr_level = (uint16_t)c.level & 0xFFF;
      f.m->evt_nbr_take = c.take;
    }
    f.detect_pulse();
    f.m->evt_nbr_take = 0;
    f.check(f.m->state == FINE, "detect to FINE", f.m->state, FINE);
    if (c.start == kStartRestart) {
      // a neighbour over the margin in the first acquisition, then a restart at coarse step 1
      pulse_at(next_update(decision + 1) + 2, c.p20 + kNbrMargin + 200, true);
      for (int i = 0; i < 600; i++) step();
      f.check(f.m->state == FINE && f.step == 0, "FINE at coarse step 0", f.step, 0);
      f.m->evt_sat = 1;
      start();
      f.tick();
      f.m->evt_sat = 0;
      f.check(f.m->state == COARSE && f.m->cmd_coarse == 1, "saturation to COARSE", f.m->state, COARSE);
    }
    fines = f.n_fine;
    if (c.offset > 0) pulse_at(decision + c.offset, c.level, c.take);
  }

  // the lock decision, once the fine write of the acquisition is done
  const int locks = f.n_lock;
  for (int i = 0; i < 1000 && f.n_fine == fines; i++) step();
  f.check(f.n_fine == fines + 1, "fine write", f.n_fine - fines, 1);
  for (int i = 0; i < 20; i++) step();
  f.m->ofd_detect = 1;
  f.m->gcl_settled = 1;
  for (int i = 0; i < 100 && !f.m->rx_lock && f.m->state != IGNORE; i++) step();
  f.m->ofd_detect = 0;
  const bool refused = level - ref > kNbrMargin;
  if (refused) {
    f.check(f.m->state == IGNORE && f.n_lock == locks, c.what, f.m->state, IGNORE);
  } else {
    f.check(f.m->rx_lock == 1 && f.m->state == OFDM_SIG, c.what, f.m->state, OFDM_SIG);
  }
  printf("  %s: level %d, reference %d, %s\n", c.what, level, ref, f.m->state == IGNORE ? "IGNORE" : "locked");
  return f.errors;
}

static int t_nbr_level() {
  const int p = -120;  // -30 dBm
  const NbrCase cases[] = {
      {"level at the reference plus the margin", kStartDetect, 40, p + kNbrMargin, true, p},
      {"level a quarter dB above the margin", kStartDetect, 40, p + kNbrMargin + 1, true, p},
      {"level above the margin without the take flag", kStartDetect, 40, p + 400, false, p},
      {"level at the decision cycle", kStartDetect, 0, p + 400, true, p},
      {"level read one cycle before the decision", kStartDetect, 1, p + 400, true, p},
      {"level read in the decision cycle", kStartDetect, 2, p + 400, true, p},
      {"level read one cycle after the decision", kStartDetect, 3, p + 400, true, p},
      {"level of the acquisition before a restart", kStartRestart, 400, p - 400, true, p},
      {"level after a restart", kStartRestart, 400, p + kNbrMargin + 1, true, p},
      {"level on noise, primary joins at coarse step 2", kStartStep2, 0, -228, true, -80},
      {"level on noise, weak primary joins at coarse step 2", kStartStep2, 0, -228, true, -300},
  };
  int errors = 0;
  for (const NbrCase &c : cases) errors += nbr_case(c);
  if (errors) {
    printf("FAIL fsm_nbr_level: %d mismatches\n", errors);
    return 1;
  }
  printf("PASS fsm_nbr_level\n");
  return 0;
}

// RIFS match: the fine write follows the matching update at once, from its reading, with no
// FINE_WAIT count, and the DC loop hold is that of a fine write
static int t_rifs_fine() {
  Fsm f("fsm_rifs_fine");
  f.m->cfg_rifs_en = 1;
  f.m->cfg_rifs_wait = 0;
  f.m->short_win = 8;
  f.listen();
  f.lock();
  f.run(1000);
  const uint32_t end = f.ts + 3000;
  f.report(K_LSIG, 1, F_LEG, end);
  f.auto_settled = false;
  const int fines = f.n_fine;

  // the level is held, so the run is saturated and the first clean update matches
  const uint32_t match = next_update(end + 32 * 8 + 448);
  while (f.ts < match) f.tick();
  f.check(f.m->state == RIFS && f.m->dc_hold == 0, "RIFS without a DC hold before the match", f.m->state, RIFS);
  f.tick();
  f.check(f.m->state == FINE, "FINE after the matching update", f.m->state, FINE);
  f.check(f.m->cmd_fine == 1, "cmd_fine in the cycle after the matching update", f.m->cmd_fine, 1);
  f.check(f.m->cmd_hold == 0, "gain released with the fine write", f.m->cmd_hold, 0);
  f.check(((f.m->cnt_inc >> C_RIFS) & 1) == 1, "RIFS counted with the fine write");
  f.check(f.m->dc_hold == 1 && f.m->dc_restore == 1, "DC hold and restore begin with the fine write");
  f.tick();
  f.check(f.m->dc_hold == 1 && f.m->dc_restore == 0, "DC hold, second cycle", f.m->dc_hold, 1);
  f.tick();
  f.check(f.m->dc_hold == 1, "DC hold, third cycle", f.m->dc_hold, 1);
  f.tick();
  f.check(f.m->dc_hold == 0, "DC hold ends two cycles after cmd_fine", f.m->dc_hold, 0);
  f.run(16 * 20);
  f.check(f.n_fine == fines + 1, "one fine write", f.n_fine - fines, 1);

  // the lock of the new packet
  f.m->ofd_detect = 1;
  f.m->gcl_settled = 1;
  for (int i = 0; i < 10 && !f.m->rx_lock; i++) f.tick();
  f.m->ofd_detect = 0;
  f.check(f.m->rx_lock == 1 && f.n_lock == 2, "lock after the RIFS fine write", f.n_lock, 2);
  return f.finish();
}

// MODEL-CHECKED CASES
// Every registered output and the swap are compared with the control model in
// every cycle, so the expected values of these cases come from the model. The
// scenario checks only make sure that the intended path was taken.
namespace checked {

using namespace gdf::ctl;

struct Bench {
  Vgdf_fsm *m;
  FsmModel model;
  FsmIn in;
  std::string test;
  long cycle = 0;
  int errors = 0;
  // gain control stand-in
  int done_in = -1, settled_in = -1;
  bool settled = false;
  uint32_t step = 0;
  // observed pulses
  int cnt[16] = {0};
  int state_cycles[16] = {0};
  int locks = 0, relocks = 0, starts = 0, ends = 0, closes = 0, swaps = 0;
  int relock_bw = -1, last_reason = -1, last_abort = -1;
  uint32_t relock_stf = 0, relock_ltf = 0;

  explicit Bench(const std::string &name) : test(name) {
    m = new Vgdf_fsm;
    m->evq_room = 1;
    in.cfg.band = 1;
    in.cfg.color_en = true;
    in.cfg.obss_en = true;
    in.cfg.bss_color = 5;
    in.cfg.obss_thresh = -328;
    in.cfg.wdog = 7680;
    in.cfg.sig_to = 10240;
    in.cfg.sfd_to = 51200;
    in.cfg.hdr_to = 20480;
    in.cfg.ign_max = 30000;
    in.cfg.decode_max = 1280;
    in.p20_dbm = -200;
    in.short_full = true;
    drive();
    m->clk = 0;
    m->rst_n = 1;
    m->eval();
    m->rst_n = 0;
    m->eval();
    for (int i = 0; i < 3; i++) {
      m->clk = 1;
      m->eval();
      m->clk = 0;
      m->eval();
    }
    m->rst_n = 1;
    m->eval();
    model.reset();
  }
  ~Bench() {
    m->final();
    delete m;
  }

  void drive() {
    const FsmConfig &c = in.cfg;
    m->enable = in.enable;
    m->ts_now = in.ts_now & kTsMask;
    m->cfg_band = c.band;
    m->cfg_bw = c.bw;
    m->cfg_dsss_en = c.dsss_en;
    m->cfg_rifs_en = c.rifs_en;
    m->cfg_color_en = c.color_en;
    m->cfg_obss_en = c.obss_en;
    m->cfg_bss_color = c.bss_color;
    m->cfg_wdog = c.wdog;
    m->cfg_sig_to = c.sig_to;
    m->cfg_sfd_to = c.sfd_to;
    m->cfg_hdr_to = c.hdr_to;
    m->cfg_ign_max = c.ign_max;
    m->cfg_rifs_range = c.rifs_range;
    m->cfg_rifs_wait = c.rifs_wait;
    m->cfg_flush = c.flush;
    m->cfg_decode_max = c.decode_max;
    m->cfg_loss_hold = 1280;  // reset LOSS_HOLD, not a field of the control model
    m->cfg_obss_thresh = c.obss_thresh & 0xFFF;
    m->cfg_lock_deadline = c.lock_deadline & 0xFFF;
    m->cfg_ign_drop = c.ign_drop & 0xFF;
    m->cfg_cap_margin = c.cap_margin & 0xFF;
    m->cfg_fine_wait = c.fine_wait & 0x1F;
    m->cfg_rifs_win = c.rifs_win & 0x1F;
    m->short_win = 16;  // the reset SHORT_WIN, as the power unit reports it
    m->evt_sat = in.evt_sat;
    m->evt_detect = in.evt_detect;
    m->evt_rise = in.evt_rise;
    m->evt_loss = in.evt_loss;
    m->evt_nbr_block = in.evt_nbr_block;
    m->ofd_detect = in.ofd_detect;
    m->dss_detect = in.dss_detect;
    m->short_valid = in.short_valid;
    m->short_full = in.short_full;
    m->p20_dbm = in.p20_dbm & 0xFFF;
    m->gcl_step = in.gcl_step;
    m->gcl_settle_busy = in.gcl_settle_busy;
    m->gcl_settle_done = in.gcl_settle_done;
    m->gcl_settled = in.gcl_settled;
    m->gcl_relock_done = in.gcl_relock_done;
    m->gcl_relock_late = in.gcl_relock_late;
    m->fb_valid = in.fb_valid;
    m->fb_rx_num = in.fb_rx_num;
    m->fb_kind = in.fb_kind;
    m->fb_ok = in.fb_ok;
    m->fb_format = in.fb_format;
    m->fb_bw = in.fb_bw;
    m->fb_bss_color = in.fb_bss_color;
    m->fb_ppdu_end = in.fb_ppdu_end & kTsMask;
    m->fb_field_end = in.fb_field_end & kTsMask;
    m->streams_idle = in.streams_idle;
    m->commit_pending = in.commit_pending;
  }

  void same(const char *what, long got, long want) {
    if (got == want) return;
    if (errors < 10) printf("  mismatch at cycle %ld: %s (rtl %ld model %ld)\n", cycle, what, got, want);
    errors++;
  }

  void require(bool ok, const char *what) {
    if (ok) return;
    printf("  scenario not reached at cycle %ld: %s\n", cycle, what);
    errors++;
  }

  void compare(const FsmOut &e) {
    same("state", m->state, e.state);
    same("cmd_init", m->cmd_init, e.cmd_init);
    same("cmd_coarse", m->cmd_coarse, e.cmd_coarse);
    same("cmd_fine", m->cmd_fine, e.cmd_fine);
    same("cmd_hold", m->cmd_hold, e.cmd_hold);
    same("cmd_relock", m->cmd_relock, e.cmd_relock);
    if (e.cmd_relock) {
      same("cmd_relock_bw", m->cmd_relock_bw, e.cmd_relock_bw);
      same("cmd_stf_ts", m->cmd_stf_ts, e.cmd_stf_ts);
      same("cmd_ltf_ts", m->cmd_ltf_ts, e.cmd_ltf_ts);
    }
    same("corr_restart", m->corr_restart, e.corr_restart);
    same("dc_hold", m->dc_hold, e.dc_hold);
    same("dc_restore", m->dc_restore, e.dc_restore);
    same("rx_lock", m->rx_lock, e.rx_lock);
    if (e.rx_lock) {
      same("rx_lock_kind", m->rx_lock_kind, e.rx_lock_kind);
      same("rx_lock_ts", m->rx_lock_ts, e.rx_lock_ts);
      same("rx_lock_num", m->rx_lock_num, e.rx_lock_num);
    }
    same("rx_close", m->rx_close, e.rx_close);
    if (e.rx_close) {
      same("rx_close_abort", m->rx_close_abort, e.rx_close_abort);
      same("rx_close_ts", m->rx_close_ts, e.rx_close_ts);
    }
    same("rx_start", m->rx_start, e.rx_start);
    same("rx_end", m->rx_end, e.rx_end);
    if (e.rx_end) same("rx_end_reason", m->rx_end_reason, e.rx_end_reason);
    same("pd_busy", m->pd_busy, e.pd_busy);
    same("swap", m->swap, e.swap);
    same("flushing", m->flushing, e.flushing);
    same("rx_num", m->rx_num, e.rx_num);
    same("rx_open", m->rx_open, e.rx_open);
    same("cnt_inc", m->cnt_inc, e.cnt_inc);
  }

  void record(const FsmOut &e) {
    for (int j = 0; j < 16; j++)
      if ((e.cnt_inc >> j) & 1) cnt[j]++;
    state_cycles[e.state & 15]++;
    locks += e.rx_lock;
    starts += e.rx_start;
    swaps += e.swap;
    if (e.cmd_relock) {
      relocks++;
      relock_bw = e.cmd_relock_bw;
      relock_stf = e.cmd_stf_ts;
      relock_ltf = e.cmd_ltf_ts;
    }
    if (e.rx_end) {
      ends++;
      last_reason = e.rx_end_reason;
    }
    if (e.rx_close) {
      closes++;
      last_abort = e.rx_close_abort;
    }
  }

  // one cycle; a report or an event pulse set by the caller lasts this cycle only
  void tick() {
    in.ts_now = cycle & kTsMask;
    const FsmOut o = model.out(in);
    if (o.cmd_init || o.cmd_coarse) {
      step = o.cmd_init ? 0 : (step < 3 ? step + 1 : 3);
      done_in = 30;
      settled = false;
      settled_in = -1;
    }
    if (o.cmd_fine) {
      done_in = 10;
      settled_in = 100;
      settled = false;
    }
    in.gcl_settle_done = false;
    if (done_in >= 0 && done_in-- == 0) in.gcl_settle_done = true;
    in.gcl_settle_busy = done_in > 0;
    if (settled_in >= 0 && settled_in-- == 0) settled = true;
    in.gcl_settled = settled;
    in.gcl_step = step;
    in.short_valid = (cycle % 16) == 4;
    drive();
    m->clk = 0;
    m->eval();
    const FsmOut e = model.out(in);
    compare(e);
    record(e);
    m->clk = 1;
    m->eval();
    model.step(in);
    cycle++;
    in.fb_valid = false;
    in.evt_detect = false;
    if (cycle > WATCHDOG) {
      printf("FAIL %s: cycle watchdog\n", test.c_str());
      exit(1);
    }
  }

  FsmOut now() const { return model.out(in); }
  uint32_t ts() const { return cycle & kTsMask; }

  void run(long n) {
    for (long i = 0; i < n; i++) tick();
  }

  bool until_state(uint32_t s, long max) {
    for (long i = 0; i < max && now().state != s; i++) tick();
    require(now().state == s, "state reached");
    return now().state == s;
  }

  void report(uint32_t kind, bool ok, uint32_t format, uint32_t ppdu_end, uint32_t field_end, uint32_t bw = 0,
              uint32_t color = 5) {
    in.fb_valid = true;
    in.fb_rx_num = now().rx_num;
    in.fb_kind = kind;
    in.fb_ok = ok;
    in.fb_format = format;
    in.fb_bw = bw;
    in.fb_bss_color = color;
    in.fb_ppdu_end = ppdu_end & kTsMask;
    in.fb_field_end = field_end & kTsMask;
    tick();
    // record the pulses of the decision, which come out in the next cycle
    tick();
  }

  // enable, detect, fine write, lock on the given detector
  void lock(bool dsss) {
    in.enable = true;
    until_state(kListen, 3000);
    in.evt_detect = true;
    tick();
    require(now().state == kFine, "detect to FINE");
    if (dsss) in.dss_detect = true;
    else in.ofd_detect = true;
    for (int i = 0; i < 2000 && !now().rx_lock; i++) tick();
    require(now().rx_lock, "lock");
    in.ofd_detect = false;
    in.dss_detect = false;
    tick();
  }

  int finish() {
    if (errors) {
      printf("FAIL %s: %d mismatches\n", test.c_str(), errors);
      return 1;
    }
    printf("PASS %s after %ld cycles\n", test.c_str(), cycle);
    return 0;
  }
};

enum HoldCase { kHoldHtSig, kHoldVhtSigA, kHoldHeSigA, kHoldHeSigB, kHoldFail };

// An OFDM reception whose L-SIG was reported as legacy (the format the
// demodulator had found so far) waits in RX_HOLD with no relock done, so a
// relock report of the same reception still acts there.
int hold_relock(HoldCase which) {
  const char *names[] = {"fsm_hold_htsig", "fsm_hold_vhtsiga", "fsm_hold_hesiga", "fsm_hold_hesigb", "fsm_hold_fail"};
  Bench f(names[which]);
  f.lock(false);
  f.require(f.now().state == kOfdmSig, "OFDM_SIG after the lock");
  // a commit requested while the reception is open must wait for its close
  if (which == kHoldFail) f.in.commit_pending = true;
  f.run(2000);
  const uint32_t end = f.ts() + 40000;
  f.report(kLsig, true, kLegacy, end, f.ts() - 100);
  f.require(f.now().state == kRxHold && f.now().rx_open, "legacy L-SIG to RX_HOLD");
  f.require(f.cnt[kCntLegacy] == 1 && f.cnt[kCntRxStart] == 1, "LEGACY and RX_START counted");
  f.run(1500);
  const uint32_t stf = f.ts() - 1300;
  int want_bw = -1;
  switch (which) {
    case kHoldHtSig:
      f.report(kHtSig, true, kHtMf, 0, stf, 1);
      want_bw = 1;
      break;
    case kHoldVhtSigA:
      f.report(kVhtSigA, true, kVht, 0, stf, 2);
      want_bw = 2;
      f.require(f.cnt[kCntVht] == 1, "VHT counted");
      break;
    case kHoldHeSigA:
      f.report(kHeSigA, true, kHeSu, 0, stf, 3, 5);
      want_bw = 3;
      f.require(f.cnt[kCntHe] == 1, "HE counted");
      break;
    case kHoldHeSigB:
      f.report(kHeSigA, true, kHeMu, 0, stf - 2000, 2, 5);
      f.require(f.cnt[kCntHe] == 1 && f.relocks == 0 && f.now().state == kRxHold, "HE-SIG-A of HE-MU waits for HE-SIG-B");
      f.run(600);
      f.report(kHeSigB, true, kHeMu, 0, stf, 0);
      want_bw = 2;
      break;
    case kHoldFail:
      f.require(f.swaps == 0 && f.now().state == kRxHold, "swap held while the reception is open");
      f.report(kHtSig, false, kHtMf, 0, stf, 1);
      f.require(f.state_cycles[kIgnore] == 1 && f.now().state == kInit,
                "relock report with ok = 0 to IGNORE, left at once by the swap");
      f.require(f.ends == 1 && f.last_reason == kSigErr, "rx_end with SIG error");
      f.require(f.closes == 1 && f.last_abort == 1 && !f.now().pd_busy, "abort close and PD cleared");
      f.require(f.cnt[kCntSigFail] == 1 && f.cnt[kCntRxAbort] == 1, "SIG_FAIL and RX_ABORT counted");
      f.require(f.relocks == 0, "no relock");
      f.require(f.swaps == 1, "swap taken in IGNORE once the reception is closed");
      f.in.commit_pending = false;
      f.until_state(kListen, 3000);
      return f.finish();
  }
  f.require(f.relocks == 1 && f.relock_bw == want_bw, "relock from RX_HOLD with the reported bandwidth");
  f.require(f.relock_stf == (stf & kTsMask) && f.now().state == kRxHold, "relock at the reported STF");
  // the reception has relocked, so a second relock report is stale
  const int stale = f.cnt[kCntStale];
  f.run(200);
  f.report(kHtSig, true, kHtMf, 0, f.ts() - 1300, 0);
  f.require(f.cnt[kCntStale] == stale + 1 && f.relocks == 1, "no second relock");
  while (f.ts() < end + 5) f.tick();
  f.require(f.ends == 1 && f.last_reason == kEnd && f.last_abort == 0, "normal end");
  return f.finish();
}

// DSSS header report with ok = 0
int hdr_fail() {
  Bench f("fsm_hdr_fail");
  f.in.cfg.band = 0;
  f.lock(true);
  f.require(f.now().state == kDsssSfd, "DSSS_SFD after the lock");
  f.run(500);
  f.report(kSfd, true, kDsss, 0, 0);
  f.require(f.now().state == kDsssHdr, "SFD to DSSS_HDR");
  f.run(300);
  f.report(kHdr, false, kDsss, f.ts() + 20000, 0);
  f.require(f.now().state == kIgnore, "header with ok = 0 to IGNORE");
  f.require(f.cnt[kCntSigFail] == 1 && f.starts == 0 && f.ends == 0, "SIG_FAIL, no rx_start or rx_end");
  f.require(f.closes == 1 && f.last_abort == 1 && !f.now().pd_busy, "abort close and PD cleared");
  f.until_state(kInit, 31000);
  return f.finish();
}

// A relock report in RX_HOLD after the HT-SIG of an HT-GF reception, which
// counts as relocked.
int hold_after_gf() {
  Bench f("fsm_hold_gf_relock");
  f.lock(false);
  f.run(2000);
  const uint32_t end = f.ts() + 40000;
  f.report(kHtSig, true, kHtGf, end, f.ts() - 100, 1);
  f.require(f.now().state == kRxHold && f.cnt[kCntHt] == 1, "HT-GF HT-SIG to RX_HOLD");
  f.run(1500);
  const int stale = f.cnt[kCntStale];
  f.report(kVhtSigA, true, kVht, 0, f.ts() - 1300, 2);
  f.require(f.relocks == 0 && f.cnt[kCntStale] == stale + 1 && f.cnt[kCntVht] == 0, "report after HT-GF is stale");
  while (f.ts() < end + 5) f.tick();
  f.require(f.ends == 1 && f.last_reason == kEnd, "normal end");
  return f.finish();
}

}  // namespace checked

// IGNORE entered on the neighbour block is left once the neighbour is quiet
static int t_nbr_quiet() {
  Fsm f("fsm_nbr_quiet");
  f.listen();
  f.m->short_full = 1;
  f.m->evt_nbr_block = 1;
  f.m->evt_nbr_quiet = 0;
  f.m->evt_sat = 1;
  f.tick();
  f.m->evt_sat = 0;
  f.until_state(FINE, 500);
  f.m->ofd_detect = 1;
  f.until_state(IGNORE, 2000);
  f.m->ofd_detect = 0;
  f.run(300);
  f.check(f.m->state == IGNORE, "IGNORE left while the neighbour is over the margin");
  int inits = f.n_init;
  f.m->evt_nbr_quiet = 1;
  f.tick();
  f.check(f.m->state == INIT, "IGNORE not left for INIT in the cycle after nbr_quiet");
  f.m->evt_nbr_block = 0;
  f.until_state(LISTEN, 2000);
  f.check(f.n_init == inits + 1, "no init write after the neighbour went quiet", f.n_init, inits + 1);
  int counted = 0;
  for (int j = 0; j < 16; j++) counted += f.cnt[j];
  f.check(counted == 0, "nothing counted", counted, 0);
  // IGNORE entered by the watchdog does not leave on nbr_quiet
  f.detect_pulse();
  f.auto_settled = false;
  f.until_state(IGNORE, 20000);
  f.check(f.cnt[C_WDOG] == 1, "watchdog not counted", f.cnt[C_WDOG], 1);
  f.run(300);
  f.check(f.m->state == IGNORE, "watchdog IGNORE left on nbr_quiet");
  return f.finish();
}

// IGNORE loss level: the packet reference and its 20 dB drop, expected values from the state machine notes
static int ign_dbm(int q) { return q & 0xFFF; }

static int t_ignore_level() {
  Fsm f("fsm_ignore_level");
  f.auto_settled = false;
  f.listen();
  f.m->short_full = 1;
  // a high reading before the acquisition is not part of the reference
  f.m->p20_dbm = ign_dbm(-100);
  f.run(40);
  f.m->p20_dbm = ign_dbm(-180);
  f.detect_pulse();
  f.check(f.m->state == FINE, "detect to FINE", f.m->state, FINE);
  f.run(64);
  // a higher reading during a settle or with a refilling window is skipped
  f.m->gcl_settle_busy = 1;
  f.m->p20_dbm = ign_dbm(-150);
  f.run(48);
  f.m->gcl_settle_busy = 0;
  f.m->short_full = 0;
  f.m->p20_dbm = ign_dbm(-160);
  f.run(48);
  f.m->short_full = 1;
  f.m->p20_dbm = ign_dbm(-200);
  bool en_outside = false;
  for (int i = 0; i < 10000 && f.m->state != IGNORE; i++) {
    if (f.m->ign_loss_en) en_outside = true;
    f.tick();
  }
  f.check(f.m->state == IGNORE && f.cnt[C_WDOG] == 1, "watchdog to IGNORE");
  f.check(!en_outside, "ign_loss_en high before IGNORE");
  f.check(f.m->ign_loss_en == 1, "ign_loss_en in IGNORE");
  f.check(f.m->ign_loss_dbm == ign_dbm(-260), "IGNORE loss level", f.m->ign_loss_dbm, ign_dbm(-260));
  f.run(500);
  f.check(f.m->state == IGNORE && f.m->ign_loss_dbm == ign_dbm(-260), "level held in IGNORE", f.m->ign_loss_dbm,
          ign_dbm(-260));
  // loss in IGNORE goes to INIT in the next cycle
  f.m->evt_loss = 1;
  f.tick();
  f.m->evt_loss = 0;
  f.check(f.m->state == INIT, "loss ends IGNORE", f.m->state, INIT);
  f.check(f.m->ign_loss_en == 0, "ign_loss_en after IGNORE");
  // a reference near the bottom of the range limits the level at -2048
  f.until_state(LISTEN, 2000);
  f.m->p20_dbm = ign_dbm(-2040);
  f.detect_pulse();
  f.until_state(IGNORE, 10000);
  f.check(f.m->ign_loss_dbm == 0x800, "level limited at -2048", f.m->ign_loss_dbm, 0x800);
  return f.finish();
}

// lock deferred while the event queue lacks room
static int t_lock_defer() {
  Fsm f("fsm_lock_defer");
  int defers = 0;
  auto step = [&](int n) {
    for (int i = 0; i < n; i++) {
      f.tick();
      if (f.m->lock_defer_inc) defers++;
    }
  };
  auto acquire = [&]() {
    f.until_state(LISTEN, 2000);
    f.m->short_full = 1;
    f.m->evt_detect = 1;
    step(1);
    f.m->evt_detect = 0;
    int fines = f.n_fine;
    for (int i = 0; i < 600 && f.n_fine == fines; i++) step(1);
    f.check(f.n_fine == fines + 1, "cmd_fine issued");
  };
  f.m->enable = 1;
  f.m->evq_room = 0;
  acquire();
  f.m->ofd_detect = 1;
  step(300);
  f.check(f.n_lock == 0, "no lock without room", f.n_lock, 0);
  f.check(f.m->state == CLASSIFY, "deferred in CLASSIFY", f.m->state, CLASSIFY);
  f.check(defers == 1, "one LOCK_DEFER for one run", defers, 1);
  f.m->evq_room = 1;
  step(1);
  f.check(f.m->rx_lock == 1 && f.m->state == OFDM_SIG, "lock once room is free", f.m->state, OFDM_SIG);
  f.m->ofd_detect = 0;
  // close it and acquire again with the queue short of room until the watchdog
  f.m->enable = 0;
  step(2);
  f.check(f.n_close == 1, "disable closes the reception", f.n_close, 1);
  // a watchdog shorter than the lock deadline, which would end a deferral on OFDM first
  f.m->cfg_wdog = 2000;
  f.m->enable = 1;
  f.m->evq_room = 0;
  acquire();
  f.m->ofd_detect = 1;
  step(200);
  f.m->ofd_detect = 0;
  step(50);
  f.m->ofd_detect = 1;
  for (int i = 0; i < 10000 && f.m->state != IGNORE; i++) step(1);
  f.m->ofd_detect = 0;
  f.m->cfg_wdog = 7680;
  f.check(f.m->state == IGNORE && f.cnt[C_WDOG] == 1, "deferral ends at the watchdog");
  f.check(f.n_lock == 1 && defers == 3, "a second run counts again", defers, 3);
  // a 5 GHz DSSS detection needs no room and goes to IGNORE without a deferral
  f.m->evt_loss = 1;
  step(1);
  f.m->evt_loss = 0;
  acquire();
  f.m->dss_detect = 1;
  for (int i = 0; i < 300 && f.m->state != IGNORE; i++) step(1);
  f.m->dss_detect = 0;
  f.check(f.m->state == IGNORE && f.cnt[C_DSSS5G] == 1 && defers == 3, "DSSS in 5 GHz without deferral");
  // a 2.4 GHz DSSS lock is deferred as well
  f.m->cfg_band = 0;
  f.m->evt_loss = 1;
  step(1);
  f.m->evt_loss = 0;
  acquire();
  f.m->dss_detect = 1;
  step(300);
  f.check(f.n_lock == 1 && f.m->state == CLASSIFY && defers == 4, "DSSS lock deferred", defers, 4);
  f.m->evq_room = 1;
  step(1);
  f.check(f.m->rx_lock == 1 && f.m->state == DSSS_SFD, "DSSS lock once room is free", f.m->state, DSSS_SFD);
  f.m->dss_detect = 0;
  return f.finish();
}

// OFDM lock deadline, 2048 cycles from the decision that began the acquisition
static int t_lock_deadline() {
  Fsm f("fsm_lock_deadline");
  int late = 0;
  auto step = [&](int n) {
    for (int i = 0; i < n; i++) {
      f.tick();
      if (f.m->lock_late_inc) late++;
    }
  };
  auto acquire = [&]() -> uint32_t {
    f.until_state(LISTEN, 4000);
    f.m->short_full = 1;
    f.m->evt_detect = 1;
    const uint32_t decision = f.ts;
    step(1);
    f.m->evt_detect = 0;
    return decision;
  };
  f.auto_settled = false;
  f.m->enable = 1;

  // detection held, never settled: IGNORE in the decision of cycle start + 2048
  uint32_t start = acquire();
  f.m->ofd_detect = 1;
  while (f.m->state != IGNORE && f.ts - start < 4000) step(1);
  f.check(f.m->state == IGNORE && f.ts == start + 2049, "IGNORE entered after the deadline decision",
          (long)(f.ts - start), 2049);
  f.check(f.m->lock_late_inc == 1 && late == 1, "LOCK_LATE pulse with the entry", late, 1);
  f.check(f.n_lock == 0 && f.cnt[C_WDOG] == 0, "no lock and no watchdog", f.n_lock, 0);
  f.m->ofd_detect = 0;
  step(5);
  f.check(f.m->state == IGNORE && late == 1, "held in IGNORE, counted once", late, 1);

  // no detection at the deadline: the acquisition goes on, and a detection after it quits
  f.m->evt_loss = 1;
  step(1);
  f.m->evt_loss = 0;
  start = acquire();
  while (f.ts - start < 2500) step(1);
  f.check(f.m->state == FINE || f.m->state == CLASSIFY, "no detection, still acquiring", f.m->state, FINE);
  f.m->ofd_detect = 1;
  step(1);
  f.check(f.m->state == IGNORE && f.m->lock_late_inc == 1 && late == 2, "a late detection quits", late, 2);
  f.m->ofd_detect = 0;

  // the last decision that may lock: lock time start + 2048
  f.m->evt_loss = 1;
  step(1);
  f.m->evt_loss = 0;
  start = acquire();
  f.m->ofd_detect = 1;
  while (f.ts != start + 2047) step(1);
  f.m->gcl_settled = 1;
  step(1);
  f.check(f.n_lock == 1 && f.m->state == OFDM_SIG, "lock in the last cycle before the deadline", f.n_lock, 1);
  f.check(f.last_lock_ts == ((start + 2048) & 0xFFFFFF), "lock time at the deadline", (long)(f.last_lock_ts - start),
          2048);
  f.check(late == 2, "no LOCK_LATE for a lock in time", late, 2);
  f.m->ofd_detect = 0;
  f.m->gcl_settled = 0;
  return f.finish();
}

// every exit from IGNORE or RIFS towards a lock reloads the lock deadline
static int t_deadline_reload() {
  Fsm f("fsm_deadline_reload");
  int late = 0;
  auto step = [&](int n) {
    for (int i = 0; i < n; i++) {
      f.tick();
      if (f.m->lock_late_inc) late++;
    }
  };
  // wait until the one lock of the phase that began in the first FINE cycle, or IGNORE
  auto lock_or_ignore = [&](uint32_t entry, const char *what) {
    const int locks = f.n_lock;
    f.m->ofd_detect = 1;
    while (f.n_lock == locks && f.m->state != IGNORE && f.ts - entry < 4000) step(1);
    f.check(f.n_lock == locks + 1 && late == 0, what, f.n_lock - locks, 1);
    f.check(f.ts - entry < 2048, "lock inside the deadline", (long)(f.ts - entry), 2048);
    f.m->ofd_detect = 0;
  };
  f.m->cfg_rifs_en = 1;
  f.listen();
  f.m->short_full = 1;

  // an acquisition without a detection ends at the watchdog, with the deadline long expired
  f.m->evt_detect = 1;
  step(1);
  f.m->evt_detect = 0;
  f.until_state(IGNORE, 10000);
  f.check(f.cnt[C_WDOG] == 1, "watchdog into IGNORE");
  step(3000);

  // saturation capture out of IGNORE
  f.m->evt_sat = 1;
  step(1);
  f.m->evt_sat = 0;
  f.check(f.m->state == COARSE, "saturation capture to COARSE", f.m->state, COARSE);
  lock_or_ignore(f.ts, "lock after the saturation capture");

  // end of the reception, RIFS and a capture out of RIFS
  step(3000);
  uint32_t end = f.ts + 200;
  f.report(K_LSIG, 1, F_LEG, end);
  while (f.ts < end + 1) step(1);
  f.check(f.m->state == RIFS, "RIFS after the end", f.m->state, RIFS);
  f.until_state(FINE, 2000);
  f.check(f.cnt[C_RIFS] == 1, "RIFS counted");
  lock_or_ignore(f.ts, "lock after the RIFS capture");

  // rise capture out of IGNORE, entered on a SIG failure
  step(3000);
  f.report(K_LSIG, 0, F_LEG);
  f.check(f.m->state == IGNORE, "IGNORE on a SIG failure", f.m->state, IGNORE);
  step(3000);
  f.m->p20_dbm = (uint16_t)(-200 + 40) & 0xFFF;
  f.m->evt_rise = 1;
  step(1);
  f.m->evt_rise = 0;
  f.check(f.m->state == FINE, "rise capture to FINE", f.m->state, FINE);
  lock_or_ignore(f.ts, "lock after the rise capture");
  f.check(late == 0, "no LOCK_LATE", late, 0);

  // saturation capture out of IGNORE at coarse step 1: lock time start + 2048
  step(3000);
  f.report(K_LSIG, 0, F_LEG);
  f.check(f.m->state == IGNORE && f.step == 1, "IGNORE at coarse step 1", f.step, 1);
  step(3000);
  f.auto_settled = false;
  f.m->gcl_settled = 0;
  f.m->evt_sat = 1;
  uint32_t start = f.ts;
  step(1);
  f.m->evt_sat = 0;
  f.check(f.m->state == COARSE && f.m->cmd_coarse == 1, "saturation capture at step 1 to COARSE", f.m->state, COARSE);
  f.until_state(FINE, 200);
  f.m->ofd_detect = 1;
  while (f.ts != start + 2047 && f.m->state == FINE) step(1);
  f.m->gcl_settled = 1;
  step(1);
  f.check(f.n_lock == 4 && f.m->state == OFDM_SIG, "lock after the capture at step 1", f.n_lock, 4);
  f.check(f.last_lock_ts == ((start + 2048) & 0xFFFFFF), "lock time at the deadline of the capture",
          (long)(f.last_lock_ts - start), 2048);
  f.check(late == 0, "no LOCK_LATE", late, 0);
  f.m->ofd_detect = 0;
  f.m->gcl_settled = 0;

  // saturation capture out of IGNORE at coarse step 2: the watchdog runs from it
  step(100);
  f.report(K_LSIG, 0, F_LEG);
  f.check(f.m->state == IGNORE && f.step == 2, "IGNORE at coarse step 2", f.step, 2);
  step(3000);
  f.m->evt_sat = 1;
  start = f.ts;
  step(1);
  f.m->evt_sat = 0;
  f.check(f.m->state == COARSE && f.m->cmd_coarse == 1, "saturation capture at step 2 to COARSE", f.m->state, COARSE);
  f.until_state(IGNORE, 10000);
  f.check(f.ts == start + 7682, "watchdog from the capture at step 2", (long)(f.ts - start), 7682);
  f.check(f.cnt[C_WDOG] == 2 && f.n_lock == 4, "watchdog counted", f.cnt[C_WDOG], 2);
  return f.finish();
}

// a saturation that writes coarse step 1 in FINE or CLASSIFY starts a new acquisition
static int t_sat_restart() {
  Fsm f("fsm_sat_restart");
  int late = 0;
  auto step = [&](int n) {
    for (int i = 0; i < n; i++) {
      f.tick();
      if (f.m->lock_late_inc) late++;
    }
  };
  // a detect at -30 dBm
  auto detect = [&]() -> uint32_t {
    f.until_state(LISTEN, 4000);
    f.auto_settled = true;
    f.m->short_full = 1;
    f.m->p20_dbm = (uint16_t)(-120) & 0xFFF;
    const uint32_t decision = f.ts;
    f.detect_pulse();
    return decision;
  };
  // a detect that nothing classifies
  auto tone = [&]() -> uint32_t {
    const uint32_t decision = detect();
    f.until_state(CLASSIFY, 1000);
    return decision;
  };
  // saturation at coarse step 0, then a -50 dBm packet
  auto saturate = [&]() -> uint32_t {
    f.m->p20_dbm = (uint16_t)(-200) & 0xFFF;
    f.auto_settled = false;
    f.m->evt_sat = 1;
    const uint32_t decision = f.ts;
    step(1);
    f.m->evt_sat = 0;
    f.check(f.m->state == COARSE && f.m->cmd_coarse == 1, "saturation to COARSE", f.m->state, COARSE);
    return decision;
  };
  f.listen();

  // a neighbour seen before the fine write does not stop the lock of the saturating packet
  detect();
  step(40);
  f.m->evt_nbr_level = 2047;
  f.m->evt_nbr_take = 1;
  step(1);
  f.m->evt_nbr_take = 0;
  step(40);
  f.check(f.m->state == FINE && f.n_fine == 0, "FINE before the fine write", f.m->state, FINE);
  saturate();
  f.until_state(FINE, 200);
  step(5);
  f.m->ofd_detect = 1;
  f.m->gcl_settled = 1;
  step(2);
  f.check(f.n_lock == 1 && f.m->state == OFDM_SIG, "lock after the neighbour of the old acquisition", f.n_lock, 1);
  f.m->ofd_detect = 0;
  f.m->gcl_settled = 0;
  step(100);
  f.report(K_LSIG, 1, F_LEG, f.ts + 100);
  f.until_state(INIT, 400);

  // the lock deadline starts again: lock time start + 2048
  uint32_t start_tone = tone();
  while (f.ts != start_tone + 2500) step(1);
  f.check(f.m->state == CLASSIFY && late == 0, "tone held in CLASSIFY past its deadline", f.m->state, CLASSIFY);
  uint32_t start = saturate();
  f.until_state(FINE, 200);
  f.m->ofd_detect = 1;
  while (f.ts != start + 2047 && f.m->state == FINE) step(1);
  f.m->gcl_settled = 1;
  step(1);
  f.check(f.n_lock == 2 && f.m->state == OFDM_SIG, "lock of the saturating packet", f.n_lock, 2);
  f.check(f.last_lock_ts == ((start + 2048) & 0xFFFFFF), "lock time at the restarted deadline",
          (long)(f.last_lock_ts - start), 2048);
  f.check(late == 0, "no LOCK_LATE", late, 0);
  f.m->ofd_detect = 0;
  f.m->gcl_settled = 0;
  step(100);
  f.report(K_LSIG, 1, F_LEG, f.ts + 100);
  f.until_state(INIT, 400);

  // a step from 1 to 2 keeps the deadline, and the IGNORE reference starts again
  start_tone = tone();
  while (f.ts != start_tone + 1000) step(1);
  start = saturate();
  f.until_state(FINE, 200);
  while (f.ts != start + 600) step(1);
  f.check(f.m->state == FINE, "FINE after coarse step 1", f.m->state, FINE);
  f.m->evt_sat = 1;
  step(1);
  f.m->evt_sat = 0;
  f.check(f.m->state == COARSE && f.m->cmd_coarse == 1, "saturation to COARSE", f.m->state, COARSE);
  step(1);
  f.check(f.step == 2, "coarse step 2", f.step, 2);
  f.until_state(FINE, 200);
  f.m->ofd_detect = 1;
  while (f.m->state != IGNORE && f.ts - start < 4000) step(1);
  f.check(f.m->state == IGNORE && f.ts == start + 2049, "LOCK_LATE at the deadline of coarse step 1",
          (long)(f.ts - start), 2049);
  f.check(late == 1 && f.n_lock == 2, "one LOCK_LATE, no lock", late, 1);
  f.m->ofd_detect = 0;
  step(2);
  f.check(f.m->ign_loss_dbm == ((uint16_t)(-200 - 80) & 0xFFF), "IGNORE loss level from the new packet",
          f.m->ign_loss_dbm, (uint16_t)(-280) & 0xFFF);
  f.m->evt_loss = 1;
  step(1);
  f.m->evt_loss = 0;

  // the watchdog starts again
  start_tone = tone();
  while (f.ts != start_tone + 3000) step(1);
  start = saturate();
  f.until_state(IGNORE, 10000);
  f.check(f.ts == start + 7682, "watchdog from the saturation", (long)(f.ts - start), 7682);
  f.check(f.cnt[C_WDOG] == 1 && f.n_lock == 2, "watchdog counted once", f.cnt[C_WDOG], 1);
  return f.finish();
}

// a loss before lock + LOSS_HOLD + 4416 ends OFDM_SIG at once, a later one waits for the L-SIG
static int t_loss_early() {
  Fsm f("fsm_loss_early");
  f.listen();
  struct Case {
    int loss_hold;
    int loss_at;  // cycles after the lock time
    int init_at;  // decision that leaves OFDM_SIG, cycles after the lock time
  };
  const int hold = 6400 + DATA_LAT + 1280;
  const Case cases[] = {
      {1280, 0, 0},
      {1280, 200, 200},
      {1280, 1280 + 4415, 1280 + 4415},
      {1280, 1280 + 4416, hold},
      {100, 100 + 4415, 100 + 4415},
      {100, 100 + 4416, hold},
      {0, 4415, 4415},
  };
  int closes = 0;
  for (const Case &c : cases) {
    f.until_state(LISTEN, 4000);
    f.m->cfg_loss_hold = c.loss_hold;
    f.lock();
    const uint32_t t0 = f.last_lock_ts;
    while (f.ts != t0 + c.loss_at) f.tick();
    f.m->evt_loss = 1;
    while (f.m->state == OFDM_SIG && f.ts - t0 < (uint32_t)hold + 10) f.tick();
    f.check(f.m->state == INIT && f.ts == t0 + c.init_at + 1, "loss decision", (long)(f.ts - 1 - t0), c.init_at);
    f.check(f.m->pd_busy == 0 && f.n_close == ++closes && f.last_abort == 1, "abort close, PD cleared");
    f.check(f.n_start == 0 && f.n_end == 0, "no rx_start or rx_end");
    f.m->evt_loss = 0;
  }
  // a waiting loss still takes the late L-SIG report of a PPDU that has ended
  f.until_state(LISTEN, 4000);
  f.m->cfg_loss_hold = 1280;
  f.lock();
  const uint32_t t0 = f.last_lock_ts;
  while (f.ts != t0 + 1280 + 4416 + 300) f.tick();
  f.m->evt_loss = 1;
  f.run(1000);
  f.check(f.m->state == OFDM_SIG, "loss waits for the report", f.m->state, OFDM_SIG);
  f.report(K_LSIG, 1, F_LEG, f.ts - 1500, f.ts - 2000);
  f.check(f.m->rx_start == 1, "rx_start on the late report");
  f.tick();
  f.check(f.m->rx_end == 1 && f.last_reason == R_END, "rx_end in the next cycle, reason end", f.last_reason, R_END);
  f.m->evt_loss = 0;
  return f.finish();
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string w = argc > 1 ? argv[1] : "";
  if (w == "legacy") return t_legacy();
  if (w == "htmf") return t_relock(F_HTMF);
  if (w == "vht") return t_relock(F_VHT);
  if (w == "hesu") return t_relock(F_HESU);
  if (w == "hemu") return t_relock(F_HEMU);
  if (w == "htgf") return t_htgf();
  if (w == "dsss") return t_dsss();
  if (w == "dsss5g") return t_dsss5g();
  if (w == "sigfail") return t_sigfail();
  if (w == "timeouts") return t_timeouts();
  if (w == "watchdog") return t_watchdog();
  if (w == "obss") return t_obss();
  if (w == "obss_level") return t_obss_level();
  if (w == "rifs") return t_rifs();
  if (w == "loss") return t_loss();
  if (w == "disable") return t_disable();
  if (w == "stale") return t_stale();
  if (w == "short_ack") return t_short_ack();
  if (w == "swap_coarse") return t_swap_coarse();
  if (w == "stale_loss") return t_stale_loss();
  if (w == "rifs_wdog") return t_rifs_wdog();
  if (w == "rifs_window") return t_rifs_window();
  if (w == "sig_reload") return t_sig_reload();
  if (w == "hold") return t_hold();
  if (w == "nbr_lock") return t_nbr_lock();
  if (w == "nbr_level") return t_nbr_level();
  if (w == "rifs_fine") return t_rifs_fine();
  if (w == "hold_htsig") return checked::hold_relock(checked::kHoldHtSig);
  if (w == "hold_vhtsiga") return checked::hold_relock(checked::kHoldVhtSigA);
  if (w == "hold_hesiga") return checked::hold_relock(checked::kHoldHeSigA);
  if (w == "hold_hesigb") return checked::hold_relock(checked::kHoldHeSigB);
  if (w == "hold_fail") return checked::hold_relock(checked::kHoldFail);
  if (w == "hdr_fail") return checked::hdr_fail();
  if (w == "hold_gf_relock") return checked::hold_after_gf();
  if (w == "nbr_quiet") return t_nbr_quiet();
  if (w == "ignore_level") return t_ignore_level();
  if (w == "lock_defer") return t_lock_defer();
  if (w == "lock_deadline") return t_lock_deadline();
  if (w == "deadline_reload") return t_deadline_reload();
  if (w == "sat_restart") return t_sat_restart();
  if (w == "loss_early") return t_loss_early();
  printf("FAIL fsm: unknown test '%s'\n", w.c_str());
  return 2;
}
