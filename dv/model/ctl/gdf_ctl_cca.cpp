#include "gdf_ctl_model.h"

namespace gdf {
namespace ctl {

void CcaModel::reset() {
  out_ = CcaOut();
  out_.primary_busy = true;
  valid1_ = false;
  diff1_.fill(0);
  busy_.fill(false);
  fresh_ = false;
}

void CcaModel::step(const CcaIn &in) {
  const CcaConfig &cfg = in.cfg;
  const bool force_in = !in.enable || in.clear || !in.long_full;

  // OUTPUTS FROM THE STATES OF THIS CYCLE
  const bool force = force_in || !fresh_;
  const uint32_t width = 1u << cfg.bw;
  CcaOut next;
  next.primary_busy = force ? true : (busy_[cfg.primary & 7] || in.pd_busy);
  next.ed_bitmap = 0;
  for (uint32_t k = 0; k < width && k < kLegs; ++k)
    if (force || busy_[k]) next.ed_bitmap |= 1u << k;
  next.sec20_busy = width >= 2 && (force || busy_[kLegs]);
  next.sec40_busy = width >= 4 && (force || busy_[kLegs + 1]);
  next.sec80_busy = width >= 8 && (force || busy_[kLegs + 2]);

  // STATE UPDATE FROM STAGE 1
  if (force_in) {
    busy_.fill(false);
    fresh_ = false;
  } else if (valid1_) {
    for (int i = 0; i < kStates; ++i) {
      if (diff1_[i] >= 0)
        busy_[i] = true;
      else if (diff1_[i] + static_cast<int>(cfg.hyst) < 0)
        busy_[i] = false;
    }
    fresh_ = true;
  }

  // STAGE 1
  valid1_ = in.long_valid && in.long_full && in.enable && !in.clear;
  if (valid1_) {
    for (int k = 0; k < kLegs; ++k) diff1_[k] = in.ed_dbm[k] - in.cfg.ed_thresh;
    diff1_[kLegs] = in.ed_dbm[(cfg.primary ^ 1) & 7] - cfg.s20_thresh;
    diff1_[kLegs + 1] = in.s40_dbm - cfg.s40_thresh;
    diff1_[kLegs + 2] = in.s80_dbm - cfg.s80_thresh;
  }

  out_ = next;
}

}  // namespace ctl
}  // namespace gdf
