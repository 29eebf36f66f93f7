#include "gdf_ctl_model.h"

#include <algorithm>

namespace gdf {
namespace ctl {

namespace {
// the rise reference is 80 updates back, and two more leave gdf_pwr with windows of the old gain
constexpr uint32_t kRiseWaitMin = 82;
// gdf_pwr from meas_valid to short_valid: the sequencer start, eight leg slots, three engine
// stages, the log converter, the combiner input register, the combiner, the commit and the output
constexpr uint32_t kPwrLogLat = 5;  // PWR_LOG_LAT
constexpr uint32_t kPwrCombLat = 7;  // PWR_COMB_LAT
constexpr uint32_t kPwrShortLat = 1 + 8 + 3 + kPwrLogLat + 1 + kPwrCombLat + 2;  // PWR_SHORT_LAT
constexpr uint32_t kLoadSpan = 15;  // updates from a DC load to the first leg sample after it
constexpr int kLevelMin = -2048;
}  // namespace

void EvtModel::reset() {
  out_ = EvtOut();
  mask_count_ = 0;
  sat1_ = false;
  valid1_ = false;
  qual1_ = ready1_ = det1_ = full1_ = fresh1_ = low1_ = false;
  diff1_ = ref1_ = 0;
  sub1_.fill(0);
  below_ = false;
  hold_count_ = 0;
  nbr_hold_ = 0;
  rise_wait_ = kRiseWaitMin;
  onset_count_ = 0;
  old_ref1_ = near_ref1_ = 0;
  flight_count_ = 0;
  load_count_ = 0;
  level1_ = kLevelMin;
}

void EvtModel::step(const EvtIn &in) {
  const EvtConfig &cfg = in.cfg;
  const bool ok = in.enable && !in.clear;
  EvtOut next = out_;
  next.nbr_take = false;

  // BLANKS: windows from before a write, and windows that hold a DC load
  const bool write_blank = in.gain_write || in.settling || flight_count_ != 0;
  const bool load_blank = in.dc_load || load_count_ != 0;
  const uint32_t win = cfg.short_win < 4 ? 4 : (cfg.short_win > 32 ? 32 : cfg.short_win);

  // SATURATION
  bool hit = false;
  for (int n = 0; n < num_chains_; ++n)
    if (((cfg.chain_mask >> n) & 1) && in.clip_count[n] >= cfg.sat_thresh) hit = true;
  const bool mask = in.gain_write || in.settling || mask_count_ != 0;
  next.sat = sat1_ && ok;
  const bool sat1_next = hit && !mask && ok;

  uint32_t mask_next;
  if (in.clear)
    mask_next = 0;
  else if (in.gain_write || in.settling)
    mask_next = cfg.clip_win + 2;
  else
    mask_next = mask_count_ > 0 ? mask_count_ - 1 : 0;

  // DETECT, RISE AND NEIGHBOUR BLOCK, STAGE 2
  uint32_t nbr_hold_next = nbr_hold_;
  uint32_t onset_next = onset_count_;
  if (!ok) {
    next.detect = next.rise = next.nbr_block = next.nbr_quiet = false;
    next.nbr_level = kLevelMin;
    nbr_hold_next = 0;
    onset_next = 0;
  } else if (valid1_) {
    bool over = false, refill_over = false, over_old = false, near = false;
    const int width = 1 << cfg.bw;
    for (int k = 0; k < width && k < kLegs; ++k) {
      if (static_cast<uint32_t>(k) == cfg.primary) continue;
      if (full1_ && sub1_[k] > ref1_) over = true;
      if (!full1_ && sub1_[k] > ref1_) refill_over = true;
      if (sub1_[k] > old_ref1_) over_old = true;
      if (sub1_[k] > near_ref1_) near = true;
    }
    const bool nbr = over || nbr_hold_ != 0;
    // a neighbour still over the margin in a refilling window restarts a running hold
    const bool again = refill_over && nbr_hold_ != 0;
    nbr_hold_next = (over || again) ? cfg.nbr_hold : (nbr_hold_ != 0 ? nbr_hold_ - 1 : nbr_hold_);
    const bool rise_guard = nbr || over_old || (near && onset_count_ != cfg.onset_wait);
    if (nbr || over_old || !near)
      onset_next = 0;
    else if (onset_count_ != cfg.onset_wait)
      onset_next = onset_count_ + 1;
    int chains = 0;
    for (int n = 0; n < num_chains_; ++n) chains += (cfg.chain_mask >> n) & 1;
    const bool rise = diff1_ >= cfg.rise_thresh + (chains == 1 ? static_cast<int>(cfg.rise_one) : 0);
    next.nbr_block = nbr;
    // a quiet count above the hold acts as the hold
    const uint32_t quiet = std::min(cfg.nbr_quiet, cfg.nbr_hold);
    next.nbr_quiet = !over && nbr_hold_ <= cfg.nbr_hold - quiet;
    // the level of every update the level rule acts on, a refilling one only while a hold runs
    next.nbr_level = level1_;
    next.nbr_take = fresh1_ && (full1_ || nbr_hold_ != 0);
    next.detect = det1_ && qual1_ && !nbr;
    next.rise = rise && qual1_ && ready1_ && !rise_guard;
  }

  // LOSS
  const bool arm = valid1_ && qual1_ && low1_;
  const bool restart = valid1_ && qual1_ && !low1_;
  bool below_next;
  uint32_t hold_next;
  if (!ok || restart || in.gain_write) {
    below_next = false;
    hold_next = 0;
    next.loss = false;
  } else {
    below_next = arm ? true : below_;
    if (!below_)
      hold_next = 0;
    else if (!in.settling && in.short_full && hold_count_ < 65535)
      hold_next = hold_count_ + 1;
    else
      hold_next = hold_count_;
    next.loss = below_ && hold_count_ >= cfg.loss_hold;
  }

  // STAGE 1
  const bool valid1_next = in.short_valid && ok;
  if (valid1_next) {
    qual1_ = in.short_full && !write_blank && !load_blank;
    ready1_ = !in.gain_write && !in.settling && rise_wait_ == 0;
    det1_ = in.p20_dbm >= cfg.det_thresh;
    diff1_ = in.p20_dbm - in.p20_old_dbm;
    ref1_ = in.p20_dbm + cfg.nbr_margin;
    old_ref1_ = in.p20_old_dbm + cfg.nbr_margin;
    near_ref1_ = in.p20_old_dbm + cfg.nbr_margin - cfg.onset_drop;
    sub1_ = in.sub_dbm;
    full1_ = in.short_full;
    fresh1_ = !write_blank;
    level1_ = kLevelMin;
    for (int k = 0; k < (1 << cfg.bw) && k < kLegs; ++k)
      if (static_cast<uint32_t>(k) != cfg.primary) level1_ = std::max(level1_, in.sub_dbm[k]);
    low1_ = in.loss_dbm < cfg.loss_thresh || (in.ign_loss_en && in.loss_dbm < in.ign_loss_dbm);
  } else if (!ok) {
    qual1_ = ready1_ = det1_ = full1_ = fresh1_ = low1_ = false;
    diff1_ = ref1_ = old_ref1_ = near_ref1_ = 0;
    level1_ = kLevelMin;
    sub1_.fill(0);
  }
  valid1_ = valid1_next;

  // COUNTER PULSES
  next.cnt_inc = (next.sat && !out_.sat ? 1u : 0u) | (next.detect && !out_.detect ? 2u : 0u) |
                 (next.rise && !out_.rise ? 4u : 0u) | (next.loss && !out_.loss ? 8u : 0u);

  if (!ok || in.gain_write || in.settling || load_blank)
    rise_wait_ = std::max(cfg.rise_wait, kRiseWaitMin);
  else if (in.short_valid && rise_wait_ > 0)
    --rise_wait_;

  if (in.gain_write || in.settling)
    flight_count_ = kPwrShortLat;
  else if (flight_count_ != 0)
    --flight_count_;
  if (in.clear)
    load_count_ = 0;
  else if (in.dc_load)
    load_count_ = win + kLoadSpan;
  else if (in.short_valid && load_count_ != 0)
    --load_count_;

  sat1_ = sat1_next;
  mask_count_ = mask_next;
  below_ = below_next;
  hold_count_ = hold_next;
  nbr_hold_ = nbr_hold_next;
  onset_count_ = onset_next;
  out_ = next;
}

}  // namespace ctl
}  // namespace gdf
