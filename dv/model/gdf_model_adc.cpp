#include "gdf_model.h"

#include <algorithm>

namespace gdf {

void AdcModel::reset() {
  out_ = AdcOut();
  // the reset content of stage 1 is no sample at all, so it gives no invalid pulse
  s1_valid_ = s1_clip_ = s1_invalid_ = false;
  s1_x_[0] = s1_x_[1] = 0;
  acc_[0] = acc_[1] = 0;
  snap_new_[0] = snap_new_[1] = snap_old_[0] = snap_old_[1] = 0;
  snap_count_ = 0;
  acq_count_ = 0;
  acq_log2_ = 8;
  acq_sum_[0] = acq_sum_[1] = 0;
  acq_load_ = false;
  held_samples_ = 0;
  hist_.fill(0);
  hist_pos_ = 0;
  count_ = 0;
}

void AdcModel::step(const AdcConfig &cfg, bool clear, bool valid, int adc_i, int adc_q,
                    bool dc_freeze, bool dc_restore, bool settling, bool settle_end, bool gain_hold) {
  // ACQUISITION AFTER A SETTLE, the mean of 2^n samples (n of the acquisition's start, 8 to 10)
  // loaded in the cycle after the last
  const bool load = acq_load_;
  const int64_t scale = int64_t{1} << (16 - acq_log2_);
  const std::array<int64_t, 2> mean = {acq_sum_[0] * scale, acq_sum_[1] * scale};
  const bool settle_clear = cfg.dc_en && cfg.dc_acq && settling;

  if (!cfg.dc_en || !cfg.dc_acq) {
    acq_count_ = 0;
    acq_load_ = false;
  } else if (settle_end) {
    acq_log2_ = std::min(std::max(cfg.acq_log2, 8u), 10u);
    acq_count_ = 1u << acq_log2_;
    acq_sum_ = {0, 0};
    acq_load_ = false;
  } else if (acq_count_ != 0 && (settling || !s1_valid_ || s1_clip_)) {
    acq_count_ = 0;
    acq_load_ = false;
  } else if (acq_count_ != 0) {
    acq_load_ = acq_count_ == 1;
    --acq_count_;
    acq_sum_[0] += s1_x_[0];
    acq_sum_[1] += s1_x_[1];
  } else {
    acq_load_ = false;
  }

  // SAVED ESTIMATES, one every 512 cycles, the older one restored
  const bool snap_take = snap_count_ == 0;
  snap_count_ = (snap_count_ + 1) & 511;
  std::array<int64_t, 2> saved = snap_old_;
  for (int rail = 0; rail < 2; ++rail) {
    if (settle_clear) {
      snap_new_[rail] = snap_old_[rail] = 0;
    } else if (load) {
      snap_new_[rail] = snap_old_[rail] = mean[rail];
    } else if (dc_restore) {
      snap_new_[rail] = snap_old_[rail];
    } else if (snap_take) {
      snap_old_[rail] = snap_new_[rail];
      snap_new_[rail] = acc_[rail];
    }
  }

  // STAGE 2 FROM STAGE 1
  // with DC_ACQ the estimate of the acquisition stands while the gain is held
  const bool hold_freeze = cfg.dc_en && cfg.dc_acq && gain_hold;
  AdcOut next;
  unsigned k = cfg.dc_shift & 15;
  for (int rail = 0; rail < 2; ++rail) {
    int64_t a = acc_[rail];
    const int dc = cfg.dc_en ? static_cast<int>((a + 0x8000) >> 16) : 0;  // floor(A + 1/2)
    int y = s1_valid_ ? sat(static_cast<int64_t>(s1_x_[rail]) - dc, 12) : 0;
    (rail ? next.cond_q : next.cond_i) = y;
    // a gain write discards the estimate of the old gain until the acquisition after its settle
    if (!cfg.dc_en || settle_clear)
      acc_[rail] = 0;
    else if (load)
      acc_[rail] = mean[rail];
    else if (dc_restore)
      acc_[rail] = saved[rail];
    else if (s1_valid_ && !s1_clip_ && !dc_freeze && !hold_freeze)  // held on freeze, invalid, clip
      acc_[rail] = a + (static_cast<int64_t>(s1_x_[rail]) << (16 - k)) - (a >> k);
  }
  if (hold_freeze && !settle_clear && !load && !dc_restore && s1_valid_ && !s1_clip_ && !dc_freeze) ++held_samples_;
  next.clip = next.clip_inc = s1_clip_;
  next.invalid_inc = s1_invalid_;
  next.dc_load = acq_load_;

  // CLIP WINDOW
  unsigned w = cfg.clip_win & 0xFF;
  if (w == 0) w = 1;
  if (clear) {
    hist_.fill(0);
    count_ = s1_clip_ ? 1 : 0;
  } else {
    count_ = count_ + (s1_clip_ ? 1 : 0) - hist_[(hist_pos_ - w + 256) & 255];
  }
  hist_[hist_pos_] = s1_clip_;
  hist_pos_ = (hist_pos_ + 1) & 255;
  next.clip_count = count_ & 0xFF;
  out_ = next;

  // STAGE 1
  int xi = sign_extend(static_cast<uint32_t>(adc_i), 12);
  int xq = sign_extend(static_cast<uint32_t>(adc_q), 12);
  s1_valid_ = valid;
  s1_invalid_ = !valid;
  s1_x_[0] = valid ? xi : 0;
  s1_x_[1] = valid ? xq : 0;
  s1_clip_ = valid && (xi == -2048 || xi == 2047 || xq == -2048 || xq == 2047);
}

}  // namespace gdf
