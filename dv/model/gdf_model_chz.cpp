#include <algorithm>
#include <stdexcept>

#include "gdf_model.h"

namespace gdf {

const char *const kStreamName[kStreams] = {"p20", "s20", "p40", "p80", "w160"};

// THETA
static const int kThetaMant[24] = {32768, 33725, 34710, 35723, 36766, 37840, 38945, 40082,
                                   41252, 42457, 43697, 44973, 46286, 47638, 49029, 50460,
                                   51934, 53450, 55011, 56617, 58271, 59972, 61723, 63526};

int theta_apply(int x, int t) {
  int u = t + 528;
  int k = (u * 2731) >> 16;
  int m = u - 24 * k;
  int64_t p = static_cast<int64_t>(x) * kThetaMant[m];
  int s = std::min(37 - k, 32);
  int64_t y;
  if (s > 0)
    y = (p + (1ll << (s - 1))) >> s;
  else
    y = p * (1ll << (-s));
  return sat(y, 16);
}

// MODEL
ChzModel::ChzModel(const ChzCoefficients &coef, int num_chains)
    : coef_(coef), num_chains_(num_chains) {
  for (int n = 0; n < kMaxChains; ++n) tree_.emplace_back(coef_);
  theta_hist_.resize(kHist);
  en_hist_.resize(kHist);
  valid_hist_.resize(kHist);
  reset();
}

void ChzModel::reset() {
  for (auto &t : tree_) t.reset();
  meas_bw_ = 0;
  cycle_ = 0;
  ovf_next_ = 0;
  for (auto &t : theta_hist_) t.fill(0);
  std::fill(en_hist_.begin(), en_hist_.end(), 0);
  std::fill(valid_hist_.begin(), valid_hist_.end(), 0);
  relocks_.clear();
  queue_.clear();
  open_ = kind_ = false;
  num_ = 0;
  prev_en_ = false;
  for (int &t : prev_theta_) t = 0;
  relock_tag_time_valid_ = 0;
  for (auto &s : st_) s = StreamState();
  for (auto &d : dropped_) d = 0;
  en_out_.clear();
}

int ChzModel::theta_at(int chain, uint32_t ts) const {
  unsigned slot = ts & (kHist - 1);
  int port = valid_hist_[slot] ? theta_hist_[slot][chain] : 0;
  const Relock *active = nullptr;
  for (const auto &r : relocks_)
    if (ts_diff(ts, (r.c_ts - kDataLat + 19) & kTsMask) >= 0) active = &r;
  if (!active) return port;
  if (ts_diff(active->r, active->c_ts) < 0) {
    if (ts_diff(ts, active->r) >= 0 && ts_diff(ts, active->c_ts) < 0) return active->new_theta[chain];
  } else {
    if (ts_diff(ts, active->c_ts) >= 0 && ts_diff(ts, active->r) < 0) return active->old_theta[chain];
  }
  return port;
}

void ChzModel::step(const ChzIn &in, ChzOut &out) {
  const uint32_t now = in.ts_now & kTsMask;

  // OUTPUTS OF THIS CYCLE
  out = ChzOut();
  for (int s = 0; s < kStreams; ++s) {
    out.tvalid[s] = !st_[s].fifo.empty();
    if (out.tvalid[s]) out.beat[s] = st_[s].fifo.front();
  }
  if (!en_out_.empty() && en_out_.front().first == cycle_) {
    out.ofdm_en = en_out_.front().second.first;
    out.dsss_en = en_out_.front().second.second;
  }
  while (!en_out_.empty() && en_out_.front().first <= cycle_) en_out_.pop_front();

  // the legs take the width of the cycle the beat is valid in
  meas_bw_ = in.cfg.bw & 3;
  uint32_t meas_ts = (now - kMeasStampLat) & kTsMask;
  bool meas_ok = true;
  for (int n = 0; n < num_chains_; ++n)
    for (int k = 0; k < kLegs; ++k)
      if (!tree_[n].meas_leg(k, meas_ts, meas_bw_, out.meas[n][k])) meas_ok = false;
  out.meas_valid = meas_ok && (meas_ts % 16) == 0;
  if (!out.meas_valid)
    for (int n = 0; n < kMaxChains; ++n)
      for (int k = 0; k < kLegs; ++k) out.meas[n][k] = Cplx();
  for (int n = 0; n < num_chains_; ++n) out.meas_p20[n] = out.meas[n][in.cfg.primary & 7];

  // FIFO WRITE AND POP
  out.ovf_inc = ovf_next_;
  ovf_next_ = 0;
  for (int s = 0; s < kStreams; ++s) {
    StreamState &ss = st_[s];
    bool pop = out.tvalid[s] && in.tready[s];
    if (pop) ss.fifo.pop_front();
    if (ss.have_tag_reg) {
      Beat b = ss.tag_reg;
      for (int n = 0; n < kMaxChains; ++n)
        if (!((in.cfg.chain_mask >> n) & 1) || n >= num_chains_) b.lane[n] = 0;
      // the events of dropped beats run ahead of those of the next written beat
      Span span = ss.gap ? ss.pending : ss.tag_span;
      if (ss.gap) {
        span.events.insert(span.events.end(), ss.tag_span.events.begin(), ss.tag_span.events.end());
        span.relock |= ss.tag_span.relock;
      }
      if (ss.fifo.size() >= static_cast<size_t>(kFifoDepth)) {
        ovf_next_ |= 1u << s;
        ss.gap = true;
        ss.pending = span;
        ++dropped_[s];
      } else {
        span_tags(span, b);
        if (ss.gap) b.tuser |= kTuserGap;
        ss.pending = Span();
        ss.gap = false;
        ss.fifo.push_back(b);
      }
      ss.have_tag_reg = false;
    }
  }

  // PORT HISTORIES IN ADC TIME
  unsigned slot = now & (kHist - 1);
  for (int n = 0; n < kMaxChains; ++n) theta_hist_[slot][n] = sign_extend(in.theta[n], 10);
  en_hist_[slot] = in.enable;
  valid_hist_[slot] = 1;
  // invalidate the slot half a ring ahead, so stale entries read as before reset
  valid_hist_[(now + kHist / 2) & (kHist - 1)] = 0;

  // TREES
  uint32_t adc_ts = (now - kAdcLat) & kTsMask;
  ChzRoute route = chz_route(in.cfg.bw, in.cfg.primary);
  for (int n = 0; n < kMaxChains; ++n) {
    // a clear in this cycle zeroes the measurement history up to and including this cycle's sample
    if (in.clear) tree_[n].clear_meas(adc_ts);
    tree_[n].push(adc_ts, sign_extend(in.adc_i[n], 12), sign_extend(in.adc_q[n], 12), route, in.cfg.bw & 3,
                  in.clear);
  }

  // CURSOR
  cursor_step((now - (kDataLat - 2)) & kTsMask, cycle_);

  // RELOCK REGISTER
  if (in.relock_valid) {
    Relock r;
    r.cycle = cycle_;
    r.c_ts = now;
    r.r = in.relock_ts & kTsMask;
    for (int n = 0; n < kMaxChains; ++n) {
      r.new_theta[n] = sign_extend(in.theta[n], 10);
      r.old_theta[n] = prev_theta_[n];
    }
    relocks_.push_back(r);
    if (relocks_.size() > 4) relocks_.erase(relocks_.begin());
    uint32_t first = (now - kDataLat + 19) & kTsMask;
    relock_tag_time_ = ts_diff(r.r, first) >= 0 ? r.r : first;
    relock_tag_time_valid_ = 1;
  }
  for (int n = 0; n < kMaxChains; ++n) prev_theta_[n] = sign_extend(in.theta[n], 10);

  // EVENT QUEUE
  if (in.rx_close && queue_.size() < kEventDepth)
    queue_.push_back({false, false, 0, in.rx_close_abort, in.rx_close_ts & kTsMask, cycle_});
  if (in.rx_lock && queue_.size() < kEventDepth)
    queue_.push_back({true, in.rx_lock_kind, in.rx_lock_num & 15, false, in.rx_lock_ts & kTsMask, cycle_});

  ++cycle_;
}

bool ChzModel::streams_idle_registers() const {
  if (!queue_.empty() || open_) return false;
  auto has_close = [](const Span &span) {
    return std::any_of(span.events.begin(), span.events.end(), [](const StreamEvent &e) { return !e.lock; });
  };
  for (const auto &ss : st_)
    if (has_close(ss.window) || (ss.have_tag_reg && has_close(ss.tag_span)) || (ss.gap && has_close(ss.pending)))
      return false;
  return true;
}

void ChzModel::cursor_step(uint32_t T, uint64_t cycle) {
  Cursor cur{};
  bool was_open = open_, was_kind = kind_;
  if (!queue_.empty() && queue_.front().arrival < cycle && ts_diff(T, queue_.front().ts) >= 0) {
    Event e = queue_.front();
    queue_.pop_front();
    if (e.lock) {
      cur.start = true;
      open_ = true;
      kind_ = e.kind;
      num_ = e.num;
      if (e.kind)
        cur.dsss = true;
      else
        cur.ofdm = true;
    } else {
      cur.last = true;
      cur.abort = e.abort;
      open_ = false;
    }
  }
  if (was_open) {
    if (was_kind)
      cur.dsss = true;
    else
      cur.ofdm = true;
  }
  cur.rx_num = num_;
  cur.relock = relock_tag_time_valid_ && relock_tag_time_ == T;
  unsigned slot = T & (kHist - 1);
  cur.en = valid_hist_[slot] && en_hist_[slot];
  cur.fall = prev_en_ && !cur.en;
  prev_en_ = cur.en;

  en_out_.push_back({cycle + 2, {cur.ofdm, cur.dsss}});

  for (int s = 0; s < kStreams; ++s) {
    StreamState &ss = st_[s];
    Span &w = ss.window;
    if (!w.begun) {
      w.begun = true;
      w.open = was_open;
      w.kind = was_kind;
    }
    if (cur.last) w.events.push_back({false, false, cur.abort});
    if (cur.start) w.events.push_back({true, kind_, false});
    w.relock |= cur.relock;
    ss.window_fall |= cur.fall;
    if (T % kSpacing[s] != 0) continue;
    // with ENABLE low a beat whose window holds a close is still admitted, so its tlast is delivered
    const bool holds_close =
        std::any_of(w.events.begin(), w.events.end(), [](const StreamEvent &event) { return !event.lock; });
    bool admit = cur.en || ss.window_fall || holds_close;
    if (admit) {
      Beat b;
      b.tuser = T | (static_cast<uint64_t>(cur.rx_num) << kTuserRxNum);
      for (int n = 0; n < num_chains_; ++n) {
        Cplx v;
        if (!tree_[n].data_leg(s, T, v)) throw std::runtime_error("data leg sample not ready");
        int t = theta_at(n, T) + kThetaOffset[s];
        uint32_t yi = theta_apply(v.i, t) & 0xFFFF;
        uint32_t yq = theta_apply(v.q, t) & 0xFFFF;
        b.lane[n] = (yq << 16) | yi;
      }
      ss.tag_reg = b;
      ss.tag_span = w;
      ss.have_tag_reg = true;
    }
    w = Span();
    ss.window_fall = false;
  }
}

// Tags of a beat from the events since the last written beat: tlast closes the
// reception open before them, START opens the one open after them, and a
// reception locked and closed in between shows no tag.
void ChzModel::span_tags(const Span &span, Beat &b) {
  const auto &ev = span.events;
  bool start = !ev.empty() && ev.back().lock;
  bool last = !ev.empty() && !ev.front().lock;
  bool abort = last && ev.front().abort;
  bool open_kind_shown = !start && span.open;
  b.tuser |= (start ? kTuserStart : 0) | (span.relock ? kTuserRelock : 0) | (abort ? kTuserAbort : 0);
  if (start) b.tuser |= ev.back().kind ? kTuserDsss : kTuserOfdm;
  if (open_kind_shown) b.tuser |= span.kind ? kTuserDsss : kTuserOfdm;
  b.tlast = last;
}

}  // namespace gdf
