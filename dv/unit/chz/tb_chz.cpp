#include <cinttypes>
#include <complex>
#include <cstdarg>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgdf_chz.h"
#include "gdf_model.h"
#include "verilated.h"

namespace {

constexpr int kN = 4;
constexpr int kL = gdf::kDataLat;

uint32_t get_bits(const uint32_t *words, int lsb, int width) {
  uint64_t v = 0;
  for (int b = 0; b < width; ++b) v |= static_cast<uint64_t>((words[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1) << b;
  return static_cast<uint32_t>(v);
}

struct Options {
  std::string mode = "bitexact";
  std::string test = "chz";
  unsigned bw = 0;
  int primary = -1;  // -1: every primary of the width
  uint64_t seed = 1;
  int64_t seg_cycles = 6000;
  bool ovf_exact = false;
  bool meas_lat_check = false;
  bool verbose = false;
  std::string coef = "dv/tests/cases/chz_coef.json";
  std::string stim, out;
};

class Bench {
 public:
  Bench(const Options &opt, const gdf::ChzCoefficients &coef)
      : opt_(opt), model_(coef, kN), rng_(opt.seed) {}

  void reset() {
    dut_.clk = 0;
    dut_.rst_n = 0;
    apply(gdf::ChzIn());
    dut_.eval();
    for (int k = 0; k < 4; ++k) tick_dut();
    dut_.rst_n = 1;
    dut_.eval();
    model_.reset();
    cycle_ = 0;
  }

  void apply(const gdf::ChzIn &in) {
    dut_.enable = in.enable;
    dut_.clear = in.clear;
    dut_.cfg_chain_mask = in.cfg.chain_mask;
    dut_.cfg_bw = in.cfg.bw;
    dut_.cfg_primary = in.cfg.primary;
    dut_.ts_now = in.ts_now & gdf::kTsMask;
    uint64_t ai = 0, aq = 0, th = 0;
    for (int n = 0; n < kN; ++n) {
      ai |= static_cast<uint64_t>(in.adc_i[n] & 0xFFF) << (12 * n);
      aq |= static_cast<uint64_t>(in.adc_q[n] & 0xFFF) << (12 * n);
      th |= static_cast<uint64_t>(in.theta[n] & 0x3FF) << (10 * n);
    }
    dut_.adc_i = ai;
    dut_.adc_q = aq;
    dut_.theta = th;
    dut_.relock_valid = in.relock_valid;
    dut_.relock_ts = in.relock_ts & gdf::kTsMask;
    dut_.rx_lock = in.rx_lock;
    dut_.rx_lock_kind = in.rx_lock_kind;
    dut_.rx_lock_ts = in.rx_lock_ts & gdf::kTsMask;
    dut_.rx_lock_num = in.rx_lock_num & 15;
    dut_.rx_close = in.rx_close;
    dut_.rx_close_abort = in.rx_close_abort;
    dut_.rx_close_ts = in.rx_close_ts & gdf::kTsMask;
    dut_.p20_tready = in.tready[0];
    dut_.s20_tready = in.tready[1];
    dut_.p40_tready = in.tready[2];
    dut_.p80_tready = in.tready[3];
    dut_.w160_tready = in.tready[4];
  }

  void tick_dut() {
    dut_.clk = 1;
    dut_.eval();
    dut_.clk = 0;
    dut_.eval();
  }

  struct Seen {
    bool tvalid;
    gdf::Beat beat;
  };

  Seen stream(int s) {
    Seen r{};
    const uint32_t *d = nullptr;
    uint64_t u = 0;
    switch (s) {
      case 0: r.tvalid = dut_.p20_tvalid, d = dut_.p20_tdata.data(), u = dut_.p20_tuser, r.beat.tlast = dut_.p20_tlast; break;
      case 1: r.tvalid = dut_.s20_tvalid, d = dut_.s20_tdata.data(), u = dut_.s20_tuser, r.beat.tlast = dut_.s20_tlast; break;
      case 2: r.tvalid = dut_.p40_tvalid, d = dut_.p40_tdata.data(), u = dut_.p40_tuser, r.beat.tlast = dut_.p40_tlast; break;
      case 3: r.tvalid = dut_.p80_tvalid, d = dut_.p80_tdata.data(), u = dut_.p80_tuser, r.beat.tlast = dut_.p80_tlast; break;
      default: r.tvalid = dut_.w160_tvalid, d = dut_.w160_tdata.data(), u = dut_.w160_tuser, r.beat.tlast = dut_.w160_tlast; break;
    }
    for (int n = 0; n < kN; ++n) r.beat.lane[n] = d[n];
    r.beat.tuser = u;
    return r;
  }

  // One cycle: compare the outputs of this cycle, then clock both
  void cycle(const gdf::ChzIn &in) {
    gdf::ChzIn drive = in;
    drive.ts_now = static_cast<uint32_t>(cycle_) & gdf::kTsMask;
    apply(drive);
    dut_.eval();
    gdf::ChzOut exp;
    model_.step(drive, exp);
    compare(drive, exp);
    tick_dut();
    ++cycle_;
  }

  void compare(const gdf::ChzIn &in, const gdf::ChzOut &exp) {
    gdf::ChzRoute route = gdf::chz_route(in.cfg.bw, in.cfg.primary);
    for (int s = 0; s < gdf::kStreams; ++s) {
      Seen seen = stream(s);
      ++checks_;
      if (seen.tvalid != exp.tvalid[s]) {
        report(s, "tvalid", "dut %d model %d", seen.tvalid, exp.tvalid[s]);
        continue;
      }
      if (!seen.tvalid) continue;
      const gdf::Beat &e = exp.beat[s];
      if (seen.beat.tuser != e.tuser || seen.beat.tlast != e.tlast)
        report(s, "tuser", "TS dut %06x model %06x tuser dut %09" PRIx64 " model %09" PRIx64 " tlast %d/%d",
               static_cast<unsigned>(seen.beat.ts()), static_cast<unsigned>(e.ts()), seen.beat.tuser, e.tuser,
               seen.beat.tlast, e.tlast);
      bool lanes_defined = route.data_defined[s] && gdf::ts_diff(e.ts(), lanes_from_) >= 0;
      if (lanes_defined) {
        if (in.tready[s]) ++lane_checks_[s];
        for (int n = 0; n < kN; ++n)
          if (seen.beat.lane[n] != e.lane[n])
            report(s, "tdata", "TS %06x lane %d dut %08x model %08x", static_cast<unsigned>(e.ts()), n,
                   seen.beat.lane[n], e.lane[n]);
      }
      if (in.tready[s]) {
        ++beats_[s];
        uint64_t t = seen.beat.tuser;
        if ((t & gdf::kTuserGap) && (t & gdf::kTuserStart)) ++start_moved_[s];
        if ((t & gdf::kTuserGap) && seen.beat.tlast) ++last_moved_[s];
        if (t & gdf::kTuserRelock) ++relock_seen_[s];
        if (t & gdf::kTuserStart) ++start_seen_[s];
        if (seen.beat.tlast) ++last_seen_[s];
      }
    }
    unsigned ovf = dut_.ovf_inc;
    if (opt_.ovf_exact) {
      if (ovf != exp.ovf_inc) report(5, "ovf_inc", "dut %02x model %02x", ovf, exp.ovf_inc);
    } else {
      // pulse for pulse, each within one cycle of the drop
      for (int s = 0; s < gdf::kStreams; ++s) {
        bool d = (ovf >> s) & 1, m = (exp.ovf_inc >> s) & 1;
        if (d && m) continue;
        if (d && ovf_model_pending_[s]) {
          ovf_model_pending_[s] = false;
        } else if (d) {
          ovf_dut_pending_[s] = true;
        } else if (m && ovf_dut_pending_[s]) {
          ovf_dut_pending_[s] = false;
        } else if (m) {
          ovf_model_pending_[s] = true;
        } else if (ovf_model_pending_[s] || ovf_dut_pending_[s]) {
          report(s, "ovf_inc", "pulse without a drop within one cycle (dut %d model %d)", ovf_dut_pending_[s],
                 ovf_model_pending_[s]);
          ovf_model_pending_[s] = ovf_dut_pending_[s] = false;
        }
      }
    }
    for (int s = 0; s < gdf::kStreams; ++s) ovf_count_[s] += (ovf >> s) & 1;
    if (dut_.ofdm_en != exp.ofdm_en || dut_.dsss_en != exp.dsss_en)
      report(5, "enables", "ofdm_en dut %d model %d dsss_en dut %d model %d", dut_.ofdm_en, exp.ofdm_en,
             dut_.dsss_en, exp.dsss_en);

    // measurement strobe every 16 cycles, at a centre tap that is a multiple of 16
    if (cycle_ > 400) {
      bool want = ((cycle_ - gdf::kMeasStampLat) & 15) == 0;
      if (static_cast<bool>(dut_.meas_valid) != want) report(6, "meas_valid", "dut %d model %d", dut_.meas_valid, want);
    }
    // measurement legs, compared by beat timestamp
    if (dut_.meas_valid && gdf::ts_diff(static_cast<uint32_t>(cycle_) & gdf::kTsMask, meas_from_) >= 0) {
      auto matches = [&](int64_t lat, bool log) {
        uint32_t centre = static_cast<uint32_t>(cycle_ - lat) & gdf::kTsMask;
        bool all = true;
        for (int n = 0; n < kN; ++n)
          for (int k = 0; k < gdf::kLegs; ++k) {
            gdf::Cplx m;
            int di = gdf::sign_extend(get_bits(dut_.meas_i.data(), 128 * n + 16 * k, 16), 16);
            int dq = gdf::sign_extend(get_bits(dut_.meas_q.data(), 128 * n + 16 * k, 16), 16);
            if (!model_.meas_sample(n, k, centre, m) || di != m.i || dq != m.q) {
              all = false;
              if (log)
                report(6, "meas", "chain %d leg %d centre %06x dut %d,%d model %d,%d", n, k,
                       static_cast<unsigned>(centre), di, dq, m.i, m.q);
            }
          }
        return all;
      };
      ++meas_checks_;
      matches(gdf::kMeasStampLat, true);
      // the latency figure comes from the first strobe with a long nonzero input history
      if (meas_lat_ < 0 && cycle_ > 1000) {
        for (int64_t lat = 16; lat <= 420 && meas_lat_ < 0; ++lat)
          if (((cycle_ - lat) & 15) == 0 && matches(lat, false)) meas_lat_ = lat;
        if (meas_lat_ < 0) meas_lat_ = 9999;
      }
    }
    if (dut_.meas_valid) {
      for (int n = 0; n < kN; ++n) {
        int pi = gdf::sign_extend(get_bits(reinterpret_cast<const uint32_t *>(&dut_.meas_p20_i), 16 * n, 16), 16);
        int li = gdf::sign_extend(get_bits(dut_.meas_i.data(), 128 * n + 16 * (in.cfg.primary & 7), 16), 16);
        if (pi != li) report(6, "meas_p20", "chain %d meas_p20_i %d leg %u %d", n, pi, in.cfg.primary, li);
      }
    }
  }

  void report(int s, const char *what, const char *fmt, ...) __attribute__((format(printf, 4, 5))) {
    ++errors_;
    std::string key = std::string(s < 5 ? gdf::kStreamName[s] : (s == 5 ? "ctl" : "meas")) + " " + what;
    if (++error_kinds_[key] > 4) return;
    char buf[512];
    va_list ap;
    va_start(ap, fmt);
    std::vsnprintf(buf, sizeof buf, fmt, ap);
    va_end(ap);
    std::printf("mismatch cycle %" PRIu64 " %s %s: %s\n", cycle_, s < 5 ? gdf::kStreamName[s] : (s == 5 ? "ctl" : "meas"),
                what, buf);
  }

  Options opt_;
  Vgdf_chz dut_;
  gdf::ChzModel model_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint32_t lanes_from_ = 0, meas_from_ = 0;
  bool ovf_model_pending_[gdf::kStreams] = {}, ovf_dut_pending_[gdf::kStreams] = {};
  uint64_t errors_ = 0, checks_ = 0, meas_checks_ = 0;
  std::map<std::string, uint64_t> error_kinds_;
  int64_t meas_lat_ = -1;
  uint64_t lane_checks_[gdf::kStreams] = {}, beats_[gdf::kStreams] = {}, ovf_count_[gdf::kStreams] = {};
  uint64_t start_moved_[gdf::kStreams] = {}, last_moved_[gdf::kStreams] = {}, relock_seen_[gdf::kStreams] = {};
  uint64_t start_seen_[gdf::kStreams] = {}, last_seen_[gdf::kStreams] = {};
};

// STIMULUS
struct Source {
  std::mt19937_64 rng;
  std::normal_distribution<double> gauss{0.0, 1.0};
  double noise[kN], tone_amp[kN][3], tone_f[kN][3], tone_ph[kN][3];
  explicit Source(uint64_t seed) : rng(seed) { draw(); }
  void draw() {
    std::uniform_real_distribution<double> u(0.0, 1.0);
    for (int n = 0; n < kN; ++n) {
      noise[n] = 10.0 + 300.0 * u(rng);
      for (int t = 0; t < 3; ++t) {
        tone_amp[n][t] = 600.0 * u(rng);
        tone_f[n][t] = (u(rng) - 0.5);  // cycles per sample, -0.5 to 0.5
        tone_ph[n][t] = 6.283185307 * u(rng);
      }
    }
  }
  void sample(uint64_t c, bool burst, int &i, int &q, int n) {
    double re = noise[n] * gauss(rng), im = noise[n] * gauss(rng);
    for (int t = 0; t < 3; ++t) {
      double a = 6.283185307 * tone_f[n][t] * static_cast<double>(c) + tone_ph[n][t];
      re += tone_amp[n][t] * std::cos(a);
      im += tone_amp[n][t] * std::sin(a);
    }
    if (burst) {
      re *= 6.0;
      im *= 6.0;
    }
    i = gdf::sat(std::lround(re), 12);
    q = gdf::sat(std::lround(im), 12);
  }
};

int run_bitexact(const Options &opt, const gdf::ChzCoefficients &coef) {
  Bench b(opt, coef);
  b.reset();
  Source src(opt.seed * 7 + 1);
  std::mt19937_64 &rng = b.rng_;
  std::uniform_real_distribution<double> uni(0.0, 1.0);
  std::printf("seed %" PRIu64 " width code %u\n", opt.seed, opt.bw);

  gdf::ChzIn in;
  in.cfg.bw = opt.bw;
  in.cfg.chain_mask = 0xF;
  unsigned rx_num = 0;
  bool rx_open = false;
  int64_t next_lock = 800, next_close = -1, next_relock = 1500, next_theta = 200;
  int64_t enable_off_at = -1, enable_on_at = -1;
  int64_t starve_from[gdf::kStreams], starve_to[gdf::kStreams];
  for (int s = 0; s < gdf::kStreams; ++s) starve_from[s] = starve_to[s] = -1;
  int directed = 0;  // alternate forced drops of the START and the tlast beat
  uint32_t last_lock_ts = 0, last_close_ts = 0;
  bool have_close = false;
  // the unit queues four events until the cursor, L - 2 behind, applies them
  std::deque<int64_t> applied_at;
  auto queue_room = [&](int64_t c, int need) {
    while (!applied_at.empty() && applied_at.front() < c) applied_at.pop_front();
    return static_cast<int>(applied_at.size()) + need <= 3;
  };
  auto queue_push = [&](int64_t c, uint32_t ts) {
    int64_t at = c + std::max<int64_t>(gdf::ts_diff(ts, static_cast<uint32_t>(c) & gdf::kTsMask), 0) + kL;
    if (!applied_at.empty()) at = std::max(at, applied_at.back() + 1);
    applied_at.push_back(at);
  };
  int pmax = 1 << opt.bw;
  std::vector<int> primaries;
  if (opt.primary >= 0)
    primaries.push_back(opt.primary);
  else
    for (int p = 0; p < pmax; ++p) primaries.push_back(p);

  for (int p : primaries) {
    // CONFIGURATION AT A SWAP
    in.cfg.primary = static_cast<unsigned>(p);
    in.cfg.chain_mask = (p % 3 == 2) ? (1 + rng() % 15) : 0xF;
    in.clear = true;
    src.draw();
    uint64_t seg_start = b.cycle_;
    b.lanes_from_ = static_cast<uint32_t>(seg_start + 1300) & gdf::kTsMask;
    // the beat valid in the clear cycle still carries the old history, so it is compared too
    b.meas_from_ = static_cast<uint32_t>(seg_start + (seg_start == 0 ? 1 : 0)) & gdf::kTsMask;
    std::printf("segment primary %d chain mask %x from cycle %" PRIu64 "\n", p, in.cfg.chain_mask, seg_start);
    for (int64_t k = 0; k < opt.seg_cycles; ++k) {
      const int64_t c = static_cast<int64_t>(b.cycle_);
      const uint32_t ts = static_cast<uint32_t>(c) & gdf::kTsMask;
      if (k > 0) in.clear = false;
      in.relock_valid = in.rx_lock = in.rx_close = false;

      // SAMPLES
      bool burst = ((c / 700) % 9) == 4;
      for (int n = 0; n < kN; ++n) src.sample(b.cycle_, burst, in.adc_i[n], in.adc_q[n], n);

      // THETA
      if (c >= next_theta) {
        int n = static_cast<int>(rng() % kN);
        double x = uni(rng);
        in.theta[n] = x < 0.1 ? static_cast<int>(rng() % 1024) - 512 : static_cast<int>(rng() % 161) - 60;
        next_theta = c + 1 + static_cast<int64_t>(rng() % 300);
      }

      // RELOCK, at least L apart; early, on time and late
      if (c >= next_relock) {
        int kind = static_cast<int>(rng() % 3);
        int64_t r = kind == 0 ? c + static_cast<int64_t>(rng() % 400)
                              : (kind == 1 ? c - static_cast<int64_t>(rng() % 900) : c - kL + 19 - static_cast<int64_t>(rng() % 200));
        in.relock_valid = true;
        in.relock_ts = static_cast<uint32_t>(r) & gdf::kTsMask;
        for (int n = 0; n < kN; ++n) in.theta[n] = static_cast<int>(rng() % 121) - 40;
        // a relock window stays open until the cursor passes max(c, r), so the next pulse waits L after that
        next_relock = std::max(c, r) + kL + 10 + static_cast<int64_t>(rng() % 1500);
        if (opt.verbose) std::printf("relock pulse cycle %lld relock_ts %06x\n", static_cast<long long>(c), in.relock_ts);
      }

      // RECEPTIONS
      if (!rx_open && c >= next_lock && in.enable) {
        uint32_t t0 = static_cast<uint32_t>(c - static_cast<int64_t>(rng() % 24)) & gdf::kTsMask;
        if ((!have_close || gdf::ts_diff(t0, last_close_ts) > 0) && queue_room(c, 2)) {
          queue_push(c, t0);
          rx_num = (rx_num + 1) & 15;
          in.rx_lock = true;
          in.rx_lock_kind = (rng() % 4) == 0;
          in.rx_lock_ts = t0;
          in.rx_lock_num = rx_num;
          last_lock_ts = t0;
          rx_open = true;
          next_close = c + 100 + static_cast<int64_t>(rng() % 1500);
          // directed overflow: starve one stream over the START or the tlast beat
          if (rng() % 2 == 0) {
            int s = static_cast<int>(rng() % gdf::kStreams);
            int64_t beat_time = static_cast<int64_t>(c) + kL;
            if (directed % 2 == 1) beat_time = next_close + kL;
            starve_from[s] = beat_time - 20 * gdf::kSpacing[s] - 8;
            starve_to[s] = beat_time + 3 * gdf::kSpacing[s];
            ++directed;
          }
        }
      }
      if (rx_open && c >= next_close) {
        // the close time is never ahead of the push (t1 <= c), as the output stage expects
        int64_t t1 = c - static_cast<int64_t>(rng() % 24);
        uint32_t t1ts = static_cast<uint32_t>(t1) & gdf::kTsMask;
        if (gdf::ts_diff(t1ts, last_lock_ts) <= 0) t1ts = (last_lock_ts + 1) & gdf::kTsMask;
        in.rx_close = true;
        in.rx_close_abort = (rng() % 3) == 0;
        in.rx_close_ts = t1ts;
        queue_push(c, t1ts);
        last_close_ts = t1ts;
        have_close = true;
        rx_open = false;
        next_lock = std::max<int64_t>(c, t1) + 40 + static_cast<int64_t>(rng() % 1200);
      }

      // ENABLE: a soft stop closes an open reception with an abort at the fall
      if (enable_off_at < 0 && k == opt.seg_cycles / 2 && (p % 2) == 1) {
        enable_off_at = c;
        enable_on_at = c + 300 + static_cast<int64_t>(rng() % 600);
      }
      if (c == enable_off_at) {
        in.enable = false;
        if (rx_open && !in.rx_close && !in.rx_lock) {
          in.rx_close = true;
          in.rx_close_abort = true;
          in.rx_close_ts = ts;
          queue_push(c, ts);
          last_close_ts = ts;
          have_close = true;
          rx_open = false;
        }
      }
      if (c == enable_on_at) {
        in.enable = true;
        enable_off_at = enable_on_at = -1;
        next_lock = c + 50;
      }

      // BACKPRESSURE
      for (int s = 0; s < gdf::kStreams; ++s) {
        bool starve = c >= starve_from[s] && c < starve_to[s];
        in.tready[s] = !starve && uni(rng) < 0.8;
      }

      b.cycle(in);
    }
  }
  // drain
  in.rx_lock = in.rx_close = in.relock_valid = false;
  for (int k = 0; k < kL + 400; ++k) {
    for (int s = 0; s < gdf::kStreams; ++s) in.tready[s] = true;
    b.cycle(in);
  }

  std::printf("cycles %" PRIu64 ", stream checks %" PRIu64 ", measurement samples %" PRIu64 "\n", b.cycle_, b.checks_,
              b.meas_checks_);
  bool coverage = true;
  for (int s = 0; s < gdf::kStreams; ++s) {
    std::printf("%-5s beats %6" PRIu64 " lanes compared %6" PRIu64 " dropped %4" PRIu64
                " START %3" PRIu64 " tlast %3" PRIu64 " RELOCK %3" PRIu64 " START after gap %2" PRIu64
                " tlast after gap %2" PRIu64 "\n",
                gdf::kStreamName[s], b.beats_[s], b.lane_checks_[s], b.ovf_count_[s], b.start_seen_[s], b.last_seen_[s],
                b.relock_seen_[s], b.start_moved_[s], b.last_moved_[s]);
    coverage = coverage && b.beats_[s] > 0 && b.start_seen_[s] > 0 && b.last_seen_[s] > 0;
  }
  uint64_t moved_start = 0, moved_last = 0;
  for (int s = 0; s < gdf::kStreams; ++s) {
    moved_start += b.start_moved_[s];
    moved_last += b.last_moved_[s];
  }
  coverage = coverage && moved_start > 0 && moved_last > 0 && b.meas_checks_ > 0;
  if (opt.meas_lat_check) coverage = b.meas_checks_ > 0;
  if (opt.ovf_exact) {
    uint64_t drops = 0;
    for (int s = 0; s < gdf::kStreams; ++s) drops += b.ovf_count_[s];
    coverage = drops > 0;
  }
  // the tree input is two cycles behind the ADC port
  bool meas_lat_ok = b.meas_lat_ == gdf::kMeasStampLat;
  std::printf("measurement leg timestamp latency from the ADC port %" PRId64 " cycles (expected %d)\n",
              b.meas_lat_, gdf::kMeasStampLat);

  if (!meas_lat_ok && opt.meas_lat_check) ++b.errors_;
  for (auto &kv : b.error_kinds_) std::printf("mismatch kind %-20s %" PRIu64 "\n", kv.first.c_str(), kv.second);
  std::printf("mismatches %" PRIu64 " (target 0), coverage of forced START and tlast drops %s\n", b.errors_,
              coverage ? "met" : "NOT met");
  if (b.errors_ == 0 && coverage) {
    std::printf("PASS %s\n", opt.test.c_str());
    return 0;
  }
  std::printf("FAIL %s: %" PRIu64 " mismatches%s\n", opt.test.c_str(), b.errors_, coverage ? "" : ", coverage not met");
  return 1;
}

// Capture run for the floating-point checks: stimulus from a file, outputs to a file
int run_capture(const Options &opt, const gdf::ChzCoefficients &coef) {
  std::ifstream f(opt.stim, std::ios::binary);
  if (!f) {
    std::printf("FAIL %s: cannot read %s\n", opt.test.c_str(), opt.stim.c_str());
    return 1;
  }
  std::vector<int16_t> raw((std::istreambuf_iterator<char>(f)), {});
  f.seekg(0, std::ios::end);
  size_t bytes = static_cast<size_t>(f.tellg());
  f.seekg(0);
  raw.assign(bytes / 2, 0);
  f.read(reinterpret_cast<char *>(raw.data()), static_cast<std::streamsize>(bytes));
  size_t cycles = raw.size() / (2 * kN);
  FILE *out = std::fopen(opt.out.c_str(), "w");
  if (!out) {
    std::printf("FAIL %s: cannot write %s\n", opt.test.c_str(), opt.out.c_str());
    return 1;
  }
  Bench b(opt, coef);
  b.reset();
  gdf::ChzIn in;
  in.cfg.bw = opt.bw;
  in.cfg.primary = static_cast<unsigned>(std::max(opt.primary, 0));
  b.lanes_from_ = 1300;
  b.meas_from_ = 700;
  for (size_t c = 0; c < cycles + kL + 64; ++c) {
    for (int n = 0; n < kN; ++n) {
      // the sample of ADC time t is on the tree input in cycle t + 2
      size_t t = c >= 2 ? c - 2 : cycles;
      in.adc_i[n] = t < cycles ? raw[(t * kN + n) * 2] : 0;
      in.adc_q[n] = t < cycles ? raw[(t * kN + n) * 2 + 1] : 0;
    }
    b.apply(in);
    b.dut_.ts_now = static_cast<uint32_t>(c);
    b.dut_.eval();
    for (int s = 0; s < gdf::kStreams; ++s) {
      Bench::Seen seen = b.stream(s);
      if (!seen.tvalid) continue;
      std::fprintf(out, "%d %u", s, static_cast<unsigned>(seen.beat.ts()));
      for (int n = 0; n < kN; ++n)
        std::fprintf(out, " %d %d", gdf::sign_extend(seen.beat.lane[n] & 0xFFFF, 16),
                     gdf::sign_extend(seen.beat.lane[n] >> 16, 16));
      std::fprintf(out, "\n");
    }
    if (b.dut_.meas_valid) {
      for (int k = 0; k < gdf::kLegs; ++k) {
        std::fprintf(out, "%d %u", 8 + k, static_cast<unsigned>(c));
        for (int n = 0; n < kN; ++n)
          std::fprintf(out, " %d %d", gdf::sign_extend(get_bits(b.dut_.meas_i.data(), 128 * n + 16 * k, 16), 16),
                       gdf::sign_extend(get_bits(b.dut_.meas_q.data(), 128 * n + 16 * k, 16), 16));
        std::fprintf(out, "\n");
      }
    }
    gdf::ChzOut exp;
    in.ts_now = static_cast<uint32_t>(c);
    b.model_.step(in, exp);
    b.compare(in, exp);
    b.tick_dut();
    ++b.cycle_;
  }
  std::fclose(out);
  std::printf("capture %zu cycles, model mismatches %" PRIu64 "\n", cycles, b.errors_);
  return 0;
}

// Leg delay as the interface specification defines it: the largest group delay
// over the L-STF band, ADC port to leg, measured on the RTL with tone pairs.
int run_delay(const Options &opt, const gdf::ChzCoefficients &coef) {
  constexpr double kPi = 3.14159265358979323846;
  constexpr double kHalfStep = 0.125;  // MHz either side of each offset
  constexpr double kAmp = 1500.0;
  constexpr int kSettle = 800;
  constexpr int kBeats = 64;
  Bench b(opt, coef);
  b.reset();
  double worst = -1.0;
  unsigned worst_bw = 0;
  int worst_leg = 0;
  double worst_offset = 0.0;
  bool ok = true;
  for (unsigned bw = 0; bw < 4; ++bw) {
    const int legs = 1 << bw;
    double leg_worst = -1.0;
    for (int k = 0; k < legs; ++k) {
      const double centre = -10.0 * legs + 10.0 + 20.0 * k;
      std::vector<double> freqs;
      for (int i = 0; i <= 30; ++i) {
        freqs.push_back(centre - 7.5 + 0.5 * i - kHalfStep);
        freqs.push_back(centre - 7.5 + 0.5 * i + kHalfStep);
      }
      std::vector<std::complex<double>> resp(freqs.size());
      for (size_t first = 0; first < freqs.size(); first += kN) {
        gdf::ChzIn in;
        in.cfg.bw = bw;
        in.cfg.primary = 0;
        std::complex<double> acc[kN];
        int beats = 0;
        for (int c = 0; beats < kBeats; ++c) {
          const uint64_t cyc = b.cycle_;
          for (int n = 0; n < kN; ++n) {
            // the sample of ADC time t is on the tree input in cycle t + 2
            double f = first + n < freqs.size() ? freqs[first + n] : 0.0;
            double a = 2.0 * kPi * f * (static_cast<double>(cyc) - 2.0) / 320.0;
            in.adc_i[n] = gdf::sat(std::lround(kAmp * std::cos(a)), 12);
            in.adc_q[n] = gdf::sat(std::lround(kAmp * std::sin(a)), 12);
          }
          b.apply(in);
          b.dut_.ts_now = static_cast<uint32_t>(cyc) & gdf::kTsMask;
          b.dut_.eval();
          if (c >= kSettle && b.dut_.meas_valid) {
            for (int n = 0; n < kN; ++n) {
              double f = first + n < freqs.size() ? freqs[first + n] : 0.0;
              double yi = gdf::sign_extend(get_bits(b.dut_.meas_i.data(), 128 * n + 16 * k, 16), 16);
              double yq = gdf::sign_extend(get_bits(b.dut_.meas_q.data(), 128 * n + 16 * k, 16), 16);
              double a = 2.0 * kPi * (f - centre) * static_cast<double>(cyc) / 320.0;
              acc[n] += std::complex<double>(yi, yq) * std::polar(1.0, -a);
            }
            ++beats;
          }
          b.tick_dut();
          ++b.cycle_;
        }
        for (int n = 0; n < kN && first + n < freqs.size(); ++n) resp[first + n] = acc[n];
      }
      for (size_t i = 0; i < freqs.size(); i += 2) {
        double dphi = std::arg(resp[i + 1] / resp[i]);
        double delay = -dphi / (2.0 * kPi * 2.0 * kHalfStep / 320.0);
        double gain = std::abs(resp[i]) / (kBeats * kAmp * 8.0);
        if (gain < 0.5 || gain > 2.0) {
          std::printf("width %d leg %d offset %+.2f MHz: leg gain %.3f of nominal, tone lost\n", 20 << bw, k,
                      freqs[i] + kHalfStep - centre, gain);
          ok = false;
        }
        if (delay > leg_worst) leg_worst = delay;
        if (delay > worst) {
          worst = delay;
          worst_bw = bw;
          worst_leg = k;
          worst_offset = freqs[i] + kHalfStep - centre;
        }
      }
    }
    std::printf("width %3d MHz: largest group delay over +/-7.5 MHz %.1f cycles (%.3f us)\n", 20 << bw, leg_worst,
                leg_worst / 320.0);
  }
  std::printf("measurement leg delay from the ADC port %.1f cycles, %.3f us, width %d leg %d offset %+.2f MHz"
              " (target <= %d cycles, 0.600 us)\n",
              worst, worst / 320.0, 20 << worst_bw, worst_leg, worst_offset, gdf::kMeasLatTarget);
  if (ok && worst >= 0.0 && worst <= gdf::kMeasLatTarget) {
    std::printf("PASS %s\n", opt.test.c_str());
    return 0;
  }
  std::printf("FAIL %s: delay %.1f cycles against %d%s\n", opt.test.c_str(), worst, gdf::kMeasLatTarget,
              ok ? "" : ", a tone was lost");
  return 1;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Options opt;
  for (int a = 1; a < argc; ++a) {
    const char *s = argv[a];
    char buf[512];
    unsigned u;
    int i;
    uint64_t v;
    long long ll;
    if (std::sscanf(s, "+mode=%511s", buf) == 1) opt.mode = buf;
    if (std::sscanf(s, "+test=%511s", buf) == 1) opt.test = buf;
    if (std::sscanf(s, "+bw=%u", &u) == 1) opt.bw = u;
    if (std::sscanf(s, "+primary=%d", &i) == 1) opt.primary = i;
    if (std::sscanf(s, "+seed=%" SCNu64, &v) == 1) opt.seed = v;
    if (std::sscanf(s, "+seg=%lld", &ll) == 1) opt.seg_cycles = ll;
    if (std::sscanf(s, "+ovf_exact=%d", &i) == 1) opt.ovf_exact = i != 0;
    if (std::sscanf(s, "+meas_lat_check=%d", &i) == 1) opt.meas_lat_check = i != 0;
    if (std::strcmp(s, "+verbose") == 0) opt.verbose = true;
    if (std::sscanf(s, "+coef=%511s", buf) == 1) opt.coef = buf;
    if (std::sscanf(s, "+stim=%511s", buf) == 1) opt.stim = buf;
    if (std::sscanf(s, "+out=%511s", buf) == 1) opt.out = buf;
  }
  try {
    gdf::ChzCoefficients coef = gdf::ChzCoefficients::load(opt.coef);
    if (opt.mode == "capture") return run_capture(opt, coef);
    if (opt.mode == "delay") return run_delay(opt, coef);
    return run_bitexact(opt, coef);
  } catch (const std::exception &e) {
    std::printf("FAIL %s: %s\n", opt.test.c_str(), e.what());
    return 1;
  }
}
