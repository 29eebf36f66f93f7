#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vgdf_adc.h"
#include "verilated.h"

namespace {

constexpr long kWatchdog = 100000;
constexpr int kLat = 2;

struct In {
  int valid = 1;
  int i = 0;
  int q = 0;
  int freeze = 0;
  int settling = 0;
  int settle_end = 0;
  int restore = 0;
  int gain_hold = 0;
};

class Bench {
 public:
  Vgdf_adc dut;
  long cyc = 0;
  std::string name;
  int fails = 0;
  long checks = 0;
  std::deque<In> sent;  // inputs of the last cycles, newest at the back

  explicit Bench(const std::string &n) : name(n) {}

  static int sext12(int v) { return (v & 0x800) ? (v & 0xfff) - 4096 : (v & 0xfff); }

  void reset(int dc_en, int shift, int win) {
    dut.rst_n = 0;
    dut.clk = 0;
    dut.enable = 1;
    dut.clear = 0;
    dut.cfg_dc_en = dc_en;
    dut.cfg_dc_acq = 1;
    dut.cfg_dc_acq_len = 8;
    dut.cfg_dc_shift = shift;
    dut.cfg_clip_win = win;
    dut.adc_valid = 0;
    dut.eval();
    for (int k = 0; k < 3; k++) {
      dut.clk = 1;
      dut.eval();
      dut.clk = 0;
      dut.eval();
    }
    dut.rst_n = 1;
    dut.eval();
  }

  // Output of the sample sent kLat cycles ago is visible now.
  void step(const In &in) {
    if (cyc > kWatchdog) {
      std::printf("FAIL %s: cycle watchdog\n", name.c_str());
      std::exit(1);
    }
    dut.adc_valid = in.valid;
    dut.adc_i = in.i & 0xfff;
    dut.adc_q = in.q & 0xfff;
    dut.dc_freeze = in.freeze;
    dut.dc_restore = in.restore;
    dut.gain_hold = in.gain_hold;
    dut.settling = in.settling;
    dut.settle_end = in.settle_end;
    dut.clk = 0;
    dut.eval();
    dut.clk = 1;
    dut.eval();
    sent.push_back(in);
    if (sent.size() > 600) sent.pop_front();
    cyc++;
  }

  // Sample whose outputs are visible now (after kLat edges).
  const In *current() const {
    if (sent.size() < size_t(kLat)) return nullptr;
    return &sent[sent.size() - kLat];
  }

  int cond_i() const { return sext12(dut.cond_i); }
  int cond_q() const { return sext12(dut.cond_q); }

  void check(bool ok, const char *what, long a, long b) {
    checks++;
    if (!ok) {
      if (fails < 10) std::printf("mismatch at %ld: %s got %ld expected %ld\n", cyc, what, a, b);
      fails++;
    }
  }

  // the current output against its input less an integer estimate on each rail
  void check_estimate(const In &c, int est_i, int est_q) {
    check(cond_i() == c.i - est_i, "cond I against the estimate", cond_i(), c.i - est_i);
    check(cond_q() == c.q - est_q, "cond Q against the estimate", cond_q(), c.q - est_q);
  }

  int finish() {
    if (checks == 0) {
      std::printf("FAIL %s: no checks made\n", name.c_str());
      return 1;
    }
    if (fails) {
      std::printf("FAIL %s: %d of %ld checks failed\n", name.c_str(), fails, checks);
      return 1;
    }
    std::printf("checks %ld\nPASS %s\n", checks, name.c_str());
    return 0;
  }
};

// Output mean of a rail over n cycles of DC plus a tone, against zero.
int test_dc(bool freeze_case) {
  Bench b(freeze_case ? "adc_dc_freeze" : "adc_dc_step");
  const int shift = 6;  // 64-cycle time constant
  b.reset(1, shift, 32);
  std::mt19937 rng(3);
  std::normal_distribution<double> g(0.0, 20.0);
  double dc_i = 300.0, dc_q = -150.0;
  long t_step = 3000, t_end = 6000;
  long f_on = 3000, f_off = 4000;
  double sum_i = 0, sum_q = 0;
  int count = 0;
  for (long t = 0; t < t_end; t++) {
    if (t == t_step) {
      dc_i = -500.0;
      dc_q = 700.0;
    }
    In in;
    in.i = int(std::lround(dc_i + g(rng)));
    in.q = int(std::lround(dc_q + g(rng)));
    in.freeze = freeze_case && t >= f_on && t < f_off;
    b.step(in);
    // Sample time of the visible output
    long ts = t - kLat + 1;
    bool settled = (ts > 1000 && ts < t_step) || (ts > t_step + 1000 && !freeze_case) ||
                   (freeze_case && ts > f_off + 1000);
    bool frozen = freeze_case && ts > f_on + 10 && ts < f_off;
    if (settled || frozen) {
      sum_i += b.cond_i();
      sum_q += b.cond_q();
      count++;
      if (count == 256) {
        // Residual offset: zero when tracking; the old-minus-new step while frozen.
        double ei = frozen ? (-500.0 - 300.0) : 0.0;
        double eq = frozen ? (700.0 + 150.0) : 0.0;
        double mi = sum_i / count, mq = sum_q / count;
        // Noise of a 256-sample mean is 1.25 LSB rms; allow 5 LSB.
        b.check(std::fabs(mi - ei) < 5.0, "mean I", long(mi), long(ei));
        b.check(std::fabs(mq - eq) < 5.0, "mean Q", long(mq), long(eq));
        sum_i = sum_q = 0;
        count = 0;
      }
    } else {
      sum_i = sum_q = 0;
      count = 0;
    }
  }
  return b.finish();
}

// DC loop off: output equals input exactly, latency 2.
int test_dc_off() {
  Bench b("adc_dc_off");
  b.reset(0, 4, 32);
  std::mt19937 rng(5);
  std::uniform_int_distribution<int> u(-2047, 2046);
  for (long t = 0; t < 3000; t++) {
    In in;
    in.i = u(rng);
    in.q = u(rng);
    b.step(in);
    const In *c = b.current();
    if (c && t > 4) {
      b.check(b.cond_i() == c->i, "cond_i", b.cond_i(), c->i);
      b.check(b.cond_q() == c->q, "cond_q", b.cond_q(), c->q);
    }
  }
  return b.finish();
}

// Clips, invalid cycles and the sliding clip count against a reference window.
int test_clip(bool invalid_case) {
  Bench b(invalid_case ? "adc_invalid" : "adc_clip_window");
  int win = invalid_case ? 32 : 100;
  b.reset(1, 8, win);
  std::mt19937 rng(11);
  std::uniform_real_distribution<double> r(0.0, 1.0);
  std::deque<int> flags;  // clip flag per sample, newest at the back
  long clips = 0, invalids = 0;
  for (long t = 0; t < 6000; t++) {
    In in;
    in.valid = invalid_case ? (r(rng) > 0.2) : 1;
    double x = r(rng);
    in.i = x < 0.03 ? 2047 : (x < 0.06 ? -2048 : int(r(rng) * 2000) - 1000);
    in.q = x > 0.97 ? -2048 : int(r(rng) * 2000) - 1000;
    if (t == 3000 && !invalid_case) {
      b.dut.clear = 1;
    }
    b.step(in);
    b.dut.clear = 0;
    int flag = in.valid && (in.i == 2047 || in.i == -2048 || in.q == 2047 || in.q == -2048);
    flags.push_back(flag);
    // A clear in cycle 3000 empties the window; the sample of cycle 2999 is the first counted.
    if (!invalid_case && t == 3000) {
      int keep = flags[flags.size() - 2];
      int last = flags.back();
      flags.clear();
      flags.push_back(keep);
      flags.push_back(last);
    }
    while (flags.size() > size_t(win) + kLat) flags.pop_front();
    const In *c = b.current();
    if (!c || t < 4) continue;
    int cflag = c->valid && (c->i == 2047 || c->i == -2048 || c->q == 2047 || c->q == -2048);
    b.check(b.dut.clip == cflag, "clip", b.dut.clip, cflag);
    b.check(b.dut.clip_inc == cflag, "clip_inc", b.dut.clip_inc, cflag);
    b.check(b.dut.invalid_inc == !c->valid, "invalid_inc", b.dut.invalid_inc, !c->valid);
    if (!c->valid) {
      b.check(b.cond_i() == 0 && b.cond_q() == 0, "invalid cond", b.cond_i(), 0);
    }
    // Window of the visible sample: the win samples ending kLat - 1 entries before the newest.
    int n = 0;
    int end = int(flags.size()) - (kLat - 1);
    for (int k = end - win; k < end; k++)
      if (k >= 0) n += flags[k];
    b.check(b.dut.clip_count == n, "clip_count", b.dut.clip_count, n);
    clips += cflag;
    invalids += !c->valid;
  }
  if (clips == 0 || (invalid_case && invalids == 0)) {
    std::printf("FAIL %s: stimulus produced no events\n", b.name.c_str());
    return 1;
  }
  return b.finish();
}

// DC acquisition after a settle, with the loop held as through a packet: the offset steps at the
// write, the estimate is 0 until the mean of the 256 samples from the settle end is loaded 257
// cycles after it, and the output mean is then zero. A clip abandons the acquisition and a new
// settle restarts it.
int test_acquire() {
  Bench b("adc_dc_acquire");
  b.reset(1, 6, 32);
  std::mt19937 rng(7);
  std::normal_distribution<double> g(0.0, 20.0);
  struct Case {
    long clip_at, resettle_at;
  };
  const Case cases[] = {{-1, -1}, {252, -1}, {-1, 100}};
  long base = 0;
  for (const Case &c : cases) {
    double dc_i = 300.0, dc_q = -150.0;
    const long write = base + 2000, end = write + 64;
    const long last_end = c.resettle_at < 0 ? end : end + c.resettle_at + 64;
    const long t_stop = last_end + 1200;
    long load_seen = -1;
    int loads = 0;
    double pre_i = 0, pre_q = 0, post_i = 0, post_q = 0;
    int pre_n = 0, post_n = 0;
    for (long t = base; t < t_stop; t++) {
      if (t == write) {
        dc_i = -500.0;
        dc_q = 700.0;
      }
      In in;
      in.i = int(std::lround(dc_i + g(rng)));
      in.q = int(std::lround(dc_q + g(rng)));
      in.freeze = t >= write;
      in.settling = (t >= write && t < end) ||
                    (c.resettle_at >= 0 && t >= end + c.resettle_at && t < last_end);
      in.settle_end = t == end || t == last_end;
      if (t == end + c.clip_at) in.i = 2047;
      b.step(in);
      if (b.dut.dc_load) {
        ++loads;
        load_seen = t;
      }
      long ts = t - kLat + 1;
      if (ts >= end + 10 && ts < end + 250) {
        pre_i += b.cond_i();
        pre_q += b.cond_q();
        ++pre_n;
      }
      if (ts >= last_end + 300 && ts < last_end + 556) {
        post_i += b.cond_i();
        post_q += b.cond_q();
        ++post_n;
      }
    }
    pre_i /= pre_n;
    pre_q /= pre_n;
    post_i /= post_n;
    post_q /= post_n;
    // The estimate is cleared at the write and held, so the residual before the load is the new
    // offset.
    b.check(std::fabs(pre_i + 500.0) < 5.0 && std::fabs(pre_q - 700.0) < 5.0, "mean I before the load",
            long(pre_i), -500);
    if (c.clip_at >= 0) {
      b.check(loads == 0, "loads after a clipped acquisition", loads, 0);
      b.check(std::fabs(post_i + 500.0) < 5.0 && std::fabs(post_q - 700.0) < 5.0, "mean I kept",
              long(post_i), -500);
    } else {
      b.check(loads == 1, "loads", loads, 1);
      b.check(load_seen == last_end + 256, "load cycle", load_seen, last_end + 256);
      // 256 samples of 20 LSB rms noise leave 1.25 LSB rms in the estimate
      b.check(std::fabs(post_i) < 5.0, "mean I after the load", long(post_i), 0);
      b.check(std::fabs(post_q) < 5.0, "mean Q after the load", long(post_q), 0);
    }
    base = t_stop;
  }
  return b.finish();
}

// A gain write clears the estimate: every sample from the first settle cycle up to the load of the
// acquisition after the settle leaves unchanged, with the loop held as through a packet. A restore
// inside the acquisition brings back 0 and not the estimate of the old gain. The short case has the
// one settle cycle of RFIC.SETTLE = 0, a write just after a 512-cycle move of the saved estimates
// and the restore before the next one, so only the clear can have emptied the older estimate.
int test_settle_clear(bool short_settle) {
  Bench b(short_settle ? "adc_dc_settle_clear_short" : "adc_dc_settle_clear");
  b.reset(1, 10, 32);
  std::mt19937 rng(13);
  std::normal_distribution<double> g(0.0, 20.0);
  const long first_end = 200, write = short_settle ? 3080 : 3000, settle = short_settle ? 1 : 64;
  const long end = write + settle, load_first = end + 257;
  const long restore_at = end + (short_settle ? 20 : 100), t_stop = end + 1200;
  double dc_i = 300.0, dc_q = -150.0;
  long exact = 0, before = 0;
  double pre_i = 0, pre_q = 0, post_i = 0, post_q = 0;
  int post_n = 0;
  for (long t = 0; t < t_stop; t++) {
    if (t == write) {
      dc_i = -500.0;
      dc_q = 700.0;
    }
    In in;
    in.i = int(std::lround(dc_i + g(rng)));
    in.q = int(std::lround(dc_q + g(rng)));
    in.settling = (t >= first_end - settle && t < first_end) || (t >= write && t < end);
    in.settle_end = t == first_end || t == end;
    in.freeze = in.settling || t >= end;
    in.restore = t == restore_at;
    b.step(in);
    const In *c = b.current();
    long ts = t - kLat + 1;
    if (!c) continue;
    if (ts >= write && ts < load_first) {
      b.check(b.cond_i() == c->i && b.cond_q() == c->q, "cond with the estimate cleared", b.cond_i(), c->i);
      ++exact;
    } else if (ts >= write - 256 && ts < write) {
      pre_i += b.cond_i();
      pre_q += b.cond_q();
      ++before;
    } else if (ts >= load_first && ts < load_first + 512) {
      post_i += b.cond_i();
      post_q += b.cond_q();
      ++post_n;
    }
  }
  b.check(exact == load_first - write, "samples checked with the estimate cleared", exact, load_first - write);
  // the first acquisition and the loop hold the old offset in the estimate up to the write
  b.check(before == 256, "samples checked before the write", before, 256);
  b.check(std::fabs(pre_i / before) < 5.0 && std::fabs(pre_q / before) < 5.0, "mean before the write",
          long(pre_i / before), 0);
  b.check(std::fabs(post_i / post_n) < 5.0 && std::fabs(post_q / post_n) < 5.0, "mean after the load",
          long(post_i / post_n), 0);
  return b.finish();
}

// Reference of one rail of the loop, written from the rules of the interface specification (ADC
// input). The integer floor(A + 1/2) is subtracted from the sample in stage 1, with A the
// accumulator before that sample updates it. While DC_EN is clear nothing is subtracted.
struct RailRef {
  int64_t acc = 0;  // 16 fraction bits

  static int64_t floor_div(int64_t v, int64_t d) { return (v >= 0) ? v / d : -((-v + d - 1) / d); }

  int64_t subtracted(bool dc_en) const { return dc_en ? floor_div(acc + 32768, 65536) : 0; }

  int cond(int x, bool valid, bool dc_en) {
    const int64_t dc = subtracted(dc_en);
    const int64_t y = std::max<int64_t>(-2048, std::min<int64_t>(2047, x - dc));
    return valid ? int(y) : 0;
  }

  void update(int x, int shift) { acc += int64_t{x} * (int64_t{1} << (16 - shift)) - floor_div(acc, int64_t{1} << shift); }
};

// Both rails of the reference. The sample in stage 1 gives the expected outputs, and then updates
// the accumulators unless the loop is held.
struct LoopRef {
  RailRef rail[2];
  int want_i = 0, want_q = 0;

  void load(int est_i, int est_q) {
    rail[0].acc = int64_t{est_i} << 16;
    rail[1].acc = int64_t{est_q} << 16;
  }

  void step(const In &c, bool dc_en, bool hold, int shift) {
    want_i = rail[0].cond(c.i, c.valid, dc_en);
    want_q = rail[1].cond(c.q, c.valid, dc_en);
    for (int r = 0; r < 2; ++r) {
      if (!dc_en)
        rail[r].acc = 0;
      else if (!hold)
        rail[r].update(r ? c.q : c.i, shift);
    }
  }
};

// The loop is held for the sample c in stage 1 under the controls of cycle in: a freeze, an invalid
// or clipped sample, or a held gain with DC_EN and DC_ACQ set.
bool loop_held(const In &in, const In &c, bool acq_on) {
  const bool clip = c.valid && (c.i == 2047 || c.i == -2048 || c.q == 2047 || c.q == -2048);
  return in.freeze || !c.valid || clip || (acq_on && in.gain_hold);
}

// A strong packet after which the input goes quiet. The loop follows the packet until the gain is
// held, which leaves the estimate several LSB off the offset. With DC_ACQ set that estimate then
// stands on the quiet input and through one sample 60 LSB off, and every integer subtracted after
// the packet is the held estimate rounded. With the gain never held, or DC_ACQ clear, the
// loop runs on and decays the residual. Every output is compared with the rail reference.
int test_after_packet(int variant) {
  static const char *names[] = {"adc_dc_hold_after_packet", "adc_dc_loop_after_packet",
                                "adc_dc_loop_after_packet_noacq"};
  Bench b(names[variant]);
  const int shift = 10;
  b.reset(1, shift, 32);
  const bool acq = variant != 2;
  b.dut.cfg_dc_acq = acq ? 1 : 0;
  std::mt19937 rng(17);
  std::normal_distribution<double> g(0.0, 250.0);
  const int off_i = 3, off_q = -2;              // offset at the ADC, whole LSB
  const double tone_i = 6.0, tone_q = -5.0;     // slow content of the packet the loop follows
  const long pkt_start = 300, pkt_end = 20300;  // first sample after the packet
  const long hold_from = pkt_start + 1000, spike = pkt_end + 30, t_stop = pkt_end + 3000;
  LoopRef ref;
  long checked = 0, after = 0;
  int64_t held[2] = {0, 0};        // reference accumulators at the end of the packet
  long off_round[2] = {0, 0};      // samples after the packet without the rounded estimate subtracted
  double first[2] = {0, 0}, last[2] = {0, 0};  // output sums of the first and last 256 after it
  for (long t = 0; t < t_stop; t++) {
    In in;
    in.gain_hold = variant == 1 ? 0 : (t >= hold_from);
    if (t >= pkt_start && t < pkt_end) {
      in.i = off_i + int(std::lround(tone_i + g(rng)));
      in.q = off_q + int(std::lround(tone_q + g(rng)));
      in.i = std::max(-2047, std::min(2046, in.i));
      in.q = std::max(-2047, std::min(2046, in.q));
    } else {
      in.i = off_i;
      in.q = off_q;
    }
    if (t == spike) in.i = off_i + 60;
    b.step(in);
    const In *c = b.current();
    const long ts = t - kLat + 1;
    if (!c) continue;
    if (ts == pkt_end) {
      held[0] = ref.rail[0].acc;
      held[1] = ref.rail[1].acc;
    }
    ref.step(*c, true, loop_held(in, *c, acq), shift);
    b.check(b.cond_i() == ref.want_i, "cond I against the rail reference", b.cond_i(), ref.want_i);
    b.check(b.cond_q() == ref.want_q, "cond Q against the rail reference", b.cond_q(), ref.want_q);
    ++checked;
    if (ts < pkt_end) continue;
    off_round[0] += c->i - b.cond_i() != RailRef::floor_div(held[0] + 32768, 65536);
    off_round[1] += c->q - b.cond_q() != RailRef::floor_div(held[1] + 32768, 65536);
    ++after;
    const long k = ts - pkt_end;
    for (int rail = 0; rail < 2; ++rail) {
      const int y = rail ? b.cond_q() : b.cond_i();
      if (k >= 256 && k < 512) first[rail] += y;
      if (k >= t_stop - kLat + 1 - pkt_end - 256) last[rail] += y;
    }
  }
  b.check(checked == t_stop - kLat + 1, "samples checked", checked, t_stop - kLat + 1);
  // the packet must leave an error for the case to mean anything
  const double err[2] = {double(held[0]) / 65536.0 - off_i, double(held[1]) / 65536.0 - off_q};
  b.check(std::fabs(err[0]) >= 1.0 || std::fabs(err[1]) >= 1.0, "estimate error left by the packet, LSB x 100",
          long(100 * std::max(std::fabs(err[0]), std::fabs(err[1]))), 100);
  if (variant == 0) {
    for (int rail = 0; rail < 2; ++rail)
      b.check(off_round[rail] == 0, "samples after the packet without the rounded held estimate subtracted",
              off_round[rail], 0);
    b.check(after > 2000, "samples after the packet", after, 2000);
  } else {
    // the rail with the larger error has lost most of it by the end
    const int rail = std::fabs(err[0]) >= std::fabs(err[1]) ? 0 : 1;
    b.check(std::fabs(last[rail]) * 4.0 < std::fabs(first[rail]), "output sum of the last 256 against the first",
            long(last[rail]), long(first[rail] / 4.0));
  }
  return b.finish();
}

// With DC_ACQ clear a gain write only freezes the estimate: nothing is cleared, no acquisition follows
// the settle and dc_load stays low, so the estimate learned before the write is subtracted unchanged
// through the settle and the hold after it, so the integer subtracted on each rail is the same in
// every cycle from the write on.
int test_settle_noacq() {
  Bench b("adc_dc_settle_noacq");
  b.reset(1, 6, 32);
  b.dut.cfg_dc_acq = 0;
  std::mt19937 rng(19);
  std::normal_distribution<double> g(0.0, 20.0);
  const long write = 3000, end = write + 64, t_stop = end + 1200;
  double dc_i = 300.0, dc_q = -150.0;
  long loads = 0;
  std::vector<int> subs[2];
  for (long t = 0; t < t_stop; t++) {
    if (t == write) {
      dc_i = -500.0;
      dc_q = 700.0;
    }
    In in;
    in.i = int(std::lround(dc_i + g(rng)));
    in.q = int(std::lround(dc_q + g(rng)));
    in.settling = t >= write && t < end;
    in.settle_end = t == end;
    in.freeze = t >= write;
    b.step(in);
    if (b.dut.dc_load) ++loads;
    const In *c = b.current();
    long ts = t - kLat + 1;
    if (!c || ts < write) continue;
    subs[0].push_back(c->i - b.cond_i());
    subs[1].push_back(c->q - b.cond_q());
  }
  const long span = t_stop - kLat + 1 - write;
  b.check(long(subs[0].size()) == span, "samples checked from the write", long(subs[0].size()), span);
  const int expect[2] = {300, -150};
  for (int rail = 0; rail < 2; ++rail) {
    const std::vector<int> &v = subs[rail];
    if (v.empty()) continue;
    const int lo = *std::min_element(v.begin(), v.end()), hi = *std::max_element(v.begin(), v.end());
    b.check(hi == lo, "spread of the integers subtracted", hi - lo, 0);
    b.check(std::abs(lo - expect[rail]) < 5, "estimate kept at the write", lo, expect[rail]);
  }
  b.check(loads == 0, "dc_load pulses with DC_ACQ clear", loads, 0);
  return b.finish();
}

// Stimulus of the acquisition cases: the loop is frozen from reset, a settle ends in cycle 164 and
// the acquisition of the 256 samples from there loads their mean, which is first subtracted from the
// sample of cycle 421. Up to then the accumulator is 0.
constexpr long kAcqSettle = 100, kAcqEnd = 164, kAcqFirst = kAcqEnd + 257, kFreezeTo = 600;

void acq_prelude(In &in, long t) {
  in.settling = t >= kAcqSettle && t < kAcqEnd;
  in.settle_end = t == kAcqEnd;
  in.freeze = t < kFreezeTo;
}

// An acquisition loads the offset (100, -60) exactly, and the gain is then held while the input
// carries samples 32 LSB above and below it on both rails, more on one side than on the other, and
// later samples 33 LSB off on one rail every 32 samples around (101, -61). The loop runs on the
// steady input between the load and the hold, which keeps the estimate exact, and the hold keeps it
// through every phase, so every output from the load on is its input less (100, -60), and no load
// follows the one of the acquisition.
int test_hold_edges() {
  Bench b("adc_dc_hold_edges");
  b.reset(1, 10, 32);
  const int base_i = 100, base_q = -60, rest_i = 101, rest_q = -61;
  const long hold_from = 2000, edge_len = 640, rest_len = 192, out_len = 320;
  // sample 33 LSB off on I and Q, above or below, in the four phases
  const int out_i[4] = {33, -33, 0, 0};
  const int out_q[4] = {0, 0, -33, 33};
  // the hold in cycle t holds the loop for the sample of cycle t - 1
  const long edges_from = hold_from - 1;
  const long t_stop = edges_from + edge_len + 4 * (rest_len + out_len);
  long checked = 0, loads = 0;
  for (long t = 0; t < t_stop; t++) {
    In in;
    in.settling = t >= kAcqSettle && t < kAcqEnd;
    in.settle_end = t == kAcqEnd;
    in.freeze = in.settling;
    in.gain_hold = t >= hold_from;
    in.i = base_i;
    in.q = base_q;
    if (t >= edges_from && t < edges_from + edge_len) {
      // per 64 samples three at +32 and one at -32 on I, the mirror on Q
      const long k = (t - edges_from) % 64;
      if (k == 5 || k == 29 || k == 45) in.i += 32;
      if (k == 21) in.i -= 32;
      if (k == 13 || k == 37 || k == 53) in.q -= 32;
      if (k == 61) in.q += 32;
    } else if (t >= edges_from + edge_len) {
      const long u = t - edges_from - edge_len;
      const int phase = int(u / (rest_len + out_len));
      const long k = u % (rest_len + out_len) - rest_len;
      in.i = rest_i;
      in.q = rest_q;
      const bool out_on_i = out_i[phase] != 0;
      if (k >= 0 && k % 32 == 5) {
        if (out_on_i)
          in.q -= 32;
        else
          in.i += 32;
      }
      if (k >= 0 && k % 32 == 21) {
        if (out_on_i)
          in.i += out_i[phase];
        else
          in.q += out_q[phase];
      }
    }
    b.step(in);
    if (t > 1000 && b.dut.dc_load) ++loads;
    const In *c = b.current();
    const long ts = t - kLat + 1;
    if (!c || ts < kAcqFirst) continue;
    b.check_estimate(*c, base_i, base_q);
    ++checked;
  }
  b.check(checked == t_stop - kLat + 1 - kAcqFirst, "samples checked", checked, t_stop - kLat + 1 - kAcqFirst);
  b.check(loads == 0, "dc_load pulses under the held gain", loads, 0);
  return b.finish();
}

// The loop under gain_hold. With DC_ACQ set the acquisition's estimate stands unchanged under a
// packet-like input, and once gain_hold falls the loop runs again. With DC_ACQ clear the loop runs
// from reset whatever gain_hold, and a span with DC_EN clear and a few invalid samples are passed
// through. Every output is compared with the rail reference.
int test_gain_hold(bool acq) {
  Bench b(acq ? "adc_dc_gain_hold" : "adc_dc_gain_hold_noacq");
  const int shift = 4;
  b.reset(1, shift, 32);
  b.dut.cfg_dc_acq = acq ? 1 : 0;
  std::mt19937 rng(23);
  std::normal_distribution<double> g(0.0, 200.0);
  const long packet_from = 590, hold_from = 600, hold_to = 2600, t_stop = 4000;
  const long off_from = 3000, off_to = 3100;  // DC_EN clear, with DC_ACQ clear only
  RailRef ref[2];
  if (acq) {
    ref[0].acc = int64_t{100} << 16;
    ref[1].acc = int64_t{-60} << 16;
  }
  const long ref_from = acq ? kAcqFirst : 0;
  long checked = 0;
  int64_t acc_at_hold = 0, acc_after_hold = 0;  // reference I accumulator, for the stimulus check
  for (long t = 0; t < t_stop; t++) {
    In in;
    if (acq) acq_prelude(in, t);
    in.gain_hold = t >= hold_from && t < hold_to;
    in.i = 100;
    in.q = -60;
    if (t >= packet_from) {
      in.i = std::max(-2000, std::min(2000, int(std::lround(120.0 + g(rng)))));
      in.q = std::max(-2000, std::min(2000, int(std::lround(-30.0 + g(rng)))));
    }
    if (!acq && t % 97 == 50) in.valid = 0;
    const bool dc_en = acq || t < off_from || t >= off_to;
    b.dut.cfg_dc_en = dc_en;
    b.step(in);
    // the sample in stage 1 during this cycle is the one whose output is now visible
    const In *c = b.current();
    const long ts = t - kLat + 1;
    if (!c || ts < ref_from) continue;
    const int want_i = ref[0].cond(c->i, c->valid, dc_en);
    const int want_q = ref[1].cond(c->q, c->valid, dc_en);
    b.check(b.cond_i() == want_i, "cond I against the rail reference", b.cond_i(), want_i);
    b.check(b.cond_q() == want_q, "cond Q against the rail reference", b.cond_q(), want_q);
    ++checked;
    const bool hold = in.freeze || !c->valid || (acq && in.gain_hold);
    for (int rail = 0; rail < 2; ++rail) {
      if (!dc_en)
        ref[rail].acc = 0;
      else if (!hold)
        ref[rail].update(rail ? c->q : c->i, shift);
    }
    if (t == hold_from) acc_at_hold = ref[0].acc;
    if (t == hold_to - 1) acc_after_hold = ref[0].acc;
  }
  b.check(checked == t_stop - kLat + 1 - ref_from, "samples checked", checked, t_stop - kLat + 1 - ref_from);
  // the input under gain_hold moves a running loop by about 20 LSB
  const int64_t moved = std::abs(acc_after_hold - acc_at_hold) >> 16;
  b.check(acq ? moved == 0 : moved >= 5, "reference estimate moved under gain_hold", long(moved), acq ? 0 : 5);
  return b.finish();
}

// A steady input 50 LSB and more from the estimate under a held gain. The acquisition loads
// (100, -60), and under gain_hold the input sits at (150, -100) with samples 20 LSB above and below
// on I and 31 LSB on Q. The estimate stands, so every output from the load on is its input less
// (100, -60).
int test_hold_far() {
  Bench b("adc_dc_hold_far");
  b.reset(1, 10, 32);
  const long level_from = 590, hold_from = 600, t_stop = 2600;
  long checked = 0;
  for (long t = 0; t < t_stop; t++) {
    In in;
    acq_prelude(in, t);
    in.gain_hold = t >= hold_from;
    in.i = 100;
    in.q = -60;
    if (t >= level_from) {
      in.i = 150 + (t % 16 == 3 ? 20 : 0) - (t % 16 == 11 ? 20 : 0);
      in.q = -100 + (t % 32 == 9 ? 31 : 0) - (t % 32 == 25 ? 31 : 0);
    }
    b.step(in);
    const In *c = b.current();
    const long ts = t - kLat + 1;
    if (!c || ts < kAcqFirst) continue;
    b.check_estimate(*c, 100, -60);
    ++checked;
  }
  b.check(checked == t_stop - kLat + 1 - kAcqFirst, "samples checked", checked, t_stop - kLat + 1 - kAcqFirst);
  return b.finish();
}

// One cycle with gain_hold low under a held gain. Up to cycle 590 the I rail is 101 in 127 of
// every 256 samples and 100 in the others, so the acquisition loads 100 + 127/256, which rounds to
// 100. I then sits at 90, then at 125 and last at 140, and gain_hold is low for the sample of cycle
// 1000 only. The loop takes exactly that sample, which moves the I estimate by about 0.024 LSB past
// 100.5, so 100 is subtracted up to that sample and 101 from the next one on. Q is steady at the
// estimate. Every output is compared with the rail reference.
int test_hold_gap() {
  Bench b("adc_dc_hold_gap");
  const int shift = 10;
  b.reset(1, shift, 32);
  const long low_from = 590, hold_from = 600, high_from = 620, gap = 1000, t_stop = 2000;
  const int64_t acquired = (int64_t{100} << 16) + 127 * 256;
  LoopRef ref;
  ref.rail[0].acc = acquired;
  ref.rail[1].acc = int64_t{-60} << 16;
  long checked = 0, below = 0, above = 0;
  for (long t = 0; t < t_stop; t++) {
    In in;
    acq_prelude(in, t);
    // the gap sample is the one in stage 1 in cycle gap + 1
    in.gain_hold = t >= hold_from && t != gap + 1;
    in.i = t < low_from ? 100 + ((t * 127) % 256 < 127) : t < high_from ? 90 : t <= gap ? 125 : 140;
    in.q = -60;
    b.step(in);
    const In *c = b.current();
    const long ts = t - kLat + 1;
    if (!c || ts < kAcqFirst) continue;
    ref.step(*c, true, loop_held(in, *c, true), shift);
    b.check(b.cond_i() == ref.want_i, "cond I against the rail reference", b.cond_i(), ref.want_i);
    b.check(b.cond_q() == ref.want_q, "cond Q against the rail reference", b.cond_q(), ref.want_q);
    const int dc = c->i - b.cond_i();
    below += ts <= gap && dc == 100;
    above += ts > gap && dc == 101;
    ++checked;
  }
  b.check(checked == t_stop - kLat + 1 - kAcqFirst, "samples checked", checked, t_stop - kLat + 1 - kAcqFirst);
  // one update by 125 at a time constant of 1024 samples
  const int64_t moved = acquired + (int64_t{125} << 6) - (acquired >> 10);
  b.check(ref.rail[0].acc == moved, "reference I estimate after the gap", long(ref.rail[0].acc - acquired),
          long(moved - acquired));
  b.check(ref.rail[1].acc == int64_t{-60} << 16, "reference Q estimate after the gap", long(ref.rail[1].acc >> 16), -60);
  b.check(below == gap + 1 - kAcqFirst, "samples up to the gap with 100 subtracted", below, gap + 1 - kAcqFirst);
  b.check(above == t_stop - kLat - gap, "samples after the gap with 101 subtracted", above, t_stop - kLat - gap);
  return b.finish();
}

// A steady input with a fractional mean: I at -4 with -3 in three of every eight samples (mean
// -3.625), Q at 1 with 2 in five of every eight (mean 1.625). The acquisition loads the exact mean,
// the gain is then held so the estimate stands, and every output is compared with the rail
// reference. The integers subtracted are the rounded estimates, -4 on I and 2 on Q, so over a whole
// number of periods after the load the outputs average exactly 0.375 LSB on I and -0.375 LSB on Q.
int test_fraction() {
  Bench b("adc_dc_fraction");
  b.reset(1, 10, 32);
  const long t_stop = kFreezeTo + 8192 + 8;
  const long sum_to = kAcqFirst + 8 * ((t_stop - kLat + 1 - kAcqFirst) / 8);
  RailRef ref[2];
  ref[0].acc = -(int64_t{29} << 13);  // -3.625
  ref[1].acc = int64_t{13} << 13;     // 1.625
  const int round_i = -4, round_q = 2;
  long checked = 0, sum_i = 0, sum_q = 0, summed = 0, off_round = 0;
  for (long t = 0; t < t_stop; t++) {
    In in;
    acq_prelude(in, t);
    in.gain_hold = t >= kFreezeTo;
    const long k = t % 8;
    in.i = (k == 1 || k == 4 || k == 6) ? -3 : -4;
    in.q = (k == 0 || k == 2 || k == 3 || k == 5 || k == 7) ? 2 : 1;
    b.step(in);
    const In *c = b.current();
    const long ts = t - kLat + 1;
    if (!c || ts < kAcqFirst) continue;
    const int want_i = ref[0].cond(c->i, true, true);
    const int want_q = ref[1].cond(c->q, true, true);
    b.check(b.cond_i() == want_i, "cond I against the rail reference", b.cond_i(), want_i);
    b.check(b.cond_q() == want_q, "cond Q against the rail reference", b.cond_q(), want_q);
    off_round += c->i - b.cond_i() != round_i || c->q - b.cond_q() != round_q;
    ++checked;
    if (ts < sum_to) {
      sum_i += b.cond_i();
      sum_q += b.cond_q();
      ++summed;
    }
  }
  std::printf("sum of cond over %ld samples: I %ld, Q %ld\n", summed, sum_i, sum_q);
  b.check(ref[0].subtracted(true) == round_i && ref[1].subtracted(true) == round_q, "rounded estimate of the reference",
          long(ref[0].subtracted(true)), round_i);
  b.check(off_round == 0, "samples without (-4, 2) subtracted", off_round, 0);
  b.check(8 * sum_i == 3 * summed, "sum of cond I over the run, x 8", 8 * sum_i, 3 * summed);
  b.check(8 * sum_q == -3 * summed, "sum of cond Q over the run, x 8", 8 * sum_q, -3 * summed);
  b.check(summed >= 8192, "samples summed", summed, 8192);
  b.check(checked == t_stop - kLat + 1 - kAcqFirst, "samples checked", checked, t_stop - kLat + 1 - kAcqFirst);
  return b.finish();
}

// adc_valid high through reset: no invalid pulse for the reset value of stage 1.
int test_reset_valid() {
  Bench b("adc_reset_valid");
  b.reset(1, 6, 32);
  In in;
  in.valid = 1;
  for (int t = 0; t < 8; t++) {
    b.step(in);
    b.check(b.dut.invalid_inc == 0, "invalid_inc after reset", b.dut.invalid_inc, 0);
  }
  // One invalid sample still gives exactly one pulse, two edges later.
  in.valid = 0;
  b.step(in);
  in.valid = 1;
  int pulses = 0;
  for (int t = 0; t < 6; t++) {
    if (t == 1) b.check(b.dut.invalid_inc == 1, "invalid_inc of the gap", b.dut.invalid_inc, 1);
    pulses += b.dut.invalid_inc;
    b.step(in);
  }
  b.check(pulses == 1, "invalid pulses for one gap", pulses, 1);
  return b.finish();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string t = argc > 1 ? argv[1] : "";
  if (t == "adc_dc_step") return test_dc(false);
  if (t == "adc_dc_freeze") return test_dc(true);
  if (t == "adc_dc_off") return test_dc_off();
  if (t == "adc_clip_window") return test_clip(false);
  if (t == "adc_invalid") return test_clip(true);
  if (t == "adc_reset_valid") return test_reset_valid();
  if (t == "adc_dc_acquire") return test_acquire();
  if (t == "adc_dc_settle_clear") return test_settle_clear(false);
  if (t == "adc_dc_settle_clear_short") return test_settle_clear(true);
  if (t == "adc_dc_settle_noacq") return test_settle_noacq();
  if (t == "adc_dc_hold_after_packet") return test_after_packet(0);
  if (t == "adc_dc_loop_after_packet") return test_after_packet(1);
  if (t == "adc_dc_loop_after_packet_noacq") return test_after_packet(2);
  if (t == "adc_dc_hold_edges") return test_hold_edges();
  if (t == "adc_dc_gain_hold") return test_gain_hold(true);
  if (t == "adc_dc_gain_hold_noacq") return test_gain_hold(false);
  if (t == "adc_dc_hold_far") return test_hold_far();
  if (t == "adc_dc_hold_gap") return test_hold_gap();
  if (t == "adc_dc_fraction") return test_fraction();
  std::printf("FAIL %s: unknown test\n", t.c_str());
  return 1;
}
