#include "gdf_ctl_model.h"

#include <algorithm>

namespace gdf {
namespace ctl {

namespace {

constexpr uint32_t kMeasLat = 130;  // GDF_MEAS_LAT
constexpr uint32_t kLead = kMeasLat - 41;  // DET_LEAD
constexpr uint32_t kTail = kMeasLat + 40;  // DET_TAIL
constexpr uint32_t kFresh = 15;  // DET_FRESH
constexpr int kOfdLatency = 17;  // decision registers update at the end of cycle 17
constexpr int kDssLatency = 16;
constexpr int kGain[6] = {4096, 4596, 5157, 5786, 6492, 7284};
constexpr int kBarkerTaps[20] = {1, 1, -1, -1, 1, 1, 1, -1, -1, 1, 1, 1, 1, 1, 1, -1, -1, -1, -1, -1};

int bit_length(uint64_t value) {
  int bits = 0;
  while (value) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

int sat16(int64_t value) { return value > 32767 ? 32767 : (value < -32768 ? -32768 : static_cast<int>(value)); }

int nibble(uint32_t value) { return sx(value & 0xF, 4); }

int64_t abs64(int64_t value) { return value < 0 ? -value : value; }

// Sample taken at gain g referred to gain ref: 10^((ref - g)/20) with 6 dB as exactly 2.
int refer(int x, uint32_t ref, uint32_t g) {
  int d = static_cast<int>(ref) - static_cast<int>(g);
  d = d < -48 ? -48 : (d > 47 ? 47 : d);
  const int u = d + 48;
  const int q = (u * 171) >> 10;
  const int r = u - 6 * q;
  const int k = 20 - q;
  return sat16((int64_t(x) * kGain[r] + (int64_t(1) << (k - 1))) >> k);
}

}  // namespace

// SETTLE MASK

void SettleMask::reset() { *this = SettleMask(); }

SettleMask::Result SettleMask::update(bool settling, uint32_t rho, bool flush) {
  Result result;
  const bool event = settling || rho != prev_rho_;
  const bool start = event && tail_ == 0;
  const bool near_flush = flush || since_flush_ < kFresh;
  const bool blanked = lead_ == 0 && tail_ != 0;

  if (start)
    result.gain = prev_rho_;
  else if (lead_ != 0)
    result.gain = old_rho_;
  else
    result.gain = rho;
  result.tainted = blanked || fresh_ || (start && near_flush);

  // fresh flag
  if ((start && near_flush) || (flush && lead_ != 0))
    fresh_ = true;
  else if (lead_ == 0)
    fresh_ = false;

  // counters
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
  since_flush_ = flush ? 1 : (since_flush_ < kFresh ? since_flush_ + 1 : kFresh);
  prev_rho_ = rho;
  return result;
}

// OFDM DETECTOR

void OfdModel::reset() {
  cycle_ = 0;
  processed_ = 0;
  for (auto &m : mask_) m.reset();
  clear_state();
}

void OfdModel::clear_state() {
  for (auto &c : chain_) c = Chain();
  pending_count_ = 0;
  n_ = 0;
  plateau_run_ = 0;
  peak_chain_.fill(0);
  peak_age_ = 31;
  detect_ = false;
}

void OfdModel::process(const Captured &sample, const DetIn &in) {
  const uint32_t win = in.ofd_win == 0 ? 1 : in.ofd_win;
  const uint32_t plateau_need = in.ofd_plateau == 0 ? 1 : in.ofd_plateau;
  const uint32_t peaks_need = in.ofd_peaks == 0 ? 1 : in.ofd_peaks;
  const uint64_t n = n_;
  const int slot = static_cast<int>(n % 64);

  int active = 0;
  int64_t cs_i = 0, cs_q = 0;
  uint64_t p1s = 0, p2s = 0, p16s = 0, x2s = 0;
  uint32_t vs = 0;
  bool evaluable_all = true;
  bool all_new = true;  // a new term entered the window of every active chain

  int64_t energy = 0;
  for (int k = 0; k < 16; ++k) {
    const int ti = nibble(in.ofd_tmpl[k]);
    const int tq = nibble(in.ofd_tmpl[k] >> 4);
    energy += ti * ti + tq * tq;
  }

  for (int c = 0; c < num_chains_; ++c) {
    Chain &ch = chain_[c];

    // clean run and gain reference
    const bool clean = !sample.tainted[c];
    ch.run = clean ? (ch.run < 127 ? ch.run + 1 : 127) : 0;
    if (clean && !ch.ref_valid) {
      ch.ref_valid = true;
      ch.ref = sample.gain[c];
    }
    const int ref = ch.ref_valid ? static_cast<int>(ch.ref) : static_cast<int>(sample.gain[c]);
    int d = ref - static_cast<int>(sample.gain[c]);
    d = d < -48 ? -48 : (d > 47 ? 47 : d);
    const int u = d + 48;
    const int q = (u * 171) >> 10;
    const int r = u - 6 * q;
    const int k = 20 - q;
    const int64_t round = int64_t(1) << (k - 1);
    const int si = sat16((int64_t(sample.x_i[c]) * kGain[r] + round) >> k);
    const int sq = sat16((int64_t(sample.x_q[c]) * kGain[r] + round) >> k);
    ch.s_i[slot] = si;
    ch.s_q[slot] = sq;

    // lag term, valid when both samples are clean whatever lies between; a tainted s[n-16] is
    // replaced by a clean s[n-32]
    ch.clean[slot] = clean;
    const bool near = n >= 16 && clean && ch.clean[(n - 16) % 64];
    const bool far = n >= 32 && clean && !ch.clean[(n - 16) % 64] && ch.clean[(n - 32) % 64];
    const bool valid = near || far;
    ch.valid[slot] = valid;
    if (n >= 16) {
      const int lag = static_cast<int>((n - (far ? 32 : 16)) % 64);
      const int64_t bi = ch.s_i[lag], bq = ch.s_q[lag];
      ch.c_i[slot] = int64_t(si) * bi + int64_t(sq) * bq;
      ch.c_q[slot] = int64_t(sq) * bi - int64_t(si) * bq;
      ch.p2[slot] = bi * bi + bq * bq;
    } else {
      ch.c_i[slot] = ch.c_q[slot] = ch.p2[slot] = 0;
    }
    ch.p1[slot] = int64_t(si) * si + int64_t(sq) * sq;

    if (!(c < num_chains_ && ((in.chain_mask >> c) & 1))) continue;
    ++active;
    if (!valid) all_new = false;

    // window sums over valid terms
    for (uint32_t j = 0; j < win && j <= n; ++j) {
      const int idx = static_cast<int>((n - j) % 64);
      if (!ch.valid[idx]) continue;
      cs_i += ch.c_i[idx];
      cs_q += ch.c_q[idx];
      p1s += static_cast<uint64_t>(ch.p1[idx]);
      p2s += static_cast<uint64_t>(ch.p2[idx]);
      ++vs;
    }

    // template, tainted samples taken as zero
    int64_t xi = 0, xq = 0;
    int clean_taps = 0;
    for (int t = 0; t < 16; ++t) {
      if (n < static_cast<uint64_t>(15 - t)) continue;
      const int idx = static_cast<int>((n - 15 + t) % 64);
      if (!ch.clean[idx]) continue;
      ++clean_taps;
      const int ti = nibble(in.ofd_tmpl[t]);
      const int tq = nibble(in.ofd_tmpl[t] >> 4);
      xi += int64_t(ti) * ch.s_i[idx] + int64_t(tq) * ch.s_q[idx];
      xq += int64_t(ti) * ch.s_q[idx] - int64_t(tq) * ch.s_i[idx];
      p16s += uint64_t(int64_t(ch.s_i[idx]) * ch.s_i[idx] + int64_t(ch.s_q[idx]) * ch.s_q[idx]);
    }
    x2s += uint64_t(xi * xi + xq * xq);
    const int miss = static_cast<int>(std::min(in.ofd_miss, 16u));
    if (n < 15 || clean_taps < 16 - miss) evaluable_all = false;
  }

  // plateau test
  // A sample without a new term on every active chain, or with fewer than half the window
  // terms valid, holds the run. Partly valid windows are judged at the raised threshold
  // because a correlation of few terms spreads widely.
  const uint32_t need = win * static_cast<uint32_t>(active);
  const bool plateau_eval = active > 0 && all_new && 2 * vs >= need;
  bool plateau = false;
  double plateau_margin = 0, peak_margin = 0;
  const uint32_t base = active == 1 ? in.ofd_thresh_one : in.ofd_thresh;
  const uint32_t thresh = vs < need ? 128 + base / 2 : base;
  if (plateau_eval) {
    const int b = bit_length(p1s | p2s);
    const int sp = b > 16 ? b - 16 : 0;
    const int64_t p1 = static_cast<int64_t>(p1s >> sp), p2 = static_cast<int64_t>(p2s >> sp);
    const int64_t ci = cs_i >> sp, cq = cs_q >> sp;
    plateau = p1s != 0 && p2s != 0 &&
              static_cast<__int128>(256) * (ci * ci + cq * cq) >=
                  static_cast<__int128>(thresh) * p1 * p2;
    plateau_run_ = plateau ? (plateau_run_ < 63 ? plateau_run_ + 1 : 63) : 0;
    plateau_margin = 256.0 * double(ci * ci + cq * cq) / (double(thresh) * double(p1) * double(p2) + 1e-9);
  }

  // template test
  const bool template_eval = active > 0 && evaluable_all;
  bool peak = false;
  if (template_eval) {
    const int bx = bit_length(p16s);
    const int shift = bx > 18 ? bx - 18 : 0;
    const uint64_t p16 = p16s >> shift, x2 = x2s >> shift;
    peak = p16s != 0 && static_cast<__int128>(256) * x2 >=
                            static_cast<__int128>(in.ofd_xthresh) * energy * static_cast<__int128>(p16);
    peak_margin = 256.0 * double(x2) / (double(in.ofd_xthresh) * double(energy) * double(p16) + 1e-9);
  }
  const int line = static_cast<int>(n % 16);
  const uint32_t older = peak_chain_[line];
  uint32_t entry = older;
  if (template_eval) entry = peak ? (older + 1 < 15 ? older + 1 : 15) : 0;
  peak_chain_[line] = entry;
  const bool hit = template_eval && peak && entry >= peaks_need;
  peak_age_ = hit ? 0 : (peak_age_ < 31 ? peak_age_ + 1 : 31);

  if (plateau_run_ >= plateau_need && peak_age_ <= 15) detect_ = true;
  trace = {n, plateau_eval, plateau, template_eval, peak, plateau_run_, entry, peak_age_, vs, chain_[0].run,
           plateau_margin, peak_margin, cs_i, cs_q, p1s, p2s};
  ++n_;
  ++processed_;
}

void OfdModel::step(const DetIn &in) {
  // settle mask runs every cycle
  const bool flush = !in.enable || in.clear || in.restart;
  std::array<bool, kChains> tainted{};
  std::array<uint32_t, kChains> gain{};
  for (int c = 0; c < kChains; ++c) {
    const SettleMask::Result r = mask_[c].update(in.settling[c], in.rho[c], flush);
    tainted[c] = r.tainted;
    gain[c] = r.gain;
  }

  if (!in.enable || in.clear || in.restart) {
    clear_state();
  } else {
    if (pending_count_ > 0 && pending_[0].due == cycle_) {
      process(pending_[0], in);
      for (int i = 1; i < pending_count_; ++i) pending_[i - 1] = pending_[i];
      --pending_count_;
    }
    if (in.meas_valid && pending_count_ < 4) {
      Captured &sample = pending_[pending_count_++];
      sample.due = cycle_ + kOfdLatency;
      sample.x_i = in.meas_i;
      sample.x_q = in.meas_q;
      sample.gain = gain;
      sample.tainted = tainted;
    }
  }
  ++cycle_;
}

// DSSS DETECTOR

void DssModel::reset() {
  cycle_ = 0;
  for (auto &m : mask_) m.reset();
  clear_state();
}

void DssModel::clear_state() {
  for (auto &c : chain_) c = Chain();
  pending_count_ = 0;
  n_ = 0;
  bin_.fill(0);
  sum_ = peak_ = 0;
  peak_index_ = 0;
  symbol_ok_ = true;
  prev_valid_ = false;
  prev_index_ = 0;
  symbols_ = 0;
  detect_ = false;
}

void DssModel::process(const Captured &sample, const DetIn &in) {
  const uint64_t n = n_;
  const int slot = static_cast<int>(n % 20);
  const uint32_t need = in.dss_syms == 0 ? 1 : in.dss_syms;

  int active = 0;
  bool all_valid = true;
  uint64_t total = 0;
  for (int c = 0; c < num_chains_; ++c) {
    Chain &ch = chain_[c];
    const bool clean = !sample.tainted[c];
    ch.run = clean ? (ch.run < 127 ? ch.run + 1 : 127) : 0;
    if (clean && !ch.ref_valid) {
      ch.ref_valid = true;
      ch.ref = sample.gain[c];
    }
    ch.x_i[slot] = refer(sample.x_i[c], ch.ref_valid ? ch.ref : sample.gain[c], sample.gain[c]);
    ch.x_q[slot] = refer(sample.x_q[c], ch.ref_valid ? ch.ref : sample.gain[c], sample.gain[c]);

    // matched filter over x[n-19..n], zero before the restart
    int64_t yi = 0, yq = 0;
    for (int j = 0; j < 20; ++j) {
      if (n < static_cast<uint64_t>(19 - j)) continue;
      const int idx = static_cast<int>((n - 19 + j) % 20);
      yi += kBarkerTaps[j] * ch.x_i[idx];
      yq += kBarkerTaps[j] * ch.x_q[idx];
    }
    const int64_t ai = yi >> 3, aq = yq >> 3;
    const int64_t bi = ch.yt_i[slot], bq = ch.yt_q[slot];  // yt[n-20], zero before the restart
    ch.yt_i[slot] = static_cast<int>(ai);
    ch.yt_q[slot] = static_cast<int>(aq);
    const int64_t zi = ai * bi + aq * bq;
    const int64_t zq = aq * bi - ai * bq;
    const int64_t mx = abs64(zi) > abs64(zq) ? abs64(zi) : abs64(zq);
    const int64_t mn = abs64(zi) > abs64(zq) ? abs64(zq) : abs64(zi);
    const uint64_t m = static_cast<uint64_t>(mx + (mn >> 1));

    if (!((in.chain_mask >> c) & 1)) continue;
    ++active;
    if (ch.run < 40) all_valid = false;
    total += m;
  }

  // bins
  const uint32_t b = static_cast<uint32_t>(n % 20);
  const bool visit_valid = active > 0 && all_valid;
  if (visit_valid) bin_[b] = bin_[b] - (bin_[b] >> 2) + total;
  if (b == 0) {
    sum_ = 0;
    symbol_ok_ = true;
  }
  symbol_ok_ = symbol_ok_ && visit_valid;
  sum_ += bin_[b];
  if (b == 0 || bin_[b] > peak_) {
    peak_ = bin_[b];
    peak_index_ = b;
  }

  // symbol decision
  if (b == 19 && symbol_ok_) {
    const bool pass = sum_ > 0 && static_cast<__int128>(320) * peak_ >= static_cast<__int128>(in.dss_thresh) * sum_;
    if (pass) {
      const uint32_t dist = peak_index_ > prev_index_ ? peak_index_ - prev_index_ : prev_index_ - peak_index_;
      const bool stable = prev_valid_ && (dist <= 1 || dist == 19);
      symbols_ = (stable && symbols_ > 0) ? (symbols_ < 15 ? symbols_ + 1 : 15) : 1;
      prev_valid_ = true;
      prev_index_ = peak_index_;
    } else {
      symbols_ = 0;
    }
    if (symbols_ >= need) detect_ = true;
  }
  if (b == 19) {
    trace = {n, symbol_ok_, symbol_ok_ && symbols_ > 0, peak_index_, symbols_, sum_, peak_};
    ++symbol_ends;
  }
  ++n_;
}

void DssModel::step(const DetIn &in) {
  const bool flush = !in.enable || in.clear || in.restart;
  std::array<bool, kChains> tainted{};
  std::array<uint32_t, kChains> gain{};
  for (int c = 0; c < kChains; ++c) {
    const SettleMask::Result r = mask_[c].update(in.settling[c], in.rho[c], flush);
    tainted[c] = r.tainted;
    gain[c] = r.gain;
  }

  if (!in.enable || in.clear || in.restart) {
    clear_state();
  } else {
    if (pending_count_ > 0 && pending_[0].due == cycle_) {
      process(pending_[0], in);
      for (int i = 1; i < pending_count_; ++i) pending_[i - 1] = pending_[i];
      --pending_count_;
    }
    if (in.meas_valid && pending_count_ < 4) {
      Captured &sample = pending_[pending_count_++];
      sample.due = cycle_ + kDssLatency;
      sample.x_i = in.meas_i;
      sample.x_q = in.meas_q;
      sample.gain = gain;
      sample.tainted = tainted;
    }
  }
  ++cycle_;
}

}  // namespace ctl
}  // namespace gdf
