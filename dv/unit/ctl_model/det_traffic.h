#pragma once

#include <array>
#include <cmath>
#include <random>

#include "gdf_ctl_model.h"
#include "tb_common.h"

namespace tb {

// TRAINING PATTERN
// 16 samples of unit variance; returns the largest magnitude of either part.
inline double draw_pattern(std::mt19937_64 &rng, double *pattern_i, double *pattern_q) {
  double peak = 0;
  for (int k = 0; k < 16; ++k) {
    pattern_i[k] = std::normal_distribution<double>(0, 1)(rng);
    pattern_q[k] = std::normal_distribution<double>(0, 1)(rng);
    peak = std::max(peak, std::max(std::fabs(pattern_i[k]), std::fabs(pattern_q[k])));
  }
  return peak;
}

// One 4-bit template entry of a pattern sample, the peak at 7.
inline uint8_t template_entry(double i, double q, double peak) {
  const int ti = static_cast<int>(std::lround(i / peak * 7));
  const int tq = static_cast<int>(std::lround(q / peak * 7));
  return static_cast<uint8_t>((ti & 0xF) | ((tq & 0xF) << 4));
}

// DETECTOR INPUTS
// The ports that gdf_ofd and gdf_dss share.
template <typename Dut>
inline void drive_common(Dut &d, const gdf::ctl::DetIn &in) {
  d.enable = in.enable;
  d.clear = in.clear;
  d.restart = in.restart;
  d.cfg_chain_mask = in.chain_mask;
  d.meas_valid = in.meas_valid;
  uint64_t mi = 0, mq = 0;
  uint32_t rho = 0, settling = 0;
  for (int c = 0; c < 4; ++c) {
    mi = put64(mi, 16 * c, 16, static_cast<uint32_t>(in.meas_i[c]) & 0xFFFF);
    mq = put64(mq, 16 * c, 16, static_cast<uint32_t>(in.meas_q[c]) & 0xFFFF);
    rho |= (in.rho[c] & 0xFF) << (8 * c);
    settling |= (in.settling[c] ? 1u : 0u) << c;
  }
  d.meas_p20_i = chains_only(mi, 16);
  d.meas_p20_q = chains_only(mq, 16);
  d.rho = chains_only(rho, 8);
  d.settling = chains_only(settling, 1);
}

// Measurement leg samples for both detectors: noise, a 16-sample periodic
// training field or Barker-spread symbols, with gain writes and restarts.
class DetTraffic {
 public:
  explicit DetTraffic(std::mt19937_64 &rng) : rng_(rng) {}

  void new_segment(gdf::ctl::DetIn &base) {
    base.chain_mask = chance(rng_, 0.7) ? 0xF : rand_int(rng_, 0, 15);
    base.ofd_win = chance(rng_, 0.6) ? rand_int(rng_, 8, 24) : rand_int(rng_, 0, 63);
    base.ofd_plateau = chance(rng_, 0.7) ? rand_int(rng_, 0, 12) : rand_int(rng_, 0, 63);
    base.ofd_peaks = chance(rng_, 0.8) ? rand_int(rng_, 0, 3) : rand_int(rng_, 0, 15);
    base.ofd_thresh = chance(rng_, 0.8) ? rand_int(rng_, 16, 160) : rand_int(rng_, 0, 255);
    base.ofd_xthresh = chance(rng_, 0.8) ? rand_int(rng_, 16, 160) : rand_int(rng_, 0, 255);
    base.dss_thresh = chance(rng_, 0.8) ? rand_int(rng_, 24, 80) : rand_int(rng_, 0, 255);
    base.dss_syms = chance(rng_, 0.8) ? rand_int(rng_, 0, 5) : rand_int(rng_, 0, 15);
    // own generator, so the other draws stay as they were
    base.ofd_miss = chance(miss_rng_, 0.5) ? 4 : rand_int(miss_rng_, 0, 31);

    // training pattern and its 4-bit template
    const double peak = draw_pattern(rng_, pattern_i_.data(), pattern_q_.data());
    const bool matched = chance(rng_, 0.8);
    for (int k = 0; k < 16; ++k) {
      if (matched) {
        base.ofd_tmpl[k] = template_entry(pattern_i_[k], pattern_q_[k], peak);
      } else {
        const int ti = rand_int(rng_, -8, 7);
        const int tq = rand_int(rng_, -8, 7);
        base.ofd_tmpl[k] = static_cast<uint8_t>((ti & 0xF) | ((tq & 0xF) << 4));
      }
    }
    for (int c = 0; c < gdf::ctl::kChains; ++c) {
      gain_[c] = std::pow(10.0, rand_int(rng_, -12, 0) / 20.0);
      phase_[c] = std::uniform_real_distribution<double>(0, 6.283)(rng_);
      rho_[c] = rand_int(rng_, 0, 90);
    }
    mode_ = 0;
    mode_left_ = rand_int(rng_, 50, 400);
  }

  void next(uint64_t cycle, gdf::ctl::DetIn &in) {
    // control
    in.enable = true;
    if (disable_left_ > 0) {
      --disable_left_;
      in.enable = false;
    } else if (chance(rng_, 1.0 / 30000)) {
      disable_left_ = rand_int(rng_, 1, 20);
    }
    in.restart = chance(rng_, 1.0 / 5000);
    in.clear = chance(rng_, 1.0 / 40000);

    // gain writes
    for (int c = 0; c < gdf::ctl::kChains; ++c) {
      if (settle_left_[c] > 0) --settle_left_[c];
      if (gain_writes_ && chance(rng_, 1.0 / 20000)) {
        settle_left_[c] = rand_int(rng_, rho_only_ ? 0 : 1, 80);
        if (chance(rng_, 0.8)) rho_[c] = std::max(0, std::min(255, static_cast<int>(rho_[c]) + rand_int(rng_, -12, 9)));
      }
      in.settling[c] = settle_left_[c] > 0;
      in.rho[c] = rho_[c];
    }

    // samples
    in.meas_valid = false;
    if (cycle < next_sample_) return;
    next_sample_ = cycle + (chance(rng_, 0.9) ? 16 : rand_int(rng_, 16, 40));
    in.meas_valid = true;
    if (--mode_left_ <= 0) {
      mode_ = rand_int(rng_, 0, 2);
      mode_left_ = mode_ == 0 ? rand_int(rng_, 20, 300) : rand_int(rng_, 100, 600);
      amplitude_ = std::pow(10.0, std::uniform_real_distribution<double>(1.5, 4.0)(rng_));
      noise_ = std::pow(10.0, std::uniform_real_distribution<double>(0.5, 2.5)(rng_));
      if (chance(rng_, 0.05)) amplitude_ = 40000;  // drives the 16-bit clamp
    }
    ++sample_;
    if (sample_ % 20 == 0) symbol_sign_ = chance(rng_, 0.5) ? -symbol_sign_ : symbol_sign_;
    std::normal_distribution<double> noise(0, noise_);
    for (int c = 0; c < gdf::ctl::kChains; ++c) {
      double si = 0, sq = 0;
      if (mode_ == 1) {
        si = pattern_i_[sample_ % 16] * amplitude_;
        sq = pattern_q_[sample_ % 16] * amplitude_;
      } else if (mode_ == 2) {
        static const int kChips[20] = {1, 1, -1, -1, 1, 1, 1, -1, -1, 1, 1, 1, 1, 1, 1, -1, -1, -1, -1, -1};
        si = symbol_sign_ * kChips[sample_ % 20] * amplitude_;
      }
      const double ri = gain_[c] * (si * std::cos(phase_[c]) - sq * std::sin(phase_[c])) + noise(rng_);
      const double rq = gain_[c] * (si * std::sin(phase_[c]) + sq * std::cos(phase_[c])) + noise(rng_);
      in.meas_i[c] = static_cast<int>(std::max(-32768.0, std::min(32767.0, std::round(ri))));
      in.meas_q[c] = static_cast<int>(std::max(-32768.0, std::min(32767.0, std::round(rq))));
    }
  }

 private:
  std::mt19937_64 miss_rng_{0x6d697373ull};
  std::mt19937_64 &rng_;
  std::array<double, 16> pattern_i_{}, pattern_q_{};
  std::array<double, gdf::ctl::kChains> gain_{}, phase_{};
  std::array<uint32_t, gdf::ctl::kChains> rho_{};
  std::array<int, gdf::ctl::kChains> settle_left_{};
  int mode_ = 0;
  int mode_left_ = 0;
  double amplitude_ = 1000;
  double noise_ = 30;
  int disable_left_ = 0;
  uint64_t next_sample_ = 0;
  uint64_t sample_ = 0;
  int symbol_sign_ = 1;

 public:
  bool rho_only_ = true;  // allow a rho change with no settle cycle
  bool gain_writes_ = true;
};

}  // namespace tb
