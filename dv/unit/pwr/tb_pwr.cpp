#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Vgdf_pwr.h"
#include "verilated.h"

namespace {

constexpr int kChains = 4;
constexpr int kLegs = 8;
int kMeasLat = 0;  // read from gdf_defs.vh
int kFillLat = 0;  // GDF_ADC_LAT + GDF_MEAS_TREE_LAT + PWR_SPAN_OLD, the E of the power notes

int read_param(const char *path, const char *name) {
  FILE *f = std::fopen(path, "r");
  if (!f) return 0;
  char line[256];
  std::string key = std::string(name) + " =";
  int v = 0;
  while (std::fgets(line, sizeof line, f)) {
    const char *p = std::strstr(line, key.c_str());
    if (p) v = std::atoi(p + key.size());
  }
  std::fclose(f);
  return v;
}
constexpr int kPhase = 5;  // meas_valid when (ts % 16) == kPhase
constexpr long kWatchdog = 200000;

struct Level {
  double amp[kChains][kLegs];  // leg amplitude in LSB
  double adc_amp[kChains];     // ADC amplitude in LSB
};

class Bench {
 public:
  Vgdf_pwr dut;
  long cyc = 0;  // ADC timestamp of the current cycle
  std::mt19937 rng{12345};
  std::string name;
  int fails = 0;

  int rho[kChains] = {40, 40, 40, 40};
  int cal[kChains] = {104, 104, 104, 104};
  int settling[kChains] = {0, 0, 0, 0};
  int settle_end[kChains] = {0, 0, 0, 0};
  int short_win = 16;
  int long_win = 40;
  int primary = 0;
  int mask = 0xF;
  int bw = 3;
  int clear = 0;
  long updates = 0;  // meas_valid cycles since reset

  // Leg sample by update index, chain and leg, before rounding. Unset, the legs take the level
  // with a random phase.
  std::function<std::complex<double>(long, int, int)> leg_value;

  // Loss power of the power notes (section "Loss power") from the driven samples: the primary
  // samples each chain counts by the window rules, signed, and X and n of every update.
  struct LossRef {
    long u;
    int n[kChains];
    double x[kChains];
    int rho[kChains];
  };
  long restart_at[kChains] = {-1, -1, -1, -1};  // reset is a restart in the cycle before cycle 0
  std::deque<std::complex<double>> loss_win[kChains];
  std::deque<LossRef> loss_ref;

  // Level by ADC time (centre time for legs)
  std::function<void(long, Level &)> level;
  // Leg sample powers by arrival cycle, and ADC powers by cycle of the cond port.
  std::deque<std::pair<long, std::vector<double>>> leg_hist;
  std::deque<std::pair<long, std::vector<double>>> adc_hist;

  explicit Bench(const std::string &n) : name(n) {}

  void fail(const char *fmt, double a, double b, long t) {
    if (fails < 10) {
      std::printf("mismatch at %ld: ", t);
      std::printf(fmt, a, b);
      std::printf("\n");
    }
    fails++;
  }

  static int16_t sat16(double v) {
    long r = std::lround(v);
    if (r > 32767) r = 32767;
    if (r < -32768) r = -32768;
    return static_cast<int16_t>(r);
  }
  static int16_t sat12(double v) {
    long r = std::lround(v);
    if (r > 2047) r = 2047;
    if (r < -2048) r = -2048;
    return static_cast<int16_t>(r);
  }

  void reset() {
    dut.rst_n = 0;
    dut.clk = 0;
    dut.enable = 1;
    dut.clear = 0;
    dut.eval();
    for (int i = 0; i < 4; i++) {
      dut.clk = 1;
      dut.eval();
      dut.clk = 0;
      dut.eval();
    }
    dut.rst_n = 1;
    dut.eval();
    cyc = 0;
  }

  void step() {
    if (cyc > kWatchdog) {
      std::printf("FAIL %s: cycle watchdog\n", name.c_str());
      std::exit(1);
    }
    Level lv{};
    std::uniform_real_distribution<double> ph(0.0, 2.0 * M_PI);
    // ADC: the cond sample of this cycle is the ADC sample of cyc - 2.
    level(cyc - 2, lv);
    std::vector<double> adc_p(kChains);
    for (int n = 0; n < kChains; n++) {
      double a = lv.adc_amp[n];
      double p = ph(rng);
      int16_t i = sat12(a * std::cos(p));
      int16_t q = sat12(a * std::sin(p));
      adc_p[n] = double(i) * i + double(q) * q;
      uint64_t word_i = uint64_t(i & 0xfff) << (12 * n);
      uint64_t word_q = uint64_t(q & 0xfff) << (12 * n);
      uint64_t keep = ~(uint64_t(0xfff) << (12 * n));
      dut.adc_i = (dut.adc_i & keep) | word_i;
      dut.adc_q = (dut.adc_q & keep) | word_q;
    }
    adc_hist.push_back({cyc, adc_p});
    if (adc_hist.size() > 2000) adc_hist.pop_front();
    for (int n = 0; n < kChains; n++)
      if (settling[n] || settle_end[n] || clear) restart_at[n] = cyc;
    bool mv = (cyc % 16) == kPhase;
    dut.meas_valid = mv;
    if (mv) {
      Level ml{};
      level(cyc - kMeasLat, ml);
      std::vector<double> leg_p(kChains * kLegs);
      LossRef ref{};
      ref.u = cyc;
      const int win = std::min(std::max(short_win, 4), 32);
      for (int n = 0; n < kChains; n++) {
        for (int k = 0; k < kLegs; k++) {
          int16_t i, q;
          if (leg_value) {
            std::complex<double> v = leg_value(updates, n, k);
            i = sat16(v.real());
            q = sat16(v.imag());
          } else {
            double a = ml.amp[n][k];
            double p = ph(rng);
            i = sat16(a * std::cos(p));
            q = sat16(a * std::sin(p));
          }
          leg_p[n * kLegs + k] = double(i) * i + double(q) * q;
          if (k == primary) {
            // A restart in the 16 cycles up to the update empties the window, and a sample counts
            // when its oldest tap is at or after the last restart.
            std::deque<std::complex<double>> &w = loss_win[n];
            double sign = (bw != 0 && (updates & 1)) ? -1.0 : 1.0;
            if (restart_at[n] >= cyc - 15) {
              w.clear();
            } else if (cyc - kFillLat >= restart_at[n]) {
              w.push_back(sign * std::complex<double>(i, q));
              if ((int)w.size() > win) w.pop_front();
            }
            double sum = 0.0;
            std::complex<double> y = 0.0;
            for (const std::complex<double> &x : w) {
              sum += std::norm(x);
              y += x;
            }
            ref.n[n] = (int)w.size();
            ref.x[n] = ref.n[n] == win ? ref.n[n] * sum - std::norm(y) : sum;
            ref.rho[n] = rho[n];
          }
          int word = (n * 128 + 16 * k) / 32;
          int sh = (16 * k) % 32;
          dut.meas_i[word] = (dut.meas_i[word] & ~(0xffffu << sh)) | (uint32_t(uint16_t(i)) << sh);
          dut.meas_q[word] = (dut.meas_q[word] & ~(0xffffu << sh)) | (uint32_t(uint16_t(q)) << sh);
        }
      }
      leg_hist.push_back({cyc, leg_p});
      if (leg_hist.size() > 2000) leg_hist.pop_front();
      loss_ref.push_back(ref);
      if (loss_ref.size() > 64) loss_ref.pop_front();
      updates++;
    }
    dut.ts_now = cyc & 0xffffff;
    uint32_t r = 0;
    uint64_t c = 0;
    int s = 0, e = 0;
    for (int n = 0; n < kChains; n++) {
      r |= uint32_t(rho[n] & 0xff) << (8 * n);
      c |= uint64_t(cal[n] & 0xfff) << (12 * n);
      s |= settling[n] << n;
      e |= settle_end[n] << n;
    }
    dut.rho = r;
    dut.cfg_cal = c;
    dut.settling = s;
    dut.settle_end = e;
    dut.cfg_chain_mask = mask;
    dut.cfg_bw = bw;
    dut.clear = clear;
    dut.cfg_primary = primary;
    dut.cfg_short_win = short_win;
    dut.cfg_long_win = long_win;
    dut.clk = 0;
    dut.eval();
    dut.clk = 1;
    dut.eval();
    cyc++;
  }

  static int field(const uint32_t *words, int lsb) {
    int w = lsb / 32, b = lsb % 32;
    uint64_t v = words[w];
    if (b > 20) v |= uint64_t(words[w + 1]) << 32;
    int x = int((v >> b) & 0xfff);
    return x >= 2048 ? x - 4096 : x;
  }
  static int field64(uint64_t v, int lsb) {
    int x = int((v >> lsb) & 0xfff);
    return x >= 2048 ? x - 4096 : x;
  }
  static int field12(int v) { return v >= 2048 ? v - 4096 : v; }
  int adc_dbfs(int n) const { return field64(dut.adc_dbfs, 12 * n); }
  int p20_dbfs(int n) const { return field64(dut.p20_dbfs, 12 * n); }
  int sub_dbm(int k) const { return field(dut.sub_dbm.data(), 12 * k); }
  int ed_dbm(int k) const { return field(dut.ed_dbm.data(), 12 * k); }
  int loss_dbm() const { return field12(dut.loss_dbm); }
  int p20_dbm() const { return field12(dut.p20_dbm); }

  static double qdb(double x) { return 40.0 * std::log10(x); }
};

// Mean leg power over the last n counted updates arriving at or before cycle u.
double leg_mean(const Bench &b, long u_last, int n_samples, int chain, int leg, long first_ok) {
  double sum = 0.0;
  int got = 0;
  for (auto it = b.leg_hist.rbegin(); it != b.leg_hist.rend() && got < n_samples; ++it) {
    if (it->first > u_last) continue;
    if (it->first < first_ok) break;
    sum += it->second[chain * kLegs + leg];
    got++;
  }
  return got ? sum / got : 0.0;
}

double adc_mean(const Bench &b, long u_last, int blocks, int chain) {
  double sum = 0.0;
  int got = 0;
  for (auto it = b.adc_hist.rbegin(); it != b.adc_hist.rend(); ++it) {
    if (it->first > u_last) continue;
    if (it->first <= u_last - 16 * blocks) break;
    sum += it->second[chain];
    got++;
  }
  return got ? sum / got : 0.0;
}

int finish(Bench &b, long checks) {
  if (checks == 0) {
    std::printf("FAIL %s: no checks made\n", b.name.c_str());
    return 1;
  }
  if (b.fails) {
    std::printf("FAIL %s: %d of %ld checks out of tolerance\n", b.name.c_str(), b.fails, checks);
    return 1;
  }
  std::printf("checks %ld\nPASS %s\n", checks, b.name.c_str());
  return 0;
}

// Short-window latency from meas_valid to short_valid, found once and checked.
constexpr int kShortLat = 27;

int test_short(const std::string &name, bool noise) {
  Bench b(name);
  std::normal_distribution<double> g(0.0, 1.0);
  double amps[kChains][kLegs];
  double adc_amp[kChains] = {1000.0, 300.0, 60.0, 1500.0};
  int rhos[kChains] = {40, 50, 60, 30};
  for (int n = 0; n < kChains; n++) {
    b.rho[n] = rhos[n];
    b.cal[n] = 100 + 4 * n;
    for (int k = 0; k < kLegs; k++) amps[n][k] = 200.0 * (1 + k) * (1 + n);
  }
  std::mt19937 nrng(7);
  b.level = [&](long, Level &lv) {
    for (int n = 0; n < kChains; n++) {
      lv.adc_amp[n] = noise ? adc_amp[n] * std::fabs(g(nrng)) : adc_amp[n];
      for (int k = 0; k < kLegs; k++) lv.amp[n][k] = noise ? amps[n][k] * std::fabs(g(nrng)) : amps[n][k];
    }
  };
  b.reset();
  long checks = 0;
  while (b.cyc < 8000) {
    if (b.dut.short_valid && b.cyc > 1500) {
      long u = b.cyc - kShortLat;
      if ((u % 16) != kPhase) b.fail("short_valid phase %g %g", double(u % 16), kPhase, b.cyc);
      for (int n = 0; n < kChains; n++) {
        double ea = Bench::qdb(adc_mean(b, u, b.short_win, n) / 4194304.0);
        if (std::fabs(b.adc_dbfs(n) - ea) > 1.0) b.fail("adc_dbfs %g expected %g", b.adc_dbfs(n), ea, b.cyc);
        double ep = Bench::qdb(leg_mean(b, u, b.short_win, n, b.primary, 0) / 1073741824.0);
        if (std::fabs(b.p20_dbfs(n) - ep) > 1.0) b.fail("p20_dbfs %g expected %g", b.p20_dbfs(n), ep, b.cyc);
        checks += 2;
      }
      for (int k = 0; k < kLegs; k++) {
        double lin = 0.0;
        for (int n = 0; n < kChains; n++) {
          double p = leg_mean(b, u, b.short_win, n, k, 0) / 1073741824.0;
          lin += p * std::pow(10.0, (-b.rho[n] + b.cal[n] / 4.0) / 10.0);
        }
        double e = Bench::qdb(lin / kChains);
        if (std::fabs(b.sub_dbm(k) - e) > 1.5) b.fail("sub_dbm %g expected %g", b.sub_dbm(k), e, b.cyc);
        checks++;
      }
      if (Bench::field12(b.dut.p20_dbm) != b.sub_dbm(b.primary)) b.fail("p20_dbm %g sub %g", Bench::field12(b.dut.p20_dbm), b.sub_dbm(b.primary), b.cyc);
      if (!b.dut.short_full || b.dut.short_fill != 0xF) b.fail("fill %g full %g", b.dut.short_fill, b.dut.short_full, b.cyc);
      checks += 2;
    }
    b.step();
  }
  return finish(b, checks);
}

int test_settle() {
  Bench b("pwr_settle");
  long t_strobe = 3001, t_end = 3001 + 64;
  b.level = [&](long t, Level &lv) {
    for (int n = 0; n < kChains; n++) {
      lv.adc_amp[n] = (t >= t_end) ? 800.0 : (t >= t_strobe ? 2047.0 : 100.0);
      for (int k = 0; k < kLegs; k++) lv.amp[n][k] = (t >= t_end) ? 4000.0 : (t >= t_strobe ? 30000.0 : 400.0);
    }
  };
  b.reset();
  long checks = 0;
  bool seen_low = false;
  long fill_rise = -1, full_rise = -1;
  while (b.cyc < 7000) {
    for (int n = 0; n < kChains; n++) {
      b.settling[n] = (b.cyc >= t_strobe && b.cyc < t_end) ? 1 : 0;
      b.settle_end[n] = (b.cyc == t_end) ? 1 : 0;
    }
    if (b.dut.short_valid && b.cyc > t_strobe + kShortLat + 16) {
      long u = b.cyc - kShortLat;
      // Counted measurement samples: u - E >= t_r, t_r = t_end (last restart cycle).
      long first_ok = t_end + kFillLat;
      int n_meas = 0;
      for (auto &e : b.leg_hist)
        if (e.first >= first_ok && e.first <= u) n_meas++;
      if (n_meas > b.short_win) n_meas = b.short_win;
      bool fill = b.dut.short_fill == 0xF;
      if (fill != (n_meas > 0)) b.fail("short_fill %g expected %g", fill, n_meas > 0, b.cyc);
      if (n_meas == 0) seen_low = true;
      if (n_meas > 0 && fill_rise < 0) fill_rise = u;
      if (n_meas > 0) {
        double ep = Bench::qdb(leg_mean(b, u, n_meas, 0, 0, first_ok) / 1073741824.0);
        if (std::fabs(b.p20_dbfs(0) - ep) > 1.0) b.fail("p20_dbfs %g expected %g", b.p20_dbfs(0), ep, b.cyc);
        checks++;
      }
      // ADC blocks counted when u - 17 >= t_end.
      int n_adc = 0;
      for (long v = u; v - 17 >= t_end && n_adc < b.short_win; v -= 16) n_adc++;
      if (n_adc > 0) {
        double ea = Bench::qdb(adc_mean(b, u, n_adc, 1) / 4194304.0);
        if (std::fabs(b.adc_dbfs(1) - ea) > 1.0) b.fail("adc_dbfs %g expected %g", b.adc_dbfs(1), ea, b.cyc);
        checks++;
      } else if (b.adc_dbfs(1) != -2048) {
        b.fail("adc_dbfs %g expected empty %g", b.adc_dbfs(1), -2048, b.cyc);
      }
      bool full_exp = n_meas == b.short_win;
      if (bool(b.dut.short_full) != full_exp) b.fail("short_full %g expected %g", b.dut.short_full, full_exp, b.cyc);
      if (full_exp && full_rise < 0) full_rise = u;
      checks += 2;
    }
    b.step();
  }
  if (!seen_low || fill_rise < 0 || full_rise < 0) {
    std::printf("FAIL pwr_settle: fill events not seen\n");
    return 1;
  }
  std::printf("first counted update %ld cycles after settle end, full after %ld\n", fill_rise - t_end,
              full_rise - t_end);
  return finish(b, checks);
}

// Long window: rho steps by 30 dB with the leg level following, antenna power constant.
int test_ed_rho_step() {
  Bench b("pwr_ed_rho_step");
  long t_strobe = 6003, t_end = t_strobe + 64;
  double amp_hi = 3000.0;                            // at rho 40
  double amp_lo = amp_hi * std::pow(10.0, -1.5);     // at rho 10
  b.level = [&](long t, Level &lv) {
    for (int n = 0; n < kChains; n++) {
      lv.adc_amp[n] = 100.0;
      for (int k = 0; k < kLegs; k++) {
        double a = (t < t_strobe) ? amp_hi : amp_lo;
        if (t >= t_strobe && t < t_end) a = 25000.0;  // settling garbage
        lv.amp[n][k] = a * (1.0 + 0.1 * k);
      }
    }
  };
  b.reset();
  long checks = 0;
  while (b.cyc < 12000) {
    for (int n = 0; n < kChains; n++) {
      b.rho[n] = (b.cyc >= t_strobe) ? 10 : 40;
      b.settling[n] = (b.cyc >= t_strobe && b.cyc < t_end) ? 1 : 0;
      b.settle_end[n] = (b.cyc == t_end) ? 1 : 0;
    }
    if (b.dut.long_valid && b.dut.long_full) {
      for (int k = 0; k < kLegs; k++) {
        double a = amp_hi * (1.0 + 0.1 * k);
        double e = Bench::qdb(a * a / 1073741824.0) - 4 * 40 + 104;
        if (std::fabs(b.ed_dbm(k) - e) > 2.0) b.fail("ed_dbm %g expected %g", b.ed_dbm(k), e, b.cyc);
        checks++;
      }
    }
    b.step();
  }
  return finish(b, checks);
}

// Long window reaction: steps at threshold +1 dB, and release from -40 dBm.
int test_ed_react(bool up) {
  Bench b(up ? "pwr_ed_react_up" : "pwr_ed_react_down");
  const double thresh = -62.0, hyst = 3.0;
  double low_dbm = up ? -90.0 : thresh - hyst - 1.0;
  double high_dbm = up ? thresh + 1.0 : -40.0;
  long t0 = 8000 + 7;
  auto amp_for = [&](double dbm) {
    double dbfs = dbm + 40 - 26;  // rho 40, cal 26 dB
    return std::sqrt(1073741824.0 * std::pow(10.0, dbfs / 10.0));
  };
  b.level = [&](long t, Level &lv) {
    bool before = t < t0;
    double dbm = up ? (before ? low_dbm : high_dbm) : (before ? high_dbm : low_dbm);
    for (int n = 0; n < kChains; n++) {
      lv.adc_amp[n] = 100.0;
      for (int k = 0; k < kLegs; k++) lv.amp[n][k] = amp_for(dbm);
    }
  };
  b.reset();
  long checks = 0, reacted = -1;
  while (b.cyc < t0 + 3000) {
    if (b.dut.long_valid && b.dut.long_full && b.cyc > t0 && reacted < 0) {
      double v = b.ed_dbm(0) / 4.0;
      bool ok = up ? (v >= thresh) : (v < thresh - hyst);
      if (ok) reacted = b.cyc - t0;
      checks++;
    }
    b.step();
  }
  if (reacted < 0 || reacted > 1280) {
    std::printf("FAIL %s: reaction %ld cycles, limit 1280\n", b.name.c_str(), reacted);
    return 1;
  }
  std::printf("reaction %ld cycles\n", reacted);
  return finish(b, checks);
}

int test_hist() {
  Bench b("pwr_hist");
  long t_stf = 10000 + 3;
  b.primary = 2;
  double in_amp[kLegs], out_amp = 30.0;
  for (int k = 0; k < kLegs; k++) in_amp[k] = 1000.0 * (1 + k);
  b.level = [&](long t, Level &lv) {
    bool in = t >= t_stf && t < t_stf + 1280;
    for (int n = 0; n < kChains; n++) {
      lv.adc_amp[n] = 100.0;
      for (int k = 0; k < kLegs; k++) lv.amp[n][k] = (in ? in_amp[k] : out_amp) * (1.0 + 0.5 * n);
    }
  };
  b.reset();
  long checks = 0;
  int bw_seq[4] = {0, 1, 2, 3};
  int req_i = 0;
  long req_at = -1;
  long worst = 0;
  while (b.cyc < t_stf + 4000 && req_i < 4) {
    b.dut.hist_req = 0;
    if (req_at < 0 && b.cyc >= t_stf + 1280 + 400 + 300 * req_i) {
      b.dut.hist_req = 1;
      b.dut.hist_bw = bw_seq[req_i];
      b.dut.hist_ts = t_stf;
      req_at = b.cyc;
    }
    if (b.dut.hist_done && req_at >= 0) {
      int bw = bw_seq[req_i];
      int legs = 1 << bw;
      int base = (b.primary >> bw) << bw;
      for (int n = 0; n < kChains; n++) {
        double lin = 0.0;
        for (int k = base; k < base + legs; k++) {
          double a = in_amp[k] * (1.0 + 0.5 * n);
          lin += a * a;
        }
        double e = Bench::qdb(lin / 1073741824.0) - Bench::qdb(legs);
        int got = Bench::field64(b.dut.hist_dbfs, 12 * n);
        if (std::fabs(got - e) > 1.0) b.fail("hist_dbfs %g expected %g", got, e, b.cyc);
        checks++;
      }
      if (b.cyc - req_at > worst) worst = b.cyc - req_at;
      req_at = -1;
      req_i++;
    }
    b.step();
  }
  if (req_i < 4) {
    std::printf("FAIL pwr_hist: only %d of 4 answers\n", req_i);
    return 1;
  }
  std::printf("request to done %ld cycles\n", worst);
  return finish(b, checks);
}

// Gain writes at every phase of an update, antenna power constant. The update in
// flight at a write is referred with the rho of its own samples.
int test_gain_in_flight() {
  Bench b("pwr_gain_in_flight");
  const int settle = 64;
  struct Write {
    long cycle;
    int rho;
  };
  std::vector<Write> writes;
  const long m0 = 3008 + kPhase;
  for (int d = 0; d <= 16; d++) writes.push_back({m0 + 1200L * d + d, (d % 2 == 0) ? 20 : 40});
  auto last_write = [&](long t) {
    long cycle = -1;
    for (const Write &w : writes)
      if (t >= w.cycle) cycle = w.cycle;
    return cycle;
  };
  auto rho_at = [&](long t) {
    int r = 40;
    for (const Write &w : writes)
      if (t >= w.cycle) r = w.rho;
    return r;
  };
  double base[kChains][kLegs];
  for (int n = 0; n < kChains; n++) {
    b.cal[n] = 100 + 4 * n;
    for (int k = 0; k < kLegs; k++) base[n][k] = 1500.0 * (1.0 + 0.2 * k) * (1.0 + 0.3 * n);
  }
  b.level = [&](long t, Level &lv) {
    long g = last_write(t);
    bool garbage = g >= 0 && t < g + settle;
    for (int n = 0; n < kChains; n++) {
      lv.adc_amp[n] = 100.0;
      for (int k = 0; k < kLegs; k++)
        lv.amp[n][k] = garbage ? 25000.0 : base[n][k] * std::pow(10.0, (rho_at(t) - 40) / 20.0);
    }
  };
  b.reset();
  long checks = 0;
  int in_flight = 0, emptied = 0;
  while (b.cyc < writes.back().cycle + 1500) {
    long g_now = last_write(b.cyc);
    for (int n = 0; n < kChains; n++) {
      b.rho[n] = rho_at(b.cyc);
      b.settling[n] = (g_now >= 0 && b.cyc < g_now + settle) ? 1 : 0;
      b.settle_end[n] = (g_now >= 0 && b.cyc == g_now + settle) ? 1 : 0;
    }
    if (b.dut.short_valid && b.cyc > 1500) {
      long u = b.cyc - kShortLat;
      long g = last_write(u);
      long t_r = (g >= 0) ? std::min(u, g + settle) : -1;  // last restart at or before u
      // Counted samples: oldest tap at or after t_r, the last W of them.
      std::vector<const std::vector<double> *> counted;
      std::vector<long> centre;
      for (auto it = b.leg_hist.rbegin(); it != b.leg_hist.rend() && (int)counted.size() < b.short_win; ++it) {
        if (it->first > u) continue;
        if (it->first - kFillLat < t_r) break;
        counted.push_back(&it->second);
        centre.push_back(it->first - kMeasLat);
      }
      bool write_after = false;
      for (const Write &w : writes)
        if (w.cycle > u && w.cycle <= u + 16) write_after = true;
      if (write_after && !counted.empty()) in_flight++;
      if (counted.empty()) emptied++;
      for (int k = 0; k < kLegs; k++) {
        int got = b.sub_dbm(k);
        if (counted.empty()) {
          if (got != -2048) b.fail("sub_dbm %g expected empty %g", got, -2048, b.cyc);
          checks++;
          continue;
        }
        double lin = 0.0;
        for (int n = 0; n < kChains; n++) {
          double sum = 0.0;
          for (size_t i = 0; i < counted.size(); i++)
            sum += (*counted[i])[n * kLegs + k] / 1073741824.0 * std::pow(10.0, -rho_at(centre[i]) / 10.0);
          lin += sum / counted.size() * std::pow(10.0, b.cal[n] / 40.0);
        }
        double e = Bench::qdb(lin / kChains);
        if (std::fabs(got - e) > 1.5) b.fail("sub_dbm %g expected %g", got, e, b.cyc);
        checks++;
      }
      if (Bench::field12(b.dut.p20_dbm) != b.sub_dbm(b.primary))
        b.fail("p20_dbm %g sub %g", Bench::field12(b.dut.p20_dbm), b.sub_dbm(b.primary), b.cyc);
      checks++;
    }
    b.step();
  }
  // Every write falls 1 to 16 cycles after exactly one update, and empties the next.
  if (in_flight != (int)writes.size() || emptied < (int)writes.size()) {
    std::printf("FAIL %s: %d updates in flight at a write, %d empty, %d writes\n", b.name.c_str(), in_flight,
                emptied, (int)writes.size());
    return 1;
  }
  std::printf("updates in flight at a write %d, empty updates %d\n", in_flight, emptied);
  return finish(b, checks);
}

// LOSS POWER
// Expected loss_dbm of the update in cycle u from the definition: the loss dBFS of every active
// chain with a counted sample, referred with the rho of u and CAL, in a linear chain mean.
// Returns false when the update has left the reference.
bool loss_expected(Bench &b, long u, double &expected, bool &floor) {
  while (!b.loss_ref.empty() && b.loss_ref.front().u < u) b.loss_ref.pop_front();
  if (b.loss_ref.empty() || b.loss_ref.front().u != u) return false;
  const Bench::LossRef &r = b.loss_ref.front();
  const int win = std::min(std::max(b.short_win, 4), 32);
  double lin = 0.0;
  int count = 0;
  for (int n = 0; n < kChains; n++) {
    if (!((b.mask >> n) & 1) || r.n[n] == 0) continue;
    count++;
    if (r.x[n] <= 0.0) continue;
    double scale = r.n[n] == win ? double(r.n[n]) * r.n[n] : double(r.n[n]);
    double dbfs = Bench::qdb(r.x[n] / scale / 1073741824.0);
    lin += std::pow(10.0, (dbfs - 4.0 * r.rho[n] + b.cal[n]) / 40.0);
  }
  floor = count == 0 || lin <= 0.0;
  expected = floor ? -2048.0 : Bench::qdb(lin / count);
  return true;
}

// Compares loss_dbm of the update behind the current short_valid with the definition.
void check_loss(Bench &b, long &checks) {
  long u = b.cyc - kShortLat;
  double e = 0.0;
  bool floor = false;
  if (!loss_expected(b, u, e, floor)) {
    b.fail("loss reference missing for update %g %g", double(u), 0.0, b.cyc);
  } else if (floor ? b.loss_dbm() != -2048 : std::fabs(b.loss_dbm() - e) > 1.5) {
    b.fail("loss_dbm %g expected %g", b.loss_dbm(), e, b.cyc);
  }
  checks++;
}

// Counted primary samples of every chain for the update of cycle u, from the reference.
bool loss_counts(Bench &b, long u, int n_out[kChains]) {
  for (const Bench::LossRef &r : b.loss_ref) {
    if (r.u != u) continue;
    for (int n = 0; n < kChains; n++) n_out[n] = r.n[n];
    return true;
  }
  return false;
}

std::complex<double> polar(double amp, double phase) { return std::polar(amp, phase); }

// A steady offset at the leg plus Gaussian noise: loss_dbm reads the noise and p20_dbm the offset.
// alternate: the offset changes sign with every sample, as an offset at the ADC does on a leg
// beside the centre in the shifted bank (band edge of the leg).
int test_loss_offset(const std::string &name, int bw, int primary, int win, bool alternate) {
  Bench b(name);
  b.bw = bw;
  b.primary = primary;
  b.short_win = win;
  const std::complex<double> offset[kChains] = {{6000, 2000}, {-4000, 3000}, {2500, -5000}, {-3000, -3000}};
  const double sigma[kChains] = {400.0, 300.0, 500.0, 250.0};  // per rail
  const int rhos[kChains] = {40, 50, 60, 30};
  for (int n = 0; n < kChains; n++) {
    b.rho[n] = rhos[n];
    b.cal[n] = 100 + 4 * n;
  }
  std::mt19937 nrng(11);
  std::normal_distribution<double> g(0.0, 1.0);
  b.level = [](long, Level &lv) {
    for (int n = 0; n < kChains; n++) lv.adc_amp[n] = 200.0;
  };
  b.leg_value = [&](long k, int n, int leg) {
    double sign = (alternate && (k & 1)) ? -1.0 : 1.0;
    std::complex<double> d = offset[n] * (0.5 + 0.25 * ((leg + n) % 3));
    if (leg == primary) d = offset[n];
    return sign * d + std::complex<double>(sigma[n] * g(nrng), sigma[n] * g(nrng));
  };
  b.reset();
  long checks = 0;
  double loss_lin = 0.0, p20_lin = 0.0;
  long averaged = 0;
  while (b.cyc < 12000) {
    if (b.dut.short_valid && b.cyc > 1200) {
      check_loss(b, checks);
      if (b.p20_dbm() - b.loss_dbm() < 60)
        b.fail("loss_dbm %g not 15 dB under p20_dbm %g", b.loss_dbm(), b.p20_dbm(), b.cyc);
      loss_lin += std::pow(10.0, b.loss_dbm() / 40.0);
      p20_lin += std::pow(10.0, b.p20_dbm() / 40.0);
      averaged++;
      checks++;
    }
    b.step();
  }
  // Expectation of X / n^2 is the noise power times (1 - 1/W). Rounding adds 1/12 per rail.
  double noise = 0.0, total = 0.0;
  for (int n = 0; n < kChains; n++) {
    double var = 2.0 * (sigma[n] * sigma[n] + 1.0 / 12.0);
    double refer = std::pow(10.0, (b.cal[n] - 4.0 * b.rho[n]) / 40.0) / 1073741824.0;
    noise += var * (1.0 - 1.0 / win) * refer / kChains;
    total += (std::norm(offset[n]) + var) * refer / kChains;
  }
  double loss_mean = Bench::qdb(loss_lin / averaged), p20_mean = Bench::qdb(p20_lin / averaged);
  std::printf("mean loss_dbm %.2f q-dB (noise %.2f), mean p20_dbm %.2f q-dB (offset and noise %.2f), %ld updates\n",
              loss_mean, Bench::qdb(noise), p20_mean, Bench::qdb(total), averaged);
  if (std::fabs(loss_mean - Bench::qdb(noise)) > 2.0) b.fail("mean loss_dbm %g expected %g", loss_mean, Bench::qdb(noise), b.cyc);
  if (std::fabs(p20_mean - Bench::qdb(total)) > 1.0) b.fail("mean p20_dbm %g expected %g", p20_mean, Bench::qdb(total), b.cyc);
  checks += 2;
  return finish(b, checks);
}

// A tone 1.1 MHz off the primary centre, inside 20 / W MHz: the window mean holds
// D = sin(pi f W / fs) / (W sin(pi f / fs)) of its amplitude, and loss_dbm reads
// 40 log10(1 - D^2) q-dB from p20_dbm, within 2 q-dB. Both take the rho of their update.
int test_loss_tone() {
  Bench b("pwr_loss_tone");
  b.bw = 0;
  b.primary = 0;
  b.short_win = 16;
  const double freq = 1.1e6 / 20e6;  // cycles per leg sample
  const double amp[kChains] = {8000.0, 5000.0, 12000.0, 3000.0};
  const int rhos[kChains] = {45, 35, 55, 40};
  for (int n = 0; n < kChains; n++) {
    b.rho[n] = rhos[n];
    b.cal[n] = 90 + 6 * n;
  }
  b.level = [](long, Level &lv) {
    for (int n = 0; n < kChains; n++) lv.adc_amp[n] = 200.0;
  };
  b.leg_value = [&](long k, int n, int leg) {
    double f = leg == 0 ? freq : 0.3 * leg / 8.0;
    return polar(amp[n], 2.0 * M_PI * f * double(k) + 0.7 * n);
  };
  const double d = std::sin(M_PI * freq * b.short_win) / (b.short_win * std::sin(M_PI * freq));
  const double offset = Bench::qdb(1.0 - d * d);
  b.reset();
  long checks = 0;
  double worst = 0.0;
  while (b.cyc < 10000) {
    // rho moves without a settle half-way between updates, so each update has its own
    for (int n = 0; n < kChains; n++) b.rho[n] = rhos[n] + 4 * int((b.cyc + 8) / 16 % 3);
    if (b.dut.short_valid && b.cyc > 1200) {
      check_loss(b, checks);
      double diff = b.loss_dbm() - b.p20_dbm();
      worst = std::max(worst, std::fabs(diff - offset));
      if (std::fabs(diff - offset) > 2.0) b.fail("loss_dbm - p20_dbm %g expected %g", diff, offset, b.cyc);
      checks++;
    }
    b.step();
  }
  std::printf("loss_dbm - p20_dbm expected %.2f q-dB, largest deviation %.2f q-dB\n", offset, worst);
  return finish(b, checks);
}

// Windows that are not full read as p20: after reset, after a settle of one chain (the others
// stay full) and after a settle of every chain. While no active chain is full, loss_dbm equals
// p20_dbm exactly.
int test_loss_fill() {
  Bench b("pwr_loss_fill");
  b.bw = 2;
  b.primary = 2;
  b.short_win = 8;
  const long t_one = 3001, t_all = 5003, settle = 64;
  std::mt19937 nrng(5);
  std::normal_distribution<double> g(0.0, 1.0);
  b.level = [](long, Level &lv) {
    for (int n = 0; n < kChains; n++) lv.adc_amp[n] = 200.0;
  };
  b.leg_value = [&](long k, int n, int) {
    double sign = (k & 1) ? -1.0 : 1.0;
    return sign * std::complex<double>(3000.0 + 500.0 * n, -2000.0) + std::complex<double>(200.0 * g(nrng), 200.0 * g(nrng));
  };
  b.reset();
  long checks = 0, equal = 0, mixed = 0;
  while (b.cyc < 8000) {
    for (int n = 0; n < kChains; n++) {
      bool one = n == 0 && b.cyc >= t_one && b.cyc < t_one + settle;
      bool all = b.cyc >= t_all && b.cyc < t_all + settle;
      b.settling[n] = (one || all) ? 1 : 0;
      b.settle_end[n] = ((n == 0 && b.cyc == t_one + settle) || b.cyc == t_all + settle) ? 1 : 0;
    }
    if (b.dut.short_valid) {
      check_loss(b, checks);
      int counts[kChains];
      if (!loss_counts(b, b.cyc - kShortLat, counts)) {
        b.fail("loss reference missing %g %g", 0.0, 0.0, b.cyc);
      } else {
        int full = 0, counted = 0;
        for (int n = 0; n < kChains; n++) {
          full += counts[n] == b.short_win;
          counted += counts[n] > 0;
        }
        if (full == 0) {
          if (b.loss_dbm() != b.p20_dbm()) b.fail("loss_dbm %g p20_dbm %g with no full window", b.loss_dbm(), b.p20_dbm(), b.cyc);
          if (counted > 0) equal++;
        } else if (full < kChains && counted == kChains) {
          mixed++;
        }
      }
      checks++;
    }
    b.step();
  }
  // W - 1 updates with counted samples and no full window after reset and after the settle of
  // every chain, and W - 1 with chain 0 refilling beside three full chains.
  std::printf("updates without a full window %ld, with chain 0 refilling %ld\n", equal, mixed);
  if (equal < 2 * (b.short_win - 1) || mixed < b.short_win - 1) {
    std::printf("FAIL %s: refill updates not seen\n", b.name.c_str());
    return 1;
  }
  return finish(b, checks);
}

// Settle and clear restarts with an odd window, the widest band and an inactive chain. loss_dbm
// holds -2048 from reset, changes only with short_valid (not at a clear) and follows the
// definition through every restart, a clear in an update cycle included.
int test_loss_restart() {
  Bench b("pwr_loss_restart");
  b.bw = 3;
  b.primary = 4;
  b.short_win = 5;
  b.mask = 0xB;
  const long t_settle = 3001, settle = 64;
  const long t_clear = 4007, t_clear_update = 5000 + kPhase;  // the second falls on an update
  std::mt19937 nrng(9);
  std::normal_distribution<double> g(0.0, 1.0);
  b.level = [](long, Level &lv) {
    for (int n = 0; n < kChains; n++) lv.adc_amp[n] = 200.0;
  };
  b.leg_value = [&](long k, int n, int) {
    double sign = (k & 1) ? -1.0 : 1.0;
    return sign * std::complex<double>(-2500.0, 1500.0 + 700.0 * n) + std::complex<double>(150.0 * g(nrng), 150.0 * g(nrng));
  };
  b.reset();
  long checks = 0, floor_seen = 0, low_seen = 0;
  int held = b.loss_dbm();
  if (held != -2048) b.fail("loss_dbm at reset %g expected %g", held, -2048, b.cyc);
  while (b.cyc < 7000) {
    for (int n = 0; n < kChains; n++) {
      b.settling[n] = (b.cyc >= t_settle && b.cyc < t_settle + settle) ? 1 : 0;
      b.settle_end[n] = (b.cyc == t_settle + settle) ? 1 : 0;
    }
    b.clear = (b.cyc == t_clear || b.cyc == t_clear_update) ? 1 : 0;
    if (!b.dut.short_valid && b.loss_dbm() != held) b.fail("loss_dbm moved to %g from %g without short_valid", b.loss_dbm(), held, b.cyc);
    if (b.dut.short_valid) {
      check_loss(b, checks);
      if (b.loss_dbm() == -2048) floor_seen++;
      if (b.p20_dbm() - b.loss_dbm() >= 60) low_seen++;
    }
    held = b.loss_dbm();
    checks++;
    b.step();
  }
  // Reset, the settle and both clears each leave updates with nothing counted.
  std::printf("updates at -2048 %ld, with the offset removed %ld\n", floor_seen, low_seen);
  if (floor_seen < 4 * 14 || low_seen < 100) {
    std::printf("FAIL %s: restarts not seen\n", b.name.c_str());
    return 1;
  }
  return finish(b, checks);
}

// The range of X with W = 32. Samples alternating between +32767 and -32768 on both rails put X
// close to 2^41, and loss_dbm reads within 1 q-dB of p20_dbm. After a settle every
// sample is -32768 - 32768j, abs(Y)^2 is 2^41 and X is 0, so every chain reads zero power and
// loss_dbm -2048 while p20_dbm reads full scale. After a second settle the rails take random
// values from -2 to 2, so X is a few thousand and its last bits show in loss_dbm.
int test_loss_range() {
  Bench b("pwr_loss_range");
  b.bw = 0;
  b.primary = 0;
  b.short_win = 32;
  const long t_settle = 4001, t_small = 7001, settle = 64;
  std::mt19937 nrng(3);
  std::uniform_int_distribution<int> tiny(-2, 2);
  b.level = [](long, Level &lv) {
    for (int n = 0; n < kChains; n++) lv.adc_amp[n] = 200.0;
  };
  b.leg_value = [&](long k, int, int) {
    if (b.cyc >= t_small) return std::complex<double>(tiny(nrng), tiny(nrng));
    if (b.cyc >= t_settle) return std::complex<double>(-32768.0, -32768.0);
    double v = (k & 1) ? 32767.0 : -32768.0;
    return std::complex<double>(v, v);
  };
  b.reset();
  long checks = 0, top = 0, zero = 0, small = 0;
  while (b.cyc < 10000) {
    for (int n = 0; n < kChains; n++) {
      bool in_settle = (b.cyc >= t_settle && b.cyc < t_settle + settle) || (b.cyc >= t_small && b.cyc < t_small + settle);
      b.settling[n] = in_settle ? 1 : 0;
      b.settle_end[n] = (b.cyc == t_settle + settle || b.cyc == t_small + settle) ? 1 : 0;
    }
    if (b.dut.short_valid) {
      check_loss(b, checks);
      int counts[kChains];
      if (loss_counts(b, b.cyc - kShortLat, counts) && counts[0] == b.short_win) {
        long u = b.cyc - kShortLat;
        if (u < t_settle) {
          top++;
          if (std::abs(b.loss_dbm() - b.p20_dbm()) > 1) b.fail("loss_dbm %g p20_dbm %g at the rails", b.loss_dbm(), b.p20_dbm(), b.cyc);
        } else if (u < t_small) {
          zero++;
          if (b.loss_dbm() != -2048) b.fail("loss_dbm %g expected %g for a constant window", b.loss_dbm(), -2048, b.cyc);
        } else {
          small++;
        }
        checks++;
      }
    }
    b.step();
  }
  std::printf("full windows at the rails %ld, constant %ld, of samples from -2 to 2 %ld\n", top, zero, small);
  if (top < 100 || zero < 50 || small < 50) {
    std::printf("FAIL %s: full windows not seen\n", b.name.c_str());
    return 1;
  }
  return finish(b, checks);
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string t = argc > 1 ? argv[1] : "";
  kMeasLat = read_param("rtl/include/gdf_defs.vh", "GDF_MEAS_LAT");
  const int adc_lat = read_param("rtl/include/gdf_defs.vh", "GDF_ADC_LAT");
  const int tree_lat = read_param("rtl/include/gdf_chz_lat.vh", "GDF_MEAS_TREE_LAT");
  const int span_old = read_param("rtl/include/gdf_pwr_tab.vh", "PWR_SPAN_OLD");
  if (kMeasLat <= 0 || adc_lat <= 0 || tree_lat <= 0 || span_old <= 0) {
    std::printf("FAIL %s: GDF_MEAS_LAT, GDF_ADC_LAT, GDF_MEAS_TREE_LAT or PWR_SPAN_OLD not found in rtl/include\n",
                t.c_str());
    return 1;
  }
  kFillLat = adc_lat + tree_lat + span_old;
  if (t == "pwr_tone") return test_short(t, false);
  if (t == "pwr_noise") return test_short(t, true);
  if (t == "pwr_settle") return test_settle();
  if (t == "pwr_ed_rho_step") return test_ed_rho_step();
  if (t == "pwr_ed_react_up") return test_ed_react(true);
  if (t == "pwr_ed_react_down") return test_ed_react(false);
  if (t == "pwr_hist") return test_hist();
  if (t == "pwr_gain_in_flight") return test_gain_in_flight();
  if (t == "pwr_loss_dc") return test_loss_offset(t, 0, 0, 16, false);
  if (t == "pwr_loss_bw40") return test_loss_offset(t, 1, 1, 32, true);
  if (t == "pwr_loss_tone") return test_loss_tone();
  if (t == "pwr_loss_fill") return test_loss_fill();
  if (t == "pwr_loss_restart") return test_loss_restart();
  if (t == "pwr_loss_range") return test_loss_range();
  std::printf("FAIL %s: unknown test\n", t.c_str());
  return 1;
}
