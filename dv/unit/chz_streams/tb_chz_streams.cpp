// Control-behaviour testbench of the channelizer output stage.
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgdf_chz.h"
#include "verilated.h"

namespace {

// INTERFACE CONSTANTS
constexpr int64_t kLatency = 1216;
constexpr int kStreams = 5;
constexpr int kChains = 4;
constexpr int kSpacing[kStreams] = {16, 16, 8, 4, 2};  // p20 s20 p40 p80 w160
constexpr int kOffset[kStreams] = {0, 0, 12, 24, -12};  // theta offset, quarter dB
const char* const kName[kStreams] = {"p20", "s20", "p40", "p80", "w160"};
constexpr int64_t kRelockReach = kLatency - 19;  // relock reaches ts >= c - kRelockReach
constexpr int64_t kWatchdog = 200000;

// TUSER FIELDS
constexpr int kStart = 28, kRelock = 29, kGap = 30, kAbort = 31, kOfdm = 32, kDsss = 33;

struct Beat {
  int64_t cycle;
  uint32_t ts;
  uint64_t tuser;
  bool last;
  int16_t i[kChains];
  int16_t q[kChains];
};

struct Reception {
  int64_t lock_cycle, t0;
  int kind;  // 0 OFDM, 1 DSSS
  int num;
  int64_t close_cycle, t1;
  bool abort;
};

struct Relock {
  int64_t cycle, r;
};

// Timestamp of the first cycle after reset, a multiple of 32 to keep the tree phases.
uint32_t ts_offset = 0;
constexpr uint32_t kTsMask = 0xffffff;

int failures = 0;
std::string first_failure;

void fail(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
void fail(const char* fmt, ...) {
  char buf[512];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  if (failures < 20) std::printf("  error: %s\n", buf);
  if (failures == 0) first_failure = buf;
  ++failures;
}

int64_t first_at_or_after(int64_t t, int sp) { return ((t + sp - 1) / sp) * sp; }

// DUT WRAPPER
struct Dut {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vgdf_chz> m;
  int64_t cycle = 0;
  std::vector<Beat> beats[kStreams];
  int64_t ovf[kStreams] = {};
  int64_t offer_start[kStreams];
  bool idle = false;
  bool ofdm_en = false, dsss_en = false;

  Dut() : ctx(new VerilatedContext), m(new Vgdf_chz(ctx.get())) {
    for (auto& o : offer_start) o = -1;
  }

  uint8_t* tvalid(int s) {
    uint8_t* p[] = {&m->p20_tvalid, &m->s20_tvalid, &m->p40_tvalid, &m->p80_tvalid, &m->w160_tvalid};
    return p[s];
  }
  uint8_t* tready(int s) {
    uint8_t* p[] = {&m->p20_tready, &m->s20_tready, &m->p40_tready, &m->p80_tready, &m->w160_tready};
    return p[s];
  }
  uint8_t* tlast(int s) {
    uint8_t* p[] = {&m->p20_tlast, &m->s20_tlast, &m->p40_tlast, &m->p80_tlast, &m->w160_tlast};
    return p[s];
  }
  uint64_t* tuser(int s) {
    uint64_t* p[] = {&m->p20_tuser, &m->s20_tuser, &m->p40_tuser, &m->p80_tuser, &m->w160_tuser};
    return p[s];
  }
  uint32_t* tdata(int s) {
    uint32_t* p[] = {m->p20_tdata.data(), m->s20_tdata.data(), m->p40_tdata.data(), m->p80_tdata.data(),
                     m->w160_tdata.data()};
    return p[s];
  }

  void reset() {
    m->rst_n = 0;
    m->clk = 0;
    m->eval();
    for (int k = 0; k < 4; ++k) {
      m->clk = 0;
      m->eval();
      for (int s = 0; s < kStreams; ++s)
        if (*tvalid(s)) fail("%s tvalid high during reset", kName[s]);
      m->clk = 1;
      m->eval();
    }
    m->rst_n = 1;
    cycle = 0;
  }

  // Inputs for the current cycle must be set before this call.
  void step() {
    if (cycle > kWatchdog) {
      std::printf("FAIL watchdog at cycle %lld\n", (long long)cycle);
      std::exit(1);
    }
    m->ts_now = (static_cast<uint32_t>(cycle) + ts_offset) & kTsMask;
    m->clk = 0;
    m->eval();
    idle = m->streams_idle;
    ofdm_en = m->ofdm_en;
    dsss_en = m->dsss_en;
    for (int s = 0; s < kStreams; ++s) {
      if (cycle == 0 && *tvalid(s)) fail("%s tvalid high in the first cycle after reset", kName[s]);
      if (m->ovf_inc >> s & 1) ++ovf[s];
      if (*tvalid(s) && offer_start[s] < 0) offer_start[s] = cycle;
      if (*tvalid(s) && *tready(s)) {
        Beat b;
        b.cycle = offer_start[s];
        b.tuser = *tuser(s);
        b.ts = (static_cast<uint32_t>(b.tuser) - ts_offset) & kTsMask;
        b.last = *tlast(s);
        const uint32_t* d = tdata(s);
        for (int n = 0; n < kChains; ++n) {
          b.i[n] = static_cast<int16_t>(d[n] & 0xffff);
          b.q[n] = static_cast<int16_t>(d[n] >> 16);
        }
        beats[s].push_back(b);
        offer_start[s] = -1;
      }
    }
    m->clk = 1;
    m->eval();
    ++cycle;
  }

  void set_adc(int n, int i, int q) {
    // chain n, 12 bits each, packed
    uint64_t mask = 0xfffull << (12 * n);
    uint64_t ai = m->adc_i, aq = m->adc_q;
    ai = (ai & ~mask) | (static_cast<uint64_t>(i & 0xfff) << (12 * n));
    aq = (aq & ~mask) | (static_cast<uint64_t>(q & 0xfff) << (12 * n));
    m->adc_i = ai;
    m->adc_q = aq;
  }
  void set_theta(const int* theta) {
    uint64_t v = 0;
    for (int n = 0; n < kChains; ++n) v |= static_cast<uint64_t>(theta[n] & 0x3ff) << (10 * n);
    m->theta = v;
  }
  void set_tready(bool r) {
    for (int s = 0; s < kStreams; ++s) *tready(s) = r;
  }
  void clear_events() {
    m->rx_lock = 0;
    m->rx_close = 0;
    m->relock_valid = 0;
  }
};

void defaults(Dut& d) {
  d.m->enable = 0;
  d.m->clear = 0;
  d.m->cfg_chain_mask = 0xf;
  d.m->cfg_bw = 0;
  d.m->cfg_primary = 0;
  d.m->adc_i = 0;
  d.m->adc_q = 0;
  d.m->theta = 0;
  d.clear_events();
  d.set_tready(true);
}

// Drives the reception schedule into the DUT for the current cycle.
void drive_events(Dut& d, const std::vector<Reception>& rx, const std::vector<Relock>& rl) {
  d.clear_events();
  for (const auto& r : rx) {
    if (d.cycle == r.lock_cycle) {
      d.m->rx_lock = 1;
      d.m->rx_lock_kind = r.kind;
      d.m->rx_lock_ts = (static_cast<uint32_t>(r.t0) + ts_offset) & kTsMask;
      d.m->rx_lock_num = r.num;
    }
    if (d.cycle == r.close_cycle) {
      d.m->rx_close = 1;
      d.m->rx_close_abort = r.abort;
      d.m->rx_close_ts = (static_cast<uint32_t>(r.t1) + ts_offset) & kTsMask;
    }
  }
  for (const auto& x : rl) {
    if (d.cycle == x.cycle) {
      d.m->relock_valid = 1;
      d.m->relock_ts = (static_cast<uint32_t>(x.r) + ts_offset) & kTsMask;
    }
  }
}

// EXPECTED TAGS FROM THE INTERFACE RULES
struct Expect {
  bool start = false, last = false, abort = false, relock = false, ofdm = false, dsss = false;
  int rx_num = 0;
};

// Tags of the beat with timestamp ts whose events are those of the windows
// after the delivered beat `after` (its own window, and those of the beats
// dropped before it). The events are read in time order: tlast when the first
// is a close, START when the latest is a lock, and a reception locked and
// closed in between shows no tag.
Expect expect_span(int s, int64_t after, int64_t ts, const std::vector<Reception>& rx, const std::vector<Relock>& rl) {
  struct Event {
    int64_t beat, time;
    bool lock, abort;
    int kind;
  };
  Expect e;
  const int sp = kSpacing[s];
  std::vector<Event> events;
  int64_t latest = -1;
  int open_kind = -1;
  for (const auto& r : rx) {
    const int64_t ts_start = first_at_or_after(r.t0, sp);
    const int64_t ts_last = first_at_or_after(r.t1, sp);
    if (ts_start > after && ts_start <= ts) events.push_back({ts_start, r.t0, true, false, r.kind});
    if (ts_last > after && ts_last <= ts) events.push_back({ts_last, r.t1, false, r.abort, r.kind});
    if (ts_start <= after && ts_last > after) open_kind = r.kind;
    if (r.t0 <= ts && r.t0 > latest) {
      latest = r.t0;
      e.rx_num = r.num;
    }
  }
  std::sort(events.begin(), events.end(), [](const Event& a, const Event& b) { return a.time < b.time; });
  if (!events.empty() && !events.front().lock) {
    e.last = true;
    e.abort = events.front().abort;
  }
  int kind = open_kind;
  if (!events.empty() && events.back().lock) {
    e.start = true;
    kind = events.back().kind;
  }
  if (kind >= 0) (kind ? e.dsss : e.ofdm) = true;
  for (const auto& x : rl) {
    const int64_t at = first_at_or_after(std::max(x.r, x.cycle - kRelockReach), sp);
    if (at > after && at <= ts) e.relock = true;
  }
  return e;
}

Expect expect_tags(int s, int64_t ts, const std::vector<Reception>& rx, const std::vector<Relock>& rl) {
  return expect_span(s, ts - kSpacing[s], ts, rx, rl);
}

void check_tags(int s, const Beat& b, const Expect& e, bool gap) {
  auto bit = [&](int k) { return static_cast<bool>(b.tuser >> k & 1); };
  const int num = static_cast<int>(b.tuser >> 24 & 0xf);
  if (bit(kStart) != e.start || b.last != e.last || bit(kAbort) != e.abort || bit(kRelock) != e.relock ||
      bit(kOfdm) != e.ofdm || bit(kDsss) != e.dsss || num != e.rx_num || bit(kGap) != gap) {
    fail("%s ts %u: got start %d last %d abort %d relock %d ofdm %d dsss %d num %d gap %d, "
         "expected %d %d %d %d %d %d %d %d",
         kName[s], b.ts, bit(kStart), b.last, bit(kAbort), bit(kRelock), bit(kOfdm), bit(kDsss), num, bit(kGap),
         e.start, e.last, e.abort, e.relock, e.ofdm, e.dsss, e.rx_num, gap);
  }
}

// TESTS
int test_timing() {
  Dut d;
  defaults(d);
  d.reset();
  const int64_t enable_at = 100, impulse = 4000, end = 6500;
  const int amp[kChains] = {1000, -700, 900, 600};
  d.m->cfg_chain_mask = 0xb;  // lane 2 must read zero
  while (d.cycle < end) {
    d.m->enable = d.cycle >= enable_at;
    for (int n = 0; n < kChains; ++n) d.set_adc(n, d.cycle == impulse + 2 ? amp[n] : 0, 0);
    d.step();
  }
  for (int s = 0; s < kStreams; ++s) {
    const auto& v = d.beats[s];
    const int sp = kSpacing[s];
    if (v.empty()) {
      fail("%s: no beats", kName[s]);
      continue;
    }
    if (v[0].ts != first_at_or_after(enable_at, sp)) fail("%s: first ts %u", kName[s], v[0].ts);
    int64_t peak_ts = -1, peak = -1;
    for (size_t k = 0; k < v.size(); ++k) {
      if (v[k].ts % sp) fail("%s: ts %u not a multiple of %d", kName[s], v[k].ts, sp);
      if (k && v[k].ts != v[k - 1].ts + sp) fail("%s: ts %u after %u", kName[s], v[k].ts, v[k - 1].ts);
      if (v[k].cycle != v[k].ts + kLatency)
        fail("%s: ts %u offered in cycle %lld", kName[s], v[k].ts, (long long)v[k].cycle);
      if (v[k].i[2] || v[k].q[2]) fail("%s: masked lane 2 not zero", kName[s]);
      if (v[k].tuser >> 24) fail("%s: tags without events", kName[s]);
      const int64_t p = int64_t(v[k].i[0]) * v[k].i[0] + int64_t(v[k].q[0]) * v[k].q[0];
      if (p > peak) {
        peak = p;
        peak_ts = v[k].ts;
      }
    }
    if (peak_ts != impulse) fail("%s: impulse peak at ts %lld, expected %lld", kName[s], (long long)peak_ts,
                                 (long long)impulse);
    if (peak <= 0) fail("%s: no impulse response", kName[s]);
  }
  return failures;
}

std::vector<Reception> tag_schedule() {
  return {
      {3003, 3003, 0, 1, 5000, 4990, false},   // relocked on time, close before its push
      {5800, 5800, 0, 2, 6401, 6401, true},    // RIFS, in flight with the first
      {9000, 9000, 1, 3, 9600, 9610, false},   // DSSS, close after its push
      {12000, 12000, 0, 4, 14000, 14000, true},
      {16000, 16000, 0, 5, 17000, 17000, false},
  };
}
std::vector<Relock> relock_schedule() {
  return {{4503, 3803}, {13500, 12200}, {16500, 16530}};
}

// Returns the number of streams on which the events of a dropped beat reached
// a later beat.
int check_stream_tags(Dut& d, const std::vector<Reception>& rx, const std::vector<Relock>& rl, bool drops) {
  int merged_streams = 0;
  for (int s = 0; s < kStreams; ++s) {
    const auto& v = d.beats[s];
    const int sp = kSpacing[s];
    int64_t dropped = 0;
    bool merged = false;
    for (size_t k = 0; k < v.size(); ++k) {
      const int64_t after = k ? int64_t(v[k - 1].ts) : int64_t(v[k].ts) - sp;
      const bool gap = v[k].ts > after + sp;
      if (gap) {
        dropped += (v[k].ts - after) / sp - 1;
        for (const auto& r : rx) {
          const int64_t a = first_at_or_after(r.t0, sp), b = first_at_or_after(r.t1, sp);
          if ((a > after && a < v[k].ts) || (b > after && b < v[k].ts)) merged = true;
        }
      }
      check_tags(s, v[k], expect_span(s, after, v[k].ts, rx, rl), gap);
    }
    if (dropped != d.ovf[s])
      fail("%s: %lld beats missing, ovf_inc pulsed %lld times", kName[s], (long long)dropped, (long long)d.ovf[s]);
    if (!drops && dropped) fail("%s: beats dropped with tready high", kName[s]);
    merged_streams += merged;
  }
  return merged_streams;
}

int test_tags() {
  Dut d;
  defaults(d);
  d.reset();
  const auto rx = tag_schedule();
  const auto rl = relock_schedule();
  const int64_t end = 19000;
  bool idle_seen_final = false;
  while (d.cycle < end) {
    d.m->enable = d.cycle >= 100;
    drive_events(d, rx, rl);
    d.step();
    const int64_t c = d.cycle - 1;
    // Enables in ADC time plus L.
    bool ofdm = false, dsss = false;
    for (const auto& r : rx)
      if (c - kLatency >= r.t0 && c - kLatency <= r.t1) (r.kind ? dsss : ofdm) = true;
    if (d.ofdm_en != ofdm || d.dsss_en != dsss)
      fail("cycle %lld: ofdm_en %d dsss_en %d, expected %d %d", (long long)c, d.ofdm_en, d.dsss_en, ofdm, dsss);
    // Idle only once every pushed close has its tlast offered on every stream.
    bool busy = false;
    for (const auto& r : rx) {
      if (c < r.lock_cycle) continue;
      if (c <= r.close_cycle) busy = true;
      for (int s = 0; s < kStreams; ++s)
        if (c < first_at_or_after(r.t1, kSpacing[s]) + kLatency) busy = true;
    }
    if (busy && d.idle) fail("cycle %lld: streams_idle high with a tlast still to enter a FIFO", (long long)c);
    if (c == rx.back().t1 + kLatency + 20) idle_seen_final = d.idle;
  }
  if (!idle_seen_final) fail("streams_idle low after the last tlast");
  check_stream_tags(d, rx, rl, false);
  return failures;
}

int test_backpressure() {
  Dut d;
  defaults(d);
  d.reset();
  auto rx = tag_schedule();
  rx.resize(2);
  const std::vector<Relock> rl = {{4503, 3803}};
  std::mt19937 rng(12345);
  std::bernoulli_distribution ready(0.7);
  const int64_t stall_start = rx[0].t0 + kLatency - 300;  // every FIFO full at the START beat
  const int64_t stall_last = rx[1].t1 + kLatency - 300;   // and at the tlast beat
  const int64_t end = 9000;
  while (d.cycle < end) {
    d.m->enable = d.cycle >= 100;
    drive_events(d, rx, rl);
    const int64_t c = d.cycle;
    const bool stalled = (c >= stall_start && c < stall_start + 340) || (c >= stall_last && c < stall_last + 340);
    for (int s = 0; s < kStreams; ++s) *d.tready(s) = !stalled && (c > end - 1500 || ready(rng));
    d.step();
  }
  if (check_stream_tags(d, rx, rl, true) != kStreams) fail("forced overflow missed a tag on some stream");
  return failures;
}

// MERGED TAGS
// A reception locked and closed inside one p20 window, one whose beats are all
// dropped, a close and the next lock on one beat after drops, and a close, a
// whole reception and the next lock on one beat.
int test_merge() {
  Dut d;
  defaults(d);
  d.reset();
  const std::vector<Reception> rx = {
      {3001, 3001, 0, 1, 3006, 3006, true},    // one p20 window
      {3800, 3800, 1, 2, 4400, 4400, false},   // every beat dropped
      {5500, 5500, 0, 3, 6000, 6000, false},   // its tlast ...
      {6300, 6300, 1, 4, 7000, 7000, true},    // ... and this START on one beat
      {8000, 8000, 1, 5, 8400, 8400, true},    // its tlast ...
      {8700, 8700, 0, 6, 9000, 9000, false},   // ... this whole reception
      {9300, 9300, 0, 7, 10000, 10000, false}, // ... and this START on one beat
  };
  const std::vector<std::pair<int64_t, int64_t>> stalls = {
      {3800 + kLatency - 300, 4400 + kLatency + 40},
      {6000 + kLatency - 300, 6300 + kLatency + 40},
      {8400 + kLatency - 300, 9300 + kLatency + 40},
  };
  const int64_t end = 12500;
  while (d.cycle < end) {
    d.m->enable = d.cycle >= 100;
    drive_events(d, rx, {});
    bool stalled = false;
    for (const auto& w : stalls) stalled |= d.cycle >= w.first && d.cycle < w.second;
    d.set_tready(!stalled);
    d.step();
  }
  if (check_stream_tags(d, rx, {}, true) != kStreams) fail("a stall dropped no reception tag on some stream");
  // The rule itself, on p20: the whole short reception and the dropped ones show no tag.
  int starts = 0;
  for (const auto& b : d.beats[0]) starts += static_cast<int>(b.tuser >> kStart & 1);
  if (starts != 4) fail("p20: %d START beats, expected 4 (receptions 3, 4, 5 and 7)", starts);
  return failures;
}

int test_enable() {
  Dut d;
  defaults(d);
  d.reset();
  const int64_t rise1 = 100, fall = 5003, rise2 = 7001, end = 9500;
  const std::vector<Reception> rx = {{4000, 4000, 0, 1, fall, fall, true}};
  while (d.cycle < end) {
    d.m->enable = (d.cycle >= rise1 && d.cycle < fall) || d.cycle >= rise2;
    drive_events(d, rx, {});
    d.step();
  }
  for (int s = 0; s < kStreams; ++s) {
    const int sp = kSpacing[s];
    std::vector<int64_t> want;
    for (int64_t t = first_at_or_after(rise1, sp); t <= first_at_or_after(fall, sp); t += sp) want.push_back(t);
    for (int64_t t = first_at_or_after(rise2, sp); t + kLatency < end; t += sp) want.push_back(t);
    const auto& v = d.beats[s];
    if (v.size() != want.size()) fail("%s: %zu beats, expected %zu", kName[s], v.size(), want.size());
    for (size_t k = 0; k < std::min(v.size(), want.size()); ++k) {
      if (v[k].ts != want[k]) {
        fail("%s: beat %zu ts %u, expected %lld", kName[s], k, v[k].ts, (long long)want[k]);
        break;
      }
      check_tags(s, v[k], expect_tags(s, v[k].ts, rx, {}), false);
    }
  }
  return failures;
}

// ENABLE FALLING IN A LOCK CYCLE
// The state machine locks in cycle t0 and sees ENABLE low in the same cycle,
// so its abort close is pushed in t0 + 1 with time t0 and the cursor applies it
// at t0 + 1. Reception 1 locks on a beat of every stream, reception 2 on a p80
// and w160 beat only (TS 4 mod 16), and reception 3 follows both rises.
int test_enable_lock() {
  Dut d;
  defaults(d);
  d.reset();
  const int64_t rise = 100, end = 17000;
  const int64_t fall[2] = {4992, 10004};
  const int64_t again[2] = {7001, 12001};
  const std::vector<Reception> driven = {
      {fall[0], fall[0], 0, 1, fall[0] + 1, fall[0], true},
      {fall[1], fall[1], 1, 2, fall[1] + 1, fall[1], true},
      {14000, 14000, 0, 3, 15000, 15000, false},
  };
  // close times as the interface gives them, never earlier than t0 + 1
  std::vector<Reception> rx = driven;
  for (auto& r : rx) r.t1 = std::max(r.t1, r.t0 + 1);
  auto enabled = [&](int64_t c) {
    return (c >= rise && c < fall[0]) || (c >= again[0] && c < fall[1]) || c >= again[1];
  };
  while (d.cycle < end) {
    d.m->enable = enabled(d.cycle);
    drive_events(d, driven, {});
    d.step();
  }
  for (int s = 0; s < kStreams; ++s) {
    const int sp = kSpacing[s];
    // admitted: ENABLE high at TS, or a fall or a close in the window
    std::vector<int64_t> want;
    for (int64_t t = first_at_or_after(rise, sp); t + kLatency < end; t += sp) {
      bool admit = enabled(t);
      for (int64_t f : fall) admit |= f > t - sp && f <= t;
      for (const auto& r : rx) admit |= r.t1 > t - sp && r.t1 <= t;
      if (admit) want.push_back(t);
    }
    const auto& v = d.beats[s];
    if (v.size() != want.size()) fail("%s: %zu beats, expected %zu", kName[s], v.size(), want.size());
    for (size_t k = 0; k < std::min(v.size(), want.size()); ++k) {
      if (v[k].ts != want[k]) {
        fail("%s: beat %zu ts %u, expected %lld", kName[s], k, v[k].ts, (long long)want[k]);
        break;
      }
      check_tags(s, v[k], expect_tags(s, v[k].ts, rx, {}), false);
    }
    // every START closed by a tlast before the next START
    bool open = false;
    int starts = 0;
    for (const auto& b : v) {
      const bool start = b.tuser >> kStart & 1;
      if (b.last && !open) fail("%s ts %u: tlast with no reception open", kName[s], b.ts);
      if (b.last) open = false;
      if (start && open) fail("%s ts %u: START before the tlast of the previous reception", kName[s], b.ts);
      if (start) open = true;
      starts += start;
    }
    if (open) fail("%s: a reception has no tlast", kName[s]);
    const int want_starts = 2 + (fall[1] % sp == 0);
    if (starts != want_starts) fail("%s: %d START beats, expected %d", kName[s], starts, want_starts);
  }
  return failures;
}

// THETA
int64_t gain_model(int64_t x, int t) {
  const int u = t + 528;
  const int k = u / 24, m = u % 24;
  const int64_t mant = std::llround(32768.0 * std::pow(10.0, m / 80.0));
  const int s = std::min(37 - k, 32);
  const int64_t p = x * mant;
  int64_t y = s > 0 ? (p + (int64_t(1) << (s - 1))) >> s : p * (int64_t(1) << -s);
  return std::max<int64_t>(-32768, std::min<int64_t>(32767, y));
}

int test_theta() {
  // The w160 word is four times the ADC scale, and its offset keeps the gain of
  // +36 on a word at ADC scale for every theta.
  for (int theta = -512; theta < 512; ++theta)
    for (int64_t x : {-8192, -4095, -1, 1, 2047, 8191}) {
      if (gain_model(4 * x, theta + kOffset[4]) != gain_model(x, theta + 36)) {
        fail("w160 theta %d: gain of the offset differs from +36 at ADC scale", theta);
        break;
      }
    }
  Dut ref, dut;
  defaults(ref);
  defaults(dut);
  ref.reset();
  dut.reset();
  // Chain n sees gain 1 on the leg of stream kExact[n] in the reference.
  const int kExactChain[kStreams] = {0, 0, 1, 2, 3};
  const int base[kChains] = {0, -12, -24, 12};
  struct Step {
    int64_t cycle;
    int theta[kChains];
  };
  const std::vector<Step> steps = {
      {3001, {24, 12, 5, -40}}, {4200, {200, -300, 160, 511}}, {6000, {-7, -30, 40, -20}},
      {9000, {10, -500, -3, 17}}, {11000, {-512, 0, 100, -200}},
  };
  const std::vector<Relock> rl = {{6000, 5500}, {9000, 9040}};
  std::mt19937 rng(777);
  std::uniform_int_distribution<int> sample(-600, 600);
  const int64_t end = 13000;
  int theta[kChains];
  while (ref.cycle < end) {
    std::memcpy(theta, base, sizeof theta);
    for (const auto& st : steps)
      if (dut.cycle >= st.cycle) std::memcpy(theta, st.theta, sizeof theta);
    ref.set_theta(base);
    dut.set_theta(theta);
    for (Dut* x : {&ref, &dut}) x->m->enable = x->cycle >= 100;
    drive_events(dut, {}, rl);
    const int si = sample(rng), sq = sample(rng);
    for (int n = 0; n < kChains; ++n) {
      ref.set_adc(n, si, sq);
      dut.set_adc(n, si, sq);
    }
    ref.step();
    dut.step();
  }
  // Theta in force for a beat timestamp: the port value at ts, patched by the relock windows.
  auto port_theta = [&](int64_t ts, int n) {
    int v = base[n];
    for (const auto& st : steps)
      if (ts >= st.cycle) v = st.theta[n];
    return v;
  };
  auto beat_theta = [&](int64_t ts, int n) {
    for (const auto& x : rl) {
      if (x.r < x.cycle && ts >= std::max(x.r, x.cycle - kRelockReach) && ts < x.cycle) return port_theta(x.cycle, n);
      if (x.r > x.cycle && ts >= x.cycle && ts < x.r) return port_theta(x.cycle - 1, n);
    }
    return port_theta(ts, n);
  };
  int64_t checked = 0;
  for (int s = 0; s < kStreams; ++s) {
    const int n = kExactChain[s];
    const auto& a = ref.beats[s];
    const auto& b = dut.beats[s];
    if (a.size() != b.size() || a.empty()) {
      fail("%s: beat counts %zu and %zu", kName[s], a.size(), b.size());
      continue;
    }
    for (size_t k = 0; k < a.size(); ++k) {
      const int t = beat_theta(b[k].ts, n) + kOffset[s];
      const int64_t ei = gain_model(a[k].i[n], t), eq = gain_model(a[k].q[n], t);
      if (a[k].ts != b[k].ts || b[k].i[n] != ei || b[k].q[n] != eq) {
        fail("%s ts %u: got (%d, %d) from (%d, %d) at index %d, expected (%lld, %lld)", kName[s], b[k].ts, b[k].i[n],
             b[k].q[n], a[k].i[n], a[k].q[n], t, (long long)ei, (long long)eq);
        break;
      }
      ++checked;
      const bool relock_expected = expect_tags(s, b[k].ts, {}, rl).relock;
      if (static_cast<bool>(b[k].tuser >> kRelock & 1) != relock_expected)
        fail("%s ts %u: relock tag %d", kName[s], b[k].ts, !relock_expected);
    }
  }
  if (checked < 5000) fail("only %lld beats compared", (long long)checked);
  return failures;
}

// GAIN
// Linear theta gain of index t, 2^(k - 22) x M[m] / 2^15.
double theta_gain(int t) {
  const int u = t + 528;
  const int k = u / 24, m = u % 24;
  return std::ldexp(std::llround(32768.0 * std::pow(10.0, m / 80.0)) / 32768.0, k - 22);
}

int test_gain() {
  // Leg scale over the ADC, from the overview: w160 carries two bits below the ADC LSB.
  const int kScale[kStreams] = {8, 8, 4, 2, 4};
  const double amp = 1000.0, f_mhz = 2.5;
  const int64_t from = 3000, to = 5000, end = to + kLatency + 64;
  Dut d;
  defaults(d);
  d.reset();
  while (d.cycle < end) {
    d.m->enable = d.cycle >= 100;
    // The ADC sample of timestamp ts reaches gdf_chz in cycle ts + 2.
    const double ph = 2.0 * M_PI * f_mhz * (d.cycle - 2) / 320.0;
    const int si = static_cast<int>(std::lround(amp * std::cos(ph)));
    const int sq = static_cast<int>(std::lround(amp * std::sin(ph)));
    for (int n = 0; n < kChains; ++n) d.set_adc(n, si, sq);
    d.step();
  }
  for (int s = 0; s < kStreams; ++s) {
    std::complex<double> acc = 0;
    int count = 0;
    for (const auto& b : d.beats[s]) {
      if (b.ts < from || b.ts >= to) continue;
      const double ph = -2.0 * M_PI * f_mhz * b.ts / 320.0;
      acc += std::complex<double>(b.i[0], b.q[0]) * std::polar(1.0, ph);
      ++count;
    }
    if (count < (to - from) / kSpacing[s]) {
      fail("%s: %d beats in the window", kName[s], count);
      continue;
    }
    const double expected = amp * kScale[s] * theta_gain(kOffset[s]);
    const double dev = 20.0 * std::log10(std::abs(acc) / count / expected);
    if (std::fabs(dev) > 0.2) fail("%s: tone amplitude %.1f, expected %.1f", kName[s], std::abs(acc) / count, expected);
  }
  return failures;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const std::string name = argc > 1 ? argv[1] : "";
  const std::string test = "chz_streams_" + name;
  int (*fn)() = nullptr;
  if (name == "timing") fn = test_timing;
  if (name == "tags") fn = test_tags;
  if (name == "backpressure") fn = test_backpressure;
  if (name == "enable") fn = test_enable;
  if (name == "enable_lock") fn = test_enable_lock;
  if (name == "merge") fn = test_merge;
  if (name == "theta") fn = test_theta;
  if (name == "gain") fn = test_gain;
  if (name == "wrap") {
    // The timestamp wraps in the middle of the tag schedule.
    ts_offset = (1u << 24) - 8000;
    fn = test_tags;
  }
  if (!fn) {
    std::printf("FAIL %s: unknown test\n", test.c_str());
    return 1;
  }
  fn();
  if (failures) {
    std::printf("FAIL %s: %d errors, first: %s\n", test.c_str(), failures, first_failure.c_str());
    return 1;
  }
  std::printf("PASS %s\n", test.c_str());
  return 0;
}
