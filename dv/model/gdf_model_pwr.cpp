#include <algorithm>
#include <cmath>

#include "gdf_model.h"

namespace gdf {

// TABLES
namespace {

constexpr int64_t kC = 12330;
constexpr int kL = kMeasLat;              // GDF_MEAS_LAT
constexpr int kD = kL / 16;               // updates from a centre tap to its sample
constexpr int kE = kMeasFillLat;          // a leg sample counts from its oldest tap
constexpr unsigned kK = (kE + 31) / 32 + 2;  // long guard in blocks
// settle groups that reach a block: g[j - kTaintLast] .. g[j - kTaintFirst]
constexpr int kTaintFirst = (kMeasStampLat - kPwrSpanNew) / 16;
constexpr int kTaintLast = (16 + kMeasStampLat + kPwrSpanOld) / 16;

struct Tables {
  int tm[256];
  int tn[64];
  int tl[512];
  int tc[5];
  unsigned ge[256];
  uint64_t gm[256];
  Tables() {
    for (int f = 0; f < 256; ++f) tm[f] = static_cast<int>(std::nearbyint(1024.0 * 40.0 * std::log10(1.0 + (f + 0.5) / 256.0)));
    tn[0] = 0;
    for (int n = 1; n < 64; ++n) tn[n] = static_cast<int>(std::nearbyint(1024.0 * 40.0 * std::log10(n)));
    for (int i = 0; i < 512; ++i) tl[i] = static_cast<int>(std::nearbyint(16.0 * 40.0 * std::log10(1.0 + std::pow(10.0, -i / 160.0))));
    tc[0] = 0;
    for (int c = 1; c <= 4; ++c) tc[c] = static_cast<int>(std::nearbyint(16.0 * 40.0 * std::log10(c)));
    for (int r = 0; r < 256; ++r) {
      double x = r * std::log2(10.0) / 10.0;
      ge[r] = static_cast<unsigned>(std::ceil(x));
      gm[r] = static_cast<uint64_t>(std::nearbyint(32768.0 * std::pow(2.0, ge[r] - x)));
      if (gm[r] > 65535) gm[r] = 65535;
    }
  }
};

const Tables &tables() {
  static Tables t;
  return t;
}

int lead_one(uint64_t x) { return 63 - __builtin_clzll(x); }

struct Term {
  int v = 0;  // Q.4
  bool zero = true;
};

Term la(Term a, Term b) {
  if (a.zero) return b;
  if (b.zero) return a;
  int h = std::max(a.v, b.v);
  int d = std::abs(a.v - b.v);
  int i = std::min(d >> 2, 511);
  return {h + tables().tl[i], false};
}

int chain_mean(const Term t[kMaxChains], int count) {
  Term s = la(la(t[0], t[1]), la(t[2], t[3]));
  if (count == 0 || s.zero) return -2048;
  return sat((s.v - tables().tc[count] + 8) >> 4, 12);
}

int round_q4(Term s) {
  if (s.zero) return -2048;
  return sat((s.v + 8) >> 4, 12);
}

}  // namespace

int pwr_log(uint64_t x, int64_t off_q10) {
  if (x == 0) return -2048;
  int e = lead_one(x);
  unsigned f = (e >= 8 ? (x >> (e - 8)) : (x << (8 - e))) & 255;
  int64_t l = e * kC + tables().tm[f];
  int64_t y = l - off_q10;
  return sat((y + 512) >> 10, 12);
}

int pwr_la(int a, bool az, int b, bool bz, bool &zero) {
  Term r = la({a, az}, {b, bz});
  zero = r.zero;
  return r.v;
}

// MODEL
PwrModel::PwrModel(int num_chains) : num_chains_(num_chains) { reset(); }

void PwrModel::reset() {
  cycle_ = 0;
  short_out.clear();
  long_out.clear();
  hist_out.clear();
  for (int n = 0; n < kMaxChains; ++n) {
    restart_cycle_[n] = -1;
    adc_win_[n].clear();
    adc_sum_[n] = 0;
    loss_win_[n].clear();
    loss_sum_i_[n] = loss_sum_q_[n] = 0;
    for (int k = 0; k < kLegs; ++k) {
      leg_win_[n][k].clear();
      leg_sum_[n][k] = 0;
      ring_[n][k].clear();
      first_p_[n][k] = 0;
    }
  }
  loss_odd_ = false;
  p20_hist_.clear();
  updates_since_clear_ = 0;
  adc_hist_.clear();
  long_restart_ = 0;
  prev_enable_ = false;
  half_ = false;
  taint_.clear();
  step_taint_.clear();
  step_recent_.clear();
  init_d_ = false;
  step_write_ = true;
  rho_hist_.clear();
  settle_or_.fill(false);
  long_count_ = 0;
  hist_.clear();
  hist_written_ = 0;
  settle_recent_.clear();
  pending_short_.clear();
  long_full_due_.clear();
}

void PwrModel::step(const PwrIn &in) {
  const Tables &tab = tables();
  const int64_t c = static_cast<int64_t>(cycle_);
  const PwrConfig &cfg = in.cfg;
  unsigned w = std::min(std::max(cfg.short_win & 63u, 4u), 32u);
  unsigned r_len = std::max(cfg.long_win & 63u, kK + 2) - kK;
  auto active = [&](int n) { return n < num_chains_ && ((cfg.chain_mask >> n) & 1); };

  // ADC SAMPLE POWERS AND SETTLE FLAGS
  std::array<uint64_t, kMaxChains> p_now{};
  for (int n = 0; n < num_chains_; ++n) {
    int64_t i = sign_extend(in.adc_i[n], 12), q = sign_extend(in.adc_q[n], 12);
    p_now[n] = static_cast<uint64_t>(i * i + q * q);
  }
  adc_hist_.push_back(p_now);
  if (adc_hist_.size() > 16) adc_hist_.pop_front();
  std::array<bool, kMaxChains> s_now{};
  for (int n = 0; n < num_chains_; ++n) s_now[n] = in.settling[n];
  settle_recent_.push_back(s_now);
  if (settle_recent_.size() > 16) settle_recent_.pop_front();

  // A write in the cycle after cmd_init is the INIT restore, any other write an acquisition step,
  // and a settle cycle belongs to the latest write.
  if (in.gain_write) step_write_ = !init_d_;
  init_d_ = in.gain_init;
  std::array<bool, kMaxChains> step_now{};
  for (int n = 0; n < num_chains_; ++n) step_now[n] = in.settling[n] && step_write_ && active(n);
  step_recent_.push_back(step_now);
  if (step_recent_.size() > 16) step_recent_.pop_front();

  // LONG_FULL IN THE LONG_VALID CYCLE
  // The flag is cleared from the cycle after enable low or a long restart and set in the long_valid
  // cycle from the block count of that cycle, so a restart between a block and its long_valid
  // leaves the block's flag low. It also waits for a whole long window since the restart. A block
  // whose long_valid falls in the clear cycle was computed before it and keeps its flag. A window
  // with no counted block on any active chain is not full. It is marked emptied when it follows
  // from INIT settles alone, and the consumer then keeps the last full outputs.
  unsigned long_wait = 32 * std::max(cfg.long_win & 63u, kK + 2);
  while (!long_full_due_.empty() && long_full_due_.front().first + 37 <= c) {
    auto due = long_full_due_.front();
    long_full_due_.pop_front();
    if (due.first + 37 < c) continue;
    bool whole = due.second && in.enable && long_restart_ <= due.first && c - long_restart_ >= long_wait;
    for (auto &lo : long_out)
      if (lo.block_cycle == due.first) {
        lo.long_full = whole && lo.counted;
        lo.emptied = whole && !lo.counted && !lo.stepped;
      }
  }

  // RESTARTS
  for (int n = 0; n < num_chains_; ++n)
    if (in.settling[n] || in.settle_end[n] || in.clear) {
      restart_cycle_[n] = c;
      adc_win_[n].clear();
      adc_sum_[n] = 0;
      loss_win_[n].clear();
      loss_sum_i_[n] = loss_sum_q_[n] = 0;
      for (int k = 0; k < kLegs; ++k) {
        leg_win_[n][k].clear();
        leg_sum_[n][k] = 0;
      }
    }
  if (in.clear) {
    p20_hist_.clear();
    updates_since_clear_ = 0;
  }

  // A clear or the settle end of an active chain drops short_full at once for updates still on
  // their way to short_valid, and the held flag with them.
  settle_restart = false;
  for (int n = 0; n < num_chains_; ++n)
    if (in.settle_end[n] && active(n)) settle_restart = true;
  if (in.clear || settle_restart) {
    for (auto &ps : pending_short_) ps.so.short_full = false;
    for (auto &so : short_out)
      if (so.update_cycle + 27 > c) so.short_full = false;
  }
  bool long_restart = in.clear || (in.enable && !prev_enable_);
  prev_enable_ = in.enable;
  if (long_restart) {
    long_restart_ = c;
    half_ = false;
    long_count_ = 0;
    for (int n = 0; n < kMaxChains; ++n)
      for (int k = 0; k < kLegs; ++k) ring_[n][k].clear();
    hist_.clear();
    hist_written_ = 0;
  }

  // HISTORY REQUEST
  if (in.hist_req) {
    PwrHist h{};
    for (int n = 0; n < kMaxChains; ++n) h.dbfs[n] = -2048;
    // a block is written in m + 13, so a request counts it from m + 14
    size_t visible = hist_.size();
    while (visible > 0 && hist_[visible - 1].cycle + 14 > c) --visible;
    size_t written = hist_written_ - (hist_.size() - visible);
    if (visible > 0) {
      uint32_t t_latest = hist_[visible - 1].centre;
      int32_t d = ts_diff(t_latest, in.hist_ts & kTsMask);
      int lo = std::max((d >> 5) - 39, 0);
      int hi = std::min({d >> 5, static_cast<int>(std::min(written, visible)) - 1, 119});
      h.blocks = std::max(hi - lo + 1, 0);
      for (int n = 0; n < num_chains_; ++n) {
        uint64_t s = 0;
        int count = 0;
        for (int i = lo; i <= hi; ++i) {
          s += hist_[visible - 1 - i].g[n][in.hist_bw & 3];
          ++count;
        }
        if (count > 0 && s != 0)
          h.dbfs[n] = pwr_log(s, (31 + (in.hist_bw & 3)) * kC + tab.tn[count]);
      }
    }
    hist_out.push_back(h);
  }

  // COMBINER: CAL of leg j is taken in cycle m + 9 + j, rho was held from cycle m
  // The loss term enters in a tenth slot after stream 8 and takes the CAL of m + 18.
  for (auto &ps : pending_short_) {
    int64_t j = c - ps.m - 9;
    if (j < 0 || j > kLegs + 1 || j == kLegs) continue;
    for (int n = 0; n < kMaxChains; ++n) {
      if (j == kLegs + 1)
        ps.loss_cal[n] = sign_extend(cfg.cal[n], 12);
      else
        ps.term_cal[j][n] = sign_extend(cfg.cal[n], 12);
    }
  }
  // Commit one cycle before short_valid, after the clear above, so an update in flight across a
  // clear enters the emptied p20_old_dbm ring as not full.
  while (!pending_short_.empty() && pending_short_.front().m + 26 <= c) {
    PendingShort &ps = pending_short_.front();
    PwrShort so = ps.so;
    for (int k = 0; k < kLegs; ++k) {
      Term t[kMaxChains];
      int count = 0;
      for (int n = 0; n < num_chains_; ++n) {
        if (!(n < num_chains_ && ((ps.mask >> n) & 1)) || ps.meas_fill[n] < 1) continue;
        ++count;
        if (ps.leg_db[n][k] == -2048) continue;
        int v = ps.leg_db[n][k] - 4 * ps.term_rho[k][n] + ps.term_cal[k][n];
        t[n] = {v * 16, false};
      }
      so.sub_dbm[k] = chain_mean(t, count);
    }
    so.p20_dbm = so.sub_dbm[ps.primary];
    // with no active chain full the loss power is p20_dbm
    so.loss_dbm = so.p20_dbm;
    if (ps.loss_full) {
      Term t[kMaxChains];
      int count = 0;
      for (int n = 0; n < num_chains_; ++n) {
        if (!((ps.mask >> n) & 1) || ps.meas_fill[n] < 1) continue;
        ++count;
        if (so.loss_dbfs[n] == -2048) continue;
        int v = so.loss_dbfs[n] - 4 * ps.term_rho[0][n] + ps.loss_cal[n];
        t[n] = {v * 16, false};
      }
      so.loss_dbm = chain_mean(t, count);
    }
    // +2047 stands for no full reference 80 updates back
    so.p20_old_dbm = 2047;
    if (p20_hist_.size() >= 80 && p20_hist_[p20_hist_.size() - 80].second) so.p20_old_dbm = p20_hist_[p20_hist_.size() - 80].first;
    p20_hist_.push_back({so.p20_dbm, so.short_full});
    if (p20_hist_.size() > 80) p20_hist_.pop_front();
    short_out.push_back(so);
    pending_short_.pop_front();
  }

  if (in.meas_valid) {
    // SHORT WINDOW
    PwrShort so{};
    int leg_db[kMaxChains][kLegs];
    unsigned meas_fill[kMaxChains] = {};
    bool full = true;
    bool loss_full = false;  // an active chain has a full window
    for (int n = 0; n < kMaxChains; ++n) {
      so.adc_dbfs[n] = 0;
      so.p20_dbfs[n] = 0;
      so.loss_dbfs[n] = -2048;
      for (int k = 0; k < kLegs; ++k) leg_db[n][k] = -2048;
    }
    for (int n = 0; n < num_chains_; ++n) {
      uint64_t block = 0;
      for (auto &p : adc_hist_) block += p[n];
      bool restart_now = restart_cycle_[n] == c;
      if (!restart_now && c - 17 >= restart_cycle_[n]) {
        adc_win_[n].push_back(block);
        adc_sum_[n] += block;
        if (adc_win_[n].size() > w) {
          adc_sum_[n] -= adc_win_[n].front();
          adc_win_[n].pop_front();
        }
      }
      if (!restart_now && c - kE >= restart_cycle_[n]) {
        for (int k = 0; k < kLegs; ++k) {
          int64_t i = in.meas[n][k].i, q = in.meas[n][k].q;
          uint64_t p = static_cast<uint64_t>(i * i + q * q);
          leg_win_[n][k].push_back(p);
          leg_sum_[n][k] += p;
          if (leg_win_[n][k].size() > w) {
            leg_sum_[n][k] -= leg_win_[n][k].front();
            leg_win_[n][k].pop_front();
          }
        }

        // primary sample with its sign for the loss window
        const Cplx &x = in.meas[n][cfg.primary & 7];
        const int sign = (cfg.bw & 3) != 0 && loss_odd_ ? -1 : 1;
        Cplx y{sign * x.i, sign * x.q};
        loss_win_[n].push_back(y);
        loss_sum_i_[n] += y.i;
        loss_sum_q_[n] += y.q;
        if (loss_win_[n].size() > w) {
          loss_sum_i_[n] -= loss_win_[n].front().i;
          loss_sum_q_[n] -= loss_win_[n].front().q;
          loss_win_[n].pop_front();
        }
      }
      size_t af = adc_win_[n].size();
      so.adc_dbfs[n] = af ? pwr_log(adc_sum_[n], 26 * kC + tab.tn[af]) : -2048;
      meas_fill[n] = static_cast<unsigned>(leg_win_[n][0].size());
      for (int k = 0; k < kLegs; ++k)
        leg_db[n][k] = meas_fill[n] ? pwr_log(leg_sum_[n][k], 30 * kC + tab.tn[meas_fill[n]]) : -2048;
      so.p20_dbfs[n] = leg_db[n][cfg.primary & 7];

      // LOSS POWER: a full window less its component at the ADC's zero frequency
      if (meas_fill[n] == w) {
        if (active(n)) loss_full = true;
        const uint64_t s_p = leg_sum_[n][cfg.primary & 7];
        const uint64_t y2 = static_cast<uint64_t>(loss_sum_i_[n] * loss_sum_i_[n] + loss_sum_q_[n] * loss_sum_q_[n]);
        so.loss_dbfs[n] = pwr_log(w * s_p - y2, 30 * kC + 2 * tab.tn[w]);
      } else {
        so.loss_dbfs[n] = so.p20_dbfs[n];
      }
      if (meas_fill[n] >= 1) so.short_fill |= 1u << n;
      if (active(n) && (af != w || meas_fill[n] != w)) full = false;
    }
    so.short_full = full;
    so.update_cycle = c;
    PendingShort ps{};
    ps.m = c;
    ps.so = so;
    for (int n = 0; n < kMaxChains; ++n) {
      ps.meas_fill[n] = meas_fill[n];
      for (int k = 0; k < kLegs; ++k) {
        ps.leg_db[n][k] = leg_db[n][k];
        ps.term_rho[k][n] = static_cast<int>(in.rho[n] & 0xFF);
      }
    }
    ps.mask = cfg.chain_mask;
    ps.primary = cfg.primary & 7;
    ps.loss_full = loss_full;
    pending_short_.push_back(ps);

    // TAINT AND RHO OF THIS UPDATE
    std::array<bool, kMaxChains> g{}, g_step{};
    std::array<unsigned, kMaxChains> rho{};
    for (int n = 0; n < num_chains_; ++n) {
      for (auto &s : settle_recent_) g[n] = g[n] || s[n];
      for (auto &s : step_recent_) g_step[n] = g_step[n] || s[n];
      rho[n] = in.rho[n] & 0xFF;
    }
    taint_.push_back(g);
    step_taint_.push_back(g_step);
    rho_hist_.push_back(rho);
    // taint_ holds g[j-kTaintLast] .. g[j], rho_hist_ holds rho[j-D] .. rho[j]
    while (taint_.size() < kTaintLast + 1) taint_.push_front({});
    while (rho_hist_.size() < kD + 1) rho_hist_.push_front({});
    while (taint_.size() > kTaintLast + 1) taint_.pop_front();
    while (step_taint_.size() < kTaintLast + 1) step_taint_.push_front({});
    while (step_taint_.size() > kTaintLast + 1) step_taint_.pop_front();
    while (rho_hist_.size() > kD + 1) rho_hist_.pop_front();

    // LONG WINDOW BLOCKS
    if (c - kL >= long_restart_ && !(long_restart && long_restart_ == c)) {
      if (!half_) {
        for (int n = 0; n < num_chains_; ++n)
          for (int k = 0; k < kLegs; ++k) {
            int64_t i = in.meas[n][k].i, q = in.meas[n][k].q;
            first_p_[n][k] = static_cast<uint64_t>(i * i + q * q);
          }
        half_ = true;
      } else {
        half_ = false;
        HistWord hw{};
        hw.centre = (in.ts_now - kL - 8) & kTsMask;  // midway between the two centre taps
        hw.cycle = c;
        PwrLong lo{};
        long_count_ = std::min(long_count_ + 1, r_len);
        for (int n = 0; n < num_chains_; ++n) {
          bool tainted = false, step_tainted = false;
          for (int back = kTaintFirst; back <= kTaintLast; ++back) {
            tainted = tainted || taint_[kTaintLast - back][n];
            step_tainted = step_tainted || step_taint_[kTaintLast - back][n];
          }
          unsigned r = rho_hist_[0][n];
          uint64_t b[kLegs];
          for (int k = 0; k < kLegs; ++k) {
            int64_t i = in.meas[n][k].i, q = in.meas[n][k].q;
            b[k] = first_p_[n][k] + static_cast<uint64_t>(i * i + q * q);
            Word word{0, 0, true, false};
            if (tainted) {
              word = {0, 63, false, step_tainted};
            } else {
              unsigned __int128 z = static_cast<unsigned __int128>(b[k]) * tab.gm[r];
              uint64_t z64 = static_cast<uint64_t>(z);
              if (z64 != 0) {
                int qpos = lead_one(z64);
                int sh = std::max(qpos - 15, 0);
                uint64_t m = z64 >> sh;
                int s = sh + 7 - static_cast<int>(tab.ge[r]);
                if (s >= 0)
                  word = {m, s, true, false};
                else
                  word = {-s >= 16 ? 0 : (m >> -s), 0, true, false};
              }
            }
            ring_[n][k].push_back(word);
            while (ring_[n][k].size() > r_len) ring_[n][k].pop_front();
          }
          // relock history groups
          unsigned p = cfg.primary & 7;
          uint64_t g4[4] = {b[p], 0, 0, 0};
          for (int k = 0; k < kLegs; ++k) {
            if ((k >> 1) == static_cast<int>(p >> 1)) g4[1] += b[k];
            if ((k >> 2) == static_cast<int>(p >> 2)) g4[2] += b[k];
            g4[3] += b[k];
          }
          for (int gi = 0; gi < 4; ++gi) {
            uint64_t G = g4[gi];
            if (G == 0) {
              hw.g[n][gi] = 0;
              continue;
            }
            int e = std::max(lead_one(G) - 15, 0);
            hw.g[n][gi] = (G >> e) << e;
          }
        }
        hist_.push_back(hw);
        if (hist_.size() > 128) hist_.pop_front();
        ++hist_written_;

        // A dropped block is not counted, and a chain whose ring holds no counted block is left out
        // of the mean.
        bool counted = false, stepped = false;
        for (int n = 0; n < num_chains_; ++n)
          if (active(n))
            for (auto &wd : ring_[n][0]) stepped = stepped || wd.step;
        for (int k = 0; k < kLegs; ++k) {
          Term t[kMaxChains];
          int count = 0;
          for (int n = 0; n < num_chains_; ++n) {
            if (!active(n)) continue;
            unsigned __int128 s = 0;
            unsigned live = 0;
            for (auto &wd : ring_[n][k]) {
              if (!wd.live) continue;
              s += static_cast<unsigned __int128>(wd.m) << wd.s;
              ++live;
            }
            if (live == 0) continue;
            ++count;
            counted = true;
            uint64_t s64 = static_cast<uint64_t>(s);
            if (s64 == 0) continue;
            int v = pwr_log(s64, 53 * kC + tab.tn[live]) + sign_extend(cfg.cal[n], 12);
            t[n] = {v * 16, false};
          }
          lo.ed_dbm[k] = chain_mean(t, count);
        }
        auto term = [&](int k) {
          Term t;
          if (lo.ed_dbm[k] != -2048) t = {lo.ed_dbm[k] * 16, false};
          return t;
        };
        unsigned p = cfg.primary & 7;
        unsigned b40 = (p ^ 2) & 6, b80 = (p ^ 4) & 4;
        lo.s40_dbm = round_q4(la(term(b40), term(b40 + 1)));
        lo.s80_dbm = round_q4(la(la(term(b80), term(b80 + 1)), la(term(b80 + 2), term(b80 + 3))));
        lo.block_cycle = c;
        lo.long_full = false;
        lo.emptied = false;
        lo.counted = counted;
        lo.stepped = stepped;
        long_full_due_.push_back({c, long_count_ == r_len});
        long_out.push_back(lo);
      }
    }
    ++updates_since_clear_;
    loss_odd_ = !loss_odd_;
  }
  ++cycle_;
}

}  // namespace gdf
