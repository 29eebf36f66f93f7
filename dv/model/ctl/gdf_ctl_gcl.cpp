#include "gdf_ctl_model.h"

namespace gdf {
namespace ctl {

namespace {

constexpr uint32_t kThetaRead = 19;  // beat of the theta line ahead of v - L

int clamp_index(int value) { return value < 0 ? 0 : (value > 127 ? 127 : value); }

int lna_gain(const GclConfig &cfg, int lna) { return static_cast<int>(cfg.lna_gain[lna & 3] & 0xFF); }

uint32_t rho_of(const GclConfig &cfg, uint32_t index, uint32_t lna) {
  uint32_t rho = index + (cfg.lna_gain[lna & 3] & 0xFF);
  return rho > 255 ? 255 : rho;
}

int loop_step(int error, uint32_t shift) {
  if (shift == 0) return error;
  return (error + (1 << (shift - 1))) >> shift;
}

}  // namespace

void GclModel::reset() {
  out_ = GclOut();
  settle_count_ = 0;
  written_.fill(false);
  fine_valid_[0] = fine_valid_[1] = false;
  fine_ca_.fill(0);
  fine_cd_.fill(0);
  loop_on_.fill(false);
  loop_wait_settle_.fill(false);
  chain_settled_.fill(false);
  run_.fill(0);
  for (auto &pipe : loop_pipe_) pipe = {};
  relock_pending_ = false;
  relock_age_ = 0;
  relock_ltf_ts_ = 0;
}

void GclModel::stop_loops() {
  loop_on_.fill(false);
  loop_wait_settle_.fill(false);
  chain_settled_.fill(false);
  run_.fill(0);
  for (auto &pipe : loop_pipe_) pipe = {};
}

void GclModel::step(const GclIn &in) {
  const GclConfig &cfg = in.cfg;
  const bool run = in.enable && !in.clear;
  GclOut next = out_;

  // PULSES
  next.rfic_strobe.fill(false);
  next.settle_end.fill(false);
  next.settle_done = false;
  next.hist_req = false;
  next.relock_valid = next.relock_done = next.relock_late = false;

  if (!run) {
    next.theta.fill(0);
    next.settling.fill(false);
    next.dc_freeze.fill(false);
    next.settle_busy = false;
    settle_count_ = 0;
    written_.fill(false);
    fine_valid_[0] = fine_valid_[1] = false;
    stop_loops();
    relock_pending_ = false;
    out_ = next;
    return;
  }

  // COMMANDS
  const bool take = !in.cmd_hold;
  const bool init = take && in.cmd_init;
  const bool coarse_cmd = take && !in.cmd_init && in.cmd_coarse;
  const bool coarse = coarse_cmd && out_.step < 3;
  const bool fine = take && !in.cmd_init && !in.cmd_coarse && in.cmd_fine;
  const bool any_cmd = init || coarse || fine;

  // SETTLE COUNTER
  if (settle_count_ == 1) {
    next.settle_done = true;
    for (int n = 0; n < kChains; ++n) next.settle_end[n] = written_[n];
  }
  uint32_t count_next = settle_count_ > 0 ? settle_count_ - 1 : 0;
  bool write_now = false;
  std::array<bool, kChains> strobe_mask{};
  const uint32_t settle_load = cfg.settle == 0 ? 1 : cfg.settle;

  // RELOCK OUTCOME
  // A taken init, coarse or fine command and a new cmd_relock each end the pending relock.
  const bool relock_end = relock_pending_ && (any_cmd || in.cmd_relock);
  const bool relock_apply = relock_pending_ && !relock_end && in.hist_done;
  const uint32_t relock_age = relock_age_ + 1;
  // hist_done is taken up to cycle r + HIST_WAIT + 1 for a cmd_relock in cycle r
  const bool relock_drop =
      relock_pending_ && !relock_end && !in.hist_done && relock_age >= in.cfg.hist_wait + 1;

  // LOOP PIPELINE
  // A relock theta lands next cycle, so the two samples still short of their third cycle are dropped.
  for (int n = 0; n < kChains; ++n) {
    LoopSample &last = loop_pipe_[n][1];
    if (last.valid && !in.cmd_hold && !in.cmd_relock && !any_cmd) {
      next.theta[n] = sat10(out_.theta[n] + last.step);
      if (!chain_settled_[n]) {
        run_[n] = last.within ? (run_[n] < 63 ? run_[n] + 1 : 63) : 0;
        const uint32_t need = cfg.loop_n == 0 ? 1 : cfg.loop_n;
        if (run_[n] >= need) chain_settled_[n] = true;
      }
    }
    loop_pipe_[n][1] = loop_pipe_[n][0];
    if (in.cmd_hold || in.cmd_relock || relock_apply) loop_pipe_[n][1].valid = false;
    LoopSample sample;
    if (in.short_valid && in.short_fill[n] && loop_on_[n] && !in.cmd_hold &&
        (!chain_settled_[n] || cfg.track_en) && active(cfg, n)) {
      const int error = cfg.td - in.p20_dbfs[n] - out_.theta[n];
      const uint32_t shift = chain_settled_[n] ? cfg.loop_small : cfg.loop_large;
      sample.valid = true;
      sample.step = loop_step(error, shift);
      sample.within = (error < 0 ? -error : error) <= static_cast<int>(cfg.loop_dev);
    }
    if (relock_apply) sample.valid = false;
    loop_pipe_[n][0] = sample;
  }

  // LOOP START AFTER SETTLE END
  for (int n = 0; n < kChains; ++n)
    if (loop_wait_settle_[n] && out_.settle_end[n]) {
      loop_wait_settle_[n] = false;
      loop_on_[n] = true;
    }

  // FINE WRITE, THIRD CYCLE
  if (fine_valid_[1] && !any_cmd && !in.cmd_hold) {
    for (int n = 0; n < kChains; ++n) {
      if (!active(cfg, n)) continue;
      const int d = (cfg.ta - fine_ca_[n] + 2) >> 2;
      const int index = static_cast<int>(out_.rfic_index[n]);
      const int lna = static_cast<int>(out_.rfic_lna[n] & 3);
      int index_new = index + d;
      int lna_new = lna;

      // index range exceeded, move the LNA state
      if (index_new < 0 || index_new > 127) {
        const int rho_target = index + d + lna_gain(cfg, lna);
        if (index_new < 0) {
          lna_new = 0;
          for (int s = lna - 1; s >= 0; --s)
            if (lna_gain(cfg, s) <= rho_target) {
              lna_new = s;
              break;
            }
        } else {
          lna_new = 3;
          for (int s = lna + 1; s <= 3; ++s)
            if (rho_target - lna_gain(cfg, s) <= 127) {
              lna_new = s;
              break;
            }
        }
        index_new = clamp_index(rho_target - lna_gain(cfg, lna_new));
      }

      next.theta[n] =
          sat10(cfg.td - fine_cd_[n] - 4 * (index_new + lna_gain(cfg, lna_new) - index - lna_gain(cfg, lna)));
      if (index_new != index || lna_new != lna) {
        next.rfic_index[n] = index_new;
        next.rfic_lna[n] = lna_new;
        if (lna_new != lna) ++fine_lna_moves_;
        next.rho[n] = rho_of(cfg, index_new, lna_new);
        next.rfic_strobe[n] = true;
        strobe_mask[n] = true;
        write_now = true;
        loop_wait_settle_[n] = true;
      } else {
        loop_on_[n] = true;
      }
    }
  }
  fine_valid_[1] = fine_valid_[0] && !any_cmd;
  fine_valid_[0] = fine;
  if (fine) {
    for (int n = 0; n < kChains; ++n) {
      fine_ca_[n] = in.adc_dbfs[n];
      fine_cd_[n] = in.p20_dbfs[n];
    }
  }

  // INIT AND COARSE
  if (init || coarse) {
    const uint32_t step = init ? 0 : out_.step + 1;
    next.step = step;
    for (int n = 0; n < kChains; ++n) {
      next.theta[n] = 0;
      if (!active(cfg, n)) continue;
      next.rfic_index[n] = cfg.step_index[step] & 0x7F;
      next.rfic_lna[n] = cfg.step_lna[step] & 3;
      next.rho[n] = rho_of(cfg, next.rfic_index[n], next.rfic_lna[n]);
      next.rfic_strobe[n] = true;
      strobe_mask[n] = true;
    }
    write_now = true;
  }
  if (any_cmd) stop_loops();

  if (write_now) {
    count_next = settle_load;
    written_ = strobe_mask;
  }
  settle_count_ = count_next;
  next.settle_busy = false;
  for (int n = 0; n < kChains; ++n) {
    next.settling[n] = settle_count_ > 0 && written_[n];
    next.dc_freeze[n] = next.settling[n];
    next.settle_busy = next.settle_busy || next.settling[n];
  }

  // RELOCK
  if (relock_end) relock_pending_ = false;
  if (relock_drop) {
    next.relock_late = true;
    ++relock_drops_;
    relock_pending_ = false;
  }
  if (relock_pending_) relock_age_ = relock_age;
  if (relock_apply) {
    for (int n = 0; n < kChains; ++n)
      if (active(cfg, n)) next.theta[n] = sat10(cfg.td - in.hist_dbfs[n]);
    next.relock_valid = next.relock_done = true;
    // The theta line reads the relock for beat v - L + 19, and every beat has an even TS, so the
    // relock is late when that beat lies past the first even TS at or after the first LTF sample.
    const uint32_t ts_valid = (in.ts_now + 1) & kTsMask;
    const uint32_t ts_late = (ts_valid - kDataLat + kThetaRead) & kTsMask;
    const uint32_t first_beat = (relock_ltf_ts_ + (relock_ltf_ts_ & 1)) & kTsMask;
    if (ts_diff(ts_late, first_beat) > 0) {
      next.relock_late = true;
      next.relock_ts = ts_late;
    } else {
      next.relock_ts = relock_ltf_ts_;
    }
    relock_pending_ = false;
  }
  if (in.cmd_relock) {
    next.hist_req = true;
    next.hist_bw = in.cmd_relock_bw & 3;
    next.hist_ts = in.cmd_stf_ts & kTsMask;
    relock_ltf_ts_ = in.cmd_ltf_ts & kTsMask;
    relock_pending_ = true;
    relock_age_ = 0;
  }

  out_ = next;
}

GclOut GclModel::out(const GclIn &in) const {
  GclOut result = out_;
  bool any = false;
  bool all = true;
  for (int n = 0; n < kChains; ++n) {
    if (!active(in.cfg, n)) continue;
    any = true;
    all = all && chain_settled_[n];
  }
  result.settled = any && all;
  return result;
}

}  // namespace ctl
}  // namespace gdf
