#include "gdf_ctl_model.h"

#include <algorithm>

namespace gdf {
namespace ctl {

namespace {

constexpr uint32_t kHoldOffBase = 6400 + kDataLat;
constexpr uint32_t kLtfAfterStf = 1280;
// A RIFS update is clean once its run's oldest window lies after the reported end: 32 x W + 448 cycles.
constexpr uint32_t kRifsCleanBase = 448;
constexpr uint32_t kRifsRunExtra = 13;  // updates of a RIFS run beyond W
constexpr uint32_t kRifsRunMax = 63;
constexpr int kLevelMin = -2048;

// last L-SIG sample of a receivable PPDU (6400 - 2048 - 1 after the lock) plus the loss latency
constexpr uint32_t kLossEarly = 4416;

bool hold_state(uint32_t state) {
  return state == kOfdmSig || state == kRxHold || state == kDsssSfd || state == kDsssHdr || state == kRifs ||
         state == kIgnore;
}

}  // namespace

void FsmModel::reset() { *this = FsmModel(); }

bool FsmModel::swap_now(const FsmIn &in) const {
  return in.enable && (reg_.state == kListen || reg_.state == kIgnore) && in.commit_pending && in.streams_idle &&
         !stream_open_;
}

FsmOut FsmModel::out(const FsmIn &in) const {
  FsmOut result = reg_;
  result.swap = swap_now(in);
  result.flushing = flush_ != 0;
  return result;
}

void FsmModel::go(uint32_t state) {
  next_.state = state;
  entered_ = true;
  if (state == kInit || state == kIgnore) {
    next_.pd_busy = false;
  }
  if (state == kInit) end_valid_ = false;
}

void FsmModel::load_watchdog(const FsmIn &in) {
  wdog_load_ = true;
  acquire_ts_ = in.ts_now & kTsMask;
  wdog_value_ = in.cfg.wdog;
  end_valid_ = false;
}

void FsmModel::enter_fine(FineMode mode) {
  go(kFine);
  fine_mode_ = mode;
}

void FsmModel::enter_coarse(const FsmIn &in, bool after_coarse) {
  if (in.gcl_step < 3) {
    go(kCoarse);
    next_.cmd_coarse = true;
    next_.corr_restart = true;
  } else {
    count(kCntSatStep3);
    enter_fine(after_coarse ? kFull : kCount);
  }
}

void FsmModel::exit_reception(const FsmIn &in, uint32_t reason, uint32_t state) {
  if (stream_open_) {
    next_.rx_close = true;
    next_.rx_close_abort = true;
    next_.rx_close_ts = in.ts_now & kTsMask;
    stream_open_ = false;
  }
  if (reg_.rx_open) {
    next_.rx_end = true;
    next_.rx_end_reason = reason;
    next_.rx_open = false;
    if (reason != kEnd) count(kCntRxAbort);
  }
  next_.pd_busy = false;
  go(state);
  if (state == kIgnore) {
    timer_load_ = true;
    timer_value_ = in.cfg.ign_max;
  }
}

void FsmModel::normal_end(const FsmIn &in) {
  next_.rx_end = true;
  next_.rx_end_reason = kEnd;
  next_.rx_open = false;
  next_.rx_close = true;
  next_.rx_close_abort = false;
  next_.rx_close_ts = (end_minus1_ + 1) & kTsMask;
  stream_open_ = false;
  next_.pd_busy = false;
  end_valid_ = false;
  if (in.cfg.rifs_en) {
    go(kRifs);
    timer_load_ = true;
    timer_value_ = in.cfg.rifs_wait;
    rifs_samples_ = 0;
    next_.corr_restart = true;
  } else {
    go(kInit);
  }
}

// An OFDM detection whose lock time would fall after the deadline.
bool FsmModel::past_deadline(const FsmIn &in) const {
  // An OFDM lock time is at most DEADLINE + 1 cycles after the decision that began the acquisition.
  return in.ofd_detect && ts_diff(in.ts_now, acquire_ts_) + 1 > static_cast<int64_t>(in.cfg.lock_deadline) + 1;
}

bool FsmModel::end_reached(const FsmIn &in) const {
  return end_valid_ && ts_diff(in.ts_now, end_minus1_) >= 0;
}

void FsmModel::store_end(uint32_t end) {
  end_valid_ = true;
  end_minus1_ = (end - 1) & kTsMask;
}

void FsmModel::lock_rules(const FsmIn &in) {
  bool lock = false;
  bool ofdm = false;
  const bool dsss_lock = in.dss_detect && in.cfg.band == 0 && in.cfg.dsss_en;
  if (in.evt_nbr_block || nbr_over_) {
    nbr_entry_ = true;
    go(kIgnore);
    timer_load_ = true;
    timer_value_ = in.cfg.ign_max;
  } else if ((in.ofd_detect || dsss_lock) && !in.evq_room) {
    defer_ = true;
    if (reg_.state == kFine) go(kClassify);
  } else if (in.ofd_detect) {
    lock = true;
    ofdm = true;
  } else if (in.dss_detect) {
    if (in.cfg.band == 0 && in.cfg.dsss_en) {
      lock = true;
    } else {
      if (in.cfg.band != 0) count(kCntDsss5g);
      go(kIgnore);
      timer_load_ = true;
      timer_value_ = in.cfg.ign_max;
    }
  } else if (reg_.state == kFine) {
    go(kClassify);
  }
  if (defer_ && !defer_run_) next_.lock_defer_inc = true;
  defer_run_ = defer_;
  if (!lock) return;

  const uint32_t number = (reg_.rx_num + 1) & 15;
  next_.rx_lock = true;
  next_.rx_lock_kind = !ofdm;
  next_.rx_lock_ts = (in.ts_now + 1) & kTsMask;
  next_.rx_lock_num = number;
  next_.rx_num = number;
  next_.pd_busy = true;
  stream_open_ = true;
  stored_p20_ = in.p20_dbm;
  end_valid_ = false;
  relock_done_ = false;
  sigb_wait_ = false;
  report_seen_ = false;
  is_ofdm_ = ofdm;
  go(ofdm ? kOfdmSig : kDsssSfd);
  timer_load_ = true;
  timer_value_ = ofdm ? in.cfg.sig_to : in.cfg.sfd_to;
  if (ofdm) {
    hold_off_load_ = true;
    early_loss_ = in.cfg.loss_hold + kLossEarly;
  }
}

void FsmModel::relock(const FsmIn &in, uint32_t bw) {
  next_.cmd_relock = true;
  next_.cmd_relock_bw = bw & 3;
  next_.cmd_stf_ts = in.fb_field_end & kTsMask;
  next_.cmd_ltf_ts = (in.fb_field_end + kLtfAfterStf) & kTsMask;
  relock_done_ = true;
  sigb_wait_ = false;
  if (reg_.state != kRxHold) go(kRxHold);
}

// Reports after the L-SIG of an HT-MF, VHT or HE reception.
bool FsmModel::relock_report(const FsmIn &in) {
  const uint32_t kind = in.fb_kind;
  if (kind != kHtSig && kind != kVhtSigA && kind != kHeSigA && kind != kHeSigB) return false;
  report_used_ = true;
  report_seen_ = true;
  if (!in.fb_ok) {
    count(kCntSigFail);
    exit_reception(in, kSigErr, kIgnore);
    return true;
  }
  switch (kind) {
    case kHtSig:
      relock(in, in.fb_bw);
      break;
    case kVhtSigA:
      count(kCntVht);
      relock(in, in.fb_bw);
      break;
    case kHeSigA:
      count(kCntHe);
      if (in.cfg.color_en && in.cfg.obss_en && in.fb_bss_color != in.cfg.bss_color &&
          stored_p20_ < in.cfg.obss_thresh) {
        count(kCntObss);
        exit_reception(in, kObss, kIgnore);
      } else if (in.fb_format == kHeMu) {
        stored_bw_ = in.fb_bw & 3;
        sigb_wait_ = true;
        timer_load_ = true;
        timer_value_ = in.cfg.sig_to;
      } else {
        relock(in, in.fb_bw);
      }
      break;
    default:
      relock(in, stored_bw_);
      break;
  }
  return true;
}

void FsmModel::step(const FsmIn &in) {
  const FsmConfig &cfg = in.cfg;
  next_ = reg_;
  next_.cmd_init = next_.cmd_coarse = next_.cmd_fine = next_.cmd_relock = false;
  next_.corr_restart = false;
  next_.rx_lock = next_.rx_close = next_.rx_start = next_.rx_end = false;
  next_.cnt_inc = 0;
  next_.swap = false;
  entered_ = timer_load_ = wdog_load_ = flush_load_ = hold_off_load_ = false;
  report_used_ = false;
  nbr_entry_ = false;
  defer_ = false;
  next_.lock_defer_inc = false;
  next_.lock_late_inc = false;

  const uint32_t state = reg_.state;
  const bool fresh_loss = in.evt_loss && loss_armed_;
  const bool accepted = in.fb_valid && stream_open_ && (in.fb_rx_num & 15) == reg_.rx_num;
  // Open question: a settle_done acts from the cycle after its pulse (registered seen flag).
  const bool done_now = in.gcl_settle_done && age_ > 0;
  const bool done = done_seen_;
  // a rise in IGNORE counts only CAP_MARGIN above the capture reference
  const bool cap_rise = in.evt_rise && in.p20_dbm - cap_ref_ >= in.cfg.cap_margin;
  // RIFS run, against the level stored before a lock of this cycle
  const int rifs_diff = in.p20_dbm - stored_p20_;
  const bool rifs_near = (rifs_diff < 0 ? -rifs_diff : rifs_diff) <= static_cast<int>(cfg.rifs_range);
  const uint32_t rifs_run = rifs_run_;
  const bool rifs_clean =
      ts_diff(in.ts_now, (end_minus1_ + 1) & kTsMask) >= static_cast<int>(32 * in.short_win + kRifsCleanBase);

  if (in.gcl_relock_late) count(kCntLateRelock);
  if (in.enable && !prev_enable_) flush_load_ = true;

  if (!in.enable) {
    if (state != kInit) exit_reception(in, kDisable, kInit);
    next_.pd_busy = false;
  } else if (swap_now(in)) {
    flush_load_ = true;
    go(kInit);
  } else {
    switch (state) {
      case kInit:
        go(kSettle);
        next_.cmd_init = true;
        break;

      case kSettle:
        if (done && flush_ == 0) {
          go(kListen);
          next_.corr_restart = true;
        }
        break;

      case kListen:
        if (in.evt_sat) {
          load_watchdog(in);
          enter_coarse(in, false);
        } else if (in.evt_detect || in.evt_rise) {
          load_watchdog(in);
          enter_fine(kCount);
        }
        break;

      case kCoarse:
        if (fresh_loss) {
          go(kInit);
        } else if (wdog_ == 0) {
          count(kCntWatchdog);
          exit_reception(in, kTimeout, kIgnore);
        } else if (past_deadline(in)) {
          next_.lock_late_inc = true;
          exit_reception(in, kTimeout, kIgnore);
        } else if (done) {
          if (in.evt_sat) {
            enter_coarse(in, true);
          } else if (in.short_full) {
            enter_fine(kLoop);
            next_.cmd_fine = true;
          }
        }
        break;

      case kFine:
      case kClassify:
        if (fresh_loss) {
          go(kInit);
        } else if (wdog_ == 0) {
          count(kCntWatchdog);
          exit_reception(in, kTimeout, kIgnore);
        } else if (past_deadline(in)) {
          next_.lock_late_inc = true;
          exit_reception(in, kTimeout, kIgnore);
        } else if (in.evt_sat && in.gcl_step < 3) {
          // coarse step 1 starts a new acquisition, a later step belongs to the running one
          if (in.gcl_step == 0) load_watchdog(in);
          enter_coarse(in, false);
        } else if (state == kClassify || fine_mode_ == kLoop) {
          if (in.gcl_settled && !reg_.cmd_fine) lock_rules(in);
        } else {
          // Open question: the 16 pulses are those before the decision cycle.
          const uint32_t seen = sv_count_;
          if ((fine_mode_ == kFull || seen >= cfg.fine_wait) && in.short_full) {
            fine_mode_ = kLoop;
            next_.cmd_fine = true;
          }
        }
        break;

      case kOfdmSig:
        if (reg_.rx_open && end_reached(in)) {
          normal_end(in);
        } else if (in.evt_loss && (hold_off_ == 0 || report_seen_ || since_lock_ < early_loss_)) {
          exit_reception(in, kLoss, kInit);
        } else if (timer_ == 0) {
          count(kCntTimeout);
          exit_reception(in, kTimeout, kIgnore);
        } else if (accepted && !reg_.rx_open) {
          const bool lsig = in.fb_kind == kLsig;
          const bool gf = in.fb_kind == kHtSig && in.fb_format == kHtGf;
          if (lsig || gf) {
            report_used_ = true;
            report_seen_ = true;
            if (!in.fb_ok) {
              count(kCntSigFail);
              exit_reception(in, kSigErr, kIgnore);
            } else {
              next_.rx_start = true;
              next_.rx_open = true;
              count(kCntRxStart);
              store_end(in.fb_ppdu_end);
              const uint32_t f = in.fb_format;
              if (gf) {
                count(kCntHt);
                relock_done_ = true;  // no STF follows an HT-GF HT-SIG
                go(kRxHold);
              } else if (f == kHtMf || f == kVht || f == kHeSu || f == kHeErSu || f == kHeMu) {
                if (f == kHtMf) count(kCntHt);
                timer_load_ = true;
                timer_value_ = cfg.sig_to;
              } else {
                count(kCntLegacy);
                go(kRxHold);
              }
            }
          }
        } else if (accepted) {
          relock_report(in);
        }
        break;

      case kRxHold:
        if (end_reached(in)) {
          normal_end(in);
        } else if (in.evt_loss) {
          exit_reception(in, kLoss, kInit);
        } else if (accepted && is_ofdm_ && !relock_done_) {
          relock_report(in);
        }
        break;

      case kDsssSfd:
      case kDsssHdr:
        if (in.evt_loss) {
          exit_reception(in, kLoss, kInit);
        } else if (timer_ == 0) {
          count(kCntTimeout);
          exit_reception(in, kTimeout, kIgnore);
        } else if (accepted && in.fb_kind == (state == kDsssSfd ? kSfd : kHdr)) {
          report_used_ = true;
          if (!in.fb_ok) {
            count(kCntSigFail);
            exit_reception(in, kSigErr, kIgnore);
          } else if (state == kDsssSfd) {
            go(kDsssHdr);
            timer_load_ = true;
            timer_value_ = cfg.hdr_to;
          } else {
            next_.rx_start = true;
            next_.rx_open = true;
            count(kCntDsss);
            count(kCntRxStart);
            store_end(in.fb_ppdu_end);
            go(kRxHold);
          }
        }
        break;

      case kRifs:
        if (in.evt_loss) {
          go(kInit);
        } else if (timer_ == 0 && in.short_valid) {
          if (rifs_near && rifs_run >= in.short_win + kRifsRunExtra - 1 && rifs_clean) {
            // the window of the match holds the new packet alone, so its reading sets the fine gain
            count(kCntRifs);
            load_watchdog(in);
            enter_fine(kLoop);
            next_.cmd_fine = true;
          } else if (rifs_samples_ + 1 >= std::max(cfg.rifs_win, 1u) && !rifs_near) {  // 0 acts as 1
            go(kInit);
          }
          if (rifs_samples_ < 31) ++rifs_samples_;
        }
        break;

      case kIgnore:
        if (in.evt_loss) {
          go(kInit);
        } else if (end_reached(in) || timer_ == 0) {
          go(kInit);
        } else if (nbr_ignore_ && in.evt_nbr_quiet) {
          go(kInit);
        } else if (in.evt_sat && !prev_sat_ && in.gcl_step < 3) {
          load_watchdog(in);
          enter_coarse(in, false);
        } else if (cap_rise && !prev_cap_rise_) {
          load_watchdog(in);
          enter_fine(kCount);
          next_.corr_restart = true;
        }
        break;

      default:
        go(kInit);
        break;
    }
  }

  if (in.fb_valid && !report_used_) count(kCntStale);

  // TIMERS
  if (timer_load_)
    timer_ = timer_value_;
  else if (timer_ > 0)
    --timer_;
  if (wdog_load_)
    wdog_ = wdog_value_;
  else if (wdog_ > 0)
    --wdog_;
  if (flush_load_)
    flush_ = cfg.flush;
  else if (flush_ > 0)
    --flush_;
  if (hold_off_load_)
    hold_off_ = kHoldOffBase + cfg.decode_max;
  else if (hold_off_ > 0)
    --hold_off_;
  if (hold_off_load_)
    since_lock_ = 0;
  else if (since_lock_ < 0xFFFFFFF)
    ++since_lock_;

  // ENTRY STATE
  if (entered_) {
    age_ = 0;
    done_seen_ = false;
    sv_count_ = 0;
  } else {
    if (age_ < 0xFFFFFFF) ++age_;
    if (done_now) done_seen_ = true;
    if (in.short_valid && sv_count_ < 0xFFFF) ++sv_count_;
  }

  // IGNORE LOSS LEVEL from the reference of this cycle, then the reference
  next_.ign_loss_dbm = std::max(ign_ref_ - in.cfg.ign_drop, kLevelMin);
  const int ign_ref_before = ign_ref_;
  if (wdog_load_)
    ign_ref_ = kLevelMin;
  else if (in.short_valid && in.short_full && !in.gcl_settle_busy && in.p20_dbm > ign_ref_)
    ign_ref_ = in.p20_dbm;
  if (state != kIgnore) cap_ref_ = ign_ref_;

  if (in.short_valid) rifs_run_ = rifs_near ? std::min(rifs_run_ + 1, kRifsRunMax) : 0;

  if (!in.evt_loss)
    loss_armed_ = true;
  else if (state != kCoarse && state != kFine && state != kClassify)
    loss_armed_ = false;

  next_.cmd_hold = hold_state(next_.state);

  // DC loop held while a packet is acquired, up to two cycles after cmd_fine
  const bool acquire = next_.state == kCoarse || (next_.state == kFine && fine_mode_ != kLoop);
  next_.dc_hold = in.enable && (acquire || next_.cmd_fine || reg_.cmd_fine || fine_tail_);
  next_.dc_restore = next_.dc_hold && !reg_.dc_hold;
  fine_tail_ = reg_.cmd_fine;
  prev_enable_ = in.enable;
  prev_sat_ = in.evt_sat;
  prev_cap_rise_ = cap_rise;
  nbr_ignore_ = nbr_entry_ || (nbr_ignore_ && next_.state == kIgnore);
  // NEIGHBOUR LEVEL
  // The lock decision reads the comparison registered from the level and reference of the cycle before.
  nbr_over_ = !wdog_load_ && nbr_level_ - ign_ref_before > in.cfg.nbr_margin;
  // The level comes two cycles after its update, so whether the update followed the start is carried along.
  const bool acquiring = state == kCoarse || state == kFine || state == kClassify;
  if (wdog_load_)
    nbr_level_ = kLevelMin;
  else if (in.evt_nbr_take && nbr_after_[1] && acquiring)
    nbr_level_ = std::max(nbr_level_, in.evt_nbr_level);
  nbr_after_[1] = !wdog_load_ && nbr_after_[0];
  nbr_after_[0] = !wdog_load_ && in.short_valid;
  reg_ = next_;
}

}  // namespace ctl
}  // namespace gdf
