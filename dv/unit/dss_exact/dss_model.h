#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdlib>

namespace dssx {

constexpr int kChains = 4;
constexpr int kTaps = 20;
constexpr int kLag = 20;
constexpr int kBins = 20;

// Barker-11 chips resampled to 20 taps, h[0..19]
constexpr int kTap[kTaps] = {1, 1, -1, -1, 1, 1, 1, -1, -1, 1, 1, 1, 1, 1, 1, -1, -1, -1, -1, -1};

// Settle mask of the detector notes
constexpr int kMeasLat = 130;            // GDF_MEAS_LAT
constexpr int kLead = kMeasLat - 41;     // first event to first tainted arrival
constexpr int kTail = kMeasLat + 40;     // last event to last tainted arrival
constexpr int kFresh = 15;               // restart to first event that blanks the lead
constexpr int kGain[6] = {4096, 4596, 5157, 5786, 6492, 7284};  // round(4096 x 10^(r/20))

// One chain's mask, run every cycle: whether a sample arriving now is tainted, and its gain.
class SettleMask {
 public:
  struct Result {
    bool tainted = false;
    int gain = 0;
  };

  Result cycle(bool settling, int rho, bool flush) {
    Result out;
    bool event = settling || rho != prev_rho_;
    bool start = event && tail_ == 0;
    bool near_flush = since_flush_ < kFresh;
    bool blank = tail_ != 0 && lead_ == 0;
    out.gain = start ? prev_rho_ : (lead_ != 0 ? old_rho_ : rho);
    out.tainted = blank || fresh_ || (start && near_flush);
    if ((start && (flush || near_flush)) || (flush && lead_ != 0))
      fresh_ = true;
    else if (lead_ == 0)
      fresh_ = false;
    if (start) {
      old_rho_ = prev_rho_;
      lead_ = kLead - 1;
    } else if (lead_ > 0) {
      --lead_;
    }
    if (event)
      tail_ = kTail;
    else if (tail_ > 0)
      --tail_;
    since_flush_ = flush ? 0 : std::min(since_flush_ + 1, kFresh);
    prev_rho_ = rho;
    return out;
  }

 private:
  int lead_ = 0;
  int tail_ = 0;
  int since_flush_ = kFresh;
  bool fresh_ = false;
  int prev_rho_ = 0;
  int old_rho_ = 0;
};

// Sample x taken at gain g referred to gain ref, 6 dB taken as exactly 2
inline int refer(int x, int ref, int g) {
  int d = std::min(std::max(ref - g, -48), 47);
  int u = d + 48;
  int q = (u * 171) >> 10;
  int r = u - 6 * q;
  int k = 20 - q;
  int64_t v = (static_cast<int64_t>(x) * kGain[r] + (int64_t(1) << (k - 1))) >> k;
  return static_cast<int>(std::min<int64_t>(std::max<int64_t>(v, -32768), 32767));
}

struct Config {
  int mask = 0xF;
  int thresh = 48;
  int syms = 4;
  int num_chains = kChains;
};

class DssModel {
 public:
  Config cfg;

  void restart() {
    for (int c = 0; c < kChains; ++c) {
      for (int k = 0; k < kTaps; ++k) x_i_[c][k] = x_q_[c][k] = 0;
      for (int k = 0; k <= kLag; ++k) yt_i_[c][k] = yt_q_[c][k] = 0;
    }
    for (auto& b : bin_) b = 0;
    count_ = 0;
    for (int c = 0; c < kChains; ++c) {
      run_[c] = 0;
      ref_valid_[c] = false;
      ref_[c] = 0;
    }
    sum_ = 0;
    peak_ = 0;
    peak_index_ = 0;
    symbol_valid_ = false;
    symbols_ = 0;
    previous_index_ = 0;
    detect_ = false;
  }

  // One sample of every chain with the gain and taint its mask gave in the sample's cycle
  void sample(const int16_t* in_i, const int16_t* in_q, const SettleMask::Result* mask) {
    int active = 0;
    bool z_valid = true;
    for (int c = 0; c < cfg.num_chains; ++c) {
      bool on = (cfg.mask >> c) & 1;
      active += on;
      run_[c] = mask[c].tainted ? 0 : std::min(run_[c] + 1, 127);
      if (on && run_[c] < 40) z_valid = false;
    }

    uint64_t total = 0;
    for (int c = 0; c < kChains; ++c) {
      // gain reference from the first clean sample since the restart
      if (!mask[c].tainted && !ref_valid_[c]) {
        ref_valid_[c] = true;
        ref_[c] = mask[c].gain;
      }
      int ref = ref_valid_[c] ? ref_[c] : mask[c].gain;

      // filter history of referred samples, newest last
      for (int k = 0; k < kTaps - 1; ++k) {
        x_i_[c][k] = x_i_[c][k + 1];
        x_q_[c][k] = x_q_[c][k + 1];
      }
      x_i_[c][kTaps - 1] = refer(in_i[c], ref, mask[c].gain);
      x_q_[c][kTaps - 1] = refer(in_q[c], ref, mask[c].gain);
      int64_t y_i = 0, y_q = 0;
      for (int j = 0; j < kTaps; ++j) {
        y_i += kTap[j] * x_i_[c][j];
        y_q += kTap[j] * x_q_[c][j];
      }

      // lag line of yt, yt[n-20] at index 0
      for (int k = 0; k < kLag; ++k) {
        yt_i_[c][k] = yt_i_[c][k + 1];
        yt_q_[c][k] = yt_q_[c][k + 1];
      }
      yt_i_[c][kLag] = floor_shift(y_i, 3);
      yt_q_[c][kLag] = floor_shift(y_q, 3);

      int64_t a = yt_i_[c][kLag], b = yt_q_[c][kLag];
      int64_t d_i = yt_i_[c][0], d_q = yt_q_[c][0];
      int64_t z_i = a * d_i + b * d_q;
      int64_t z_q = b * d_i - a * d_q;
      uint64_t mag_i = static_cast<uint64_t>(std::llabs(z_i));
      uint64_t mag_q = static_cast<uint64_t>(std::llabs(z_q));
      uint64_t mag = std::max(mag_i, mag_q) + (std::min(mag_i, mag_q) >> 1);
      if (c < cfg.num_chains && ((cfg.mask >> c) & 1)) total += mag;
    }

    // bins
    int b = static_cast<int>(count_ % kBins);
    bool visit_valid = active > 0 && z_valid;
    if (visit_valid) bin_[b] = bin_[b] - (bin_[b] >> 2) + total;

    // symbol statistics
    if (b == 0) {
      sum_ = bin_[0];
      peak_ = bin_[0];
      peak_index_ = 0;
      symbol_valid_ = visit_valid;
    } else {
      sum_ += bin_[b];
      if (bin_[b] > peak_) {
        peak_ = bin_[b];
        peak_index_ = b;
      }
      symbol_valid_ = symbol_valid_ && visit_valid;
    }

    if (b == kBins - 1 && symbol_valid_) {
      unsigned __int128 lhs = static_cast<unsigned __int128>(peak_) * 320;
      unsigned __int128 rhs = static_cast<unsigned __int128>(cfg.thresh) * sum_;
      bool pass = lhs >= rhs && sum_ > 0;
      int distance = std::abs(peak_index_ - previous_index_);
      distance = std::min(distance, kBins - distance);
      bool stable = distance <= 1;
      if (!pass) {
        symbols_ = 0;
      } else {
        symbols_ = (stable && symbols_ > 0) ? std::min(symbols_ + 1, 15) : 1;
        previous_index_ = peak_index_;
      }
    }

    int needed = std::max(cfg.syms, 1);
    if (symbols_ >= needed) detect_ = true;
    ++count_;
  }

  bool detect() const { return detect_; }
  long count() const { return count_; }
  int symbols() const { return symbols_; }
  uint64_t peak() const { return peak_; }
  uint64_t sum() const { return sum_; }

 private:
  static int64_t floor_shift(int64_t v, int s) { return v >= 0 ? v >> s : -((-v + (1LL << s) - 1) >> s); }

  int64_t x_i_[kChains][kTaps] = {};
  int64_t x_q_[kChains][kTaps] = {};
  int64_t yt_i_[kChains][kLag + 1] = {};
  int64_t yt_q_[kChains][kLag + 1] = {};
  uint64_t bin_[kBins] = {};
  long count_ = 0;
  int run_[kChains] = {};
  bool ref_valid_[kChains] = {};
  int ref_[kChains] = {};
  uint64_t sum_ = 0;
  uint64_t peak_ = 0;
  int peak_index_ = 0;
  bool symbol_valid_ = false;
  int symbols_ = 0;
  int previous_index_ = 0;
  bool detect_ = false;
};

}  // namespace dssx
