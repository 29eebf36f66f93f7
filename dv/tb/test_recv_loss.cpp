#include <algorithm>
#include <array>
#include <climits>
#include <cmath>
#include <complex>
#include <cstdarg>
#include <cstdio>
#include <string>
#include <vector>

#include "directed.h"
#include "tests.h"

namespace {

using namespace directed;

const int REASON_END = 0;
const int REASON_LOSS = 1;

std::string text(const char *format, ...) __attribute__((format(printf, 1, 2)));
std::string text(const char *format, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  return buffer;
}

// CASE LINE
struct CaseLine {
  std::string stimulus, expected, seen, missed;
  void miss(const std::string &what) { missed += (missed.empty() ? "" : ", ") + what; }
};

// Every case is printed, and a failing one once more as its single error line.
bool close_case(Env &env, const CaseLine &line) {
  note("%s: expected %s; seen %s", line.stimulus.c_str(), line.expected.c_str(), line.seen.c_str());
  if (line.missed.empty()) return true;
  env.check.error("%s: expected %s; seen %s; missed: %s", line.stimulus.c_str(), line.expected.c_str(),
                  line.seen.c_str(), line.missed.c_str());
  return false;
}

// COUNTERS
using Counts = std::array<uint32_t, NUM_COUNTERS>;

Counts read_counts(Env &env) {
  Counts counts{};
  env.counters(counts.data());
  return counts;
}

Counts counts_since(Env &env, const Counts &before) {
  Counts after = read_counts(env), delta{};
  for (int i = 0; i < NUM_COUNTERS; i++) delta[i] = after[i] - before[i];
  return delta;
}

std::string moved(const Counts &delta) {
  std::string list;
  for (int i = 0; i < NUM_COUNTERS; i++)
    if (delta[i] && (i < CNT_OVF0 || i >= CNT_REFUSED)) list += text(" %s+%u", counter_name(i), delta[i]);
  return list.empty() ? " none" : list;
}

// BOUNDS AFTER THE LAST SAMPLE
struct Bounds {
  int64_t ignore, listen;
};

Bounds bounds_after_e(int loss_hold) {
  const int window = std::min(std::max(reset_field("WINDOW", "SHORT_WIN"), 4), 32);
  const int settle = std::max(reset_field("RFIC", "SETTLE"), 1);
  return {(int64_t)loss_hold + 16 * window + 256, (int64_t)loss_hold + 16 * window + 260 + settle};
}

// DC ACQUISITION LOADS
// The bounds run from d + 240 when the last acquisition estimate is first subtracted in a cycle d
// later than e - 240. An acquisition follows every settle and is abandoned by a clip or an invalid
// sample among its samples or by another gain write of its chain, so those samples are marked as
// they are driven.
class DcLoads {
 public:
  explicit DcLoads(Env &env) : env_(env) {
    for (int c = 0; c < 4; c++) {
      clips_[c] = env.adc.clips[c];
      invalid_[c] = env.adc.invalid[c];
    }
    env.on_cycle = [this](Env &at) {
      for (int c = 0; c < 4; c++) {
        if (at.adc.clips[c] != clips_[c] || at.adc.invalid[c] != invalid_[c]) bad_[c].push_back(at.now());
        clips_[c] = at.adc.clips[c];
        invalid_[c] = at.adc.invalid[c];
      }
    };
  }
  ~DcLoads() { env_.on_cycle = nullptr; }

  // first cycle the last completed acquisition before e is subtracted, -1 for none
  int64_t last_before(int64_t e) const {
    const int settle = std::max(reset_field("RFIC", "SETTLE"), 1);
    const int64_t samples = 1 << std::min(std::max(reset_field("DC_ACQ_LEN", "LOG2"), 8), 10);
    const std::vector<Strobe> &strobes = env_.strobes;
    int64_t last = -1;
    for (size_t i = 0; i < strobes.size() && strobes[i].cycle <= e; i++) {
      const Strobe &strobe = strobes[i];
      const int64_t first = strobe.cycle + settle, final = first + samples - 1;
      bool kept = true;
      for (size_t j = i + 1; kept && j < strobes.size() && strobes[j].cycle <= final; j++)
        kept = strobes[j].chain != strobe.chain;
      const std::vector<int64_t> &bad = bad_[strobe.chain];
      auto hit = std::lower_bound(bad.begin(), bad.end(), first);
      if (hit != bad.end() && *hit <= final) kept = false;
      if (kept) last = std::max(last, final + 2);
    }
    return last;
  }

  int64_t base(int64_t e) const {
    const int64_t d = last_before(e);
    return d > e - 240 ? d + 240 : e;
  }

 private:
  Env &env_;
  uint64_t clips_[4] = {}, invalid_[4] = {};
  std::vector<int64_t> bad_[4];
};

std::string base_name(int64_t base, int64_t e) {
  return base == e ? std::string("e") : text("d + 240 = e + %lld", (long long)(base - e));
}

// EXACT BOUND
// The poll shows RX_STATUS every second cycle. When it has not shown the awaited state eight cycles
// before the bound, RX_STATUS is read in the bound cycle itself.
struct BoundRead {
  bool met = false;
  int64_t seen = -1;  // poll sample that showed it
  int state = -1;     // read in the bound cycle, -1 when not read
};

BoundRead run_to_bound(Env &env, int64_t from, int64_t bound, const std::function<bool(int)> &reached) {
  BoundRead read;
  auto shown = [&] {
    const StatusSample *last = env.trace.empty() ? nullptr : &env.trace.back();
    return last && last->cycle > from && last->cycle <= bound && reached((int)(last->value & 15));
  };
  env.run_until([&] { return shown() || env.now() >= bound - 8; }, std::max<int64_t>(bound - 8 - env.now(), 0));
  if (shown()) {
    read.met = true;
    read.seen = env.trace.back().cycle;
  } else if (env.now() <= bound) {
    read.state = env.read_state_of(bound);
    read.met = read.state >= 0 && reached(read.state);
  }
  return read;
}

std::string bound_text(const BoundRead &read, int64_t bound) {
  if (read.seen >= 0) return text("polled %lld before the bound", (long long)(bound - read.seen));
  return read.state >= 0 ? text("%s in the bound cycle", state_name(read.state)) : "bound cycle not read";
}

int64_t first_sample(const Env &env, int64_t from, const std::function<bool(int)> &accept) {
  for (const StatusSample &sample : env.trace)
    if (sample.cycle >= from && accept((int)(sample.value & 15))) return sample.cycle;
  return -1;
}

int strobe_cycles(const Env &env, int64_t from, int64_t to) {
  int count = 0;
  int64_t last = -1;
  for (const Strobe &strobe : env.strobes)
    if (strobe.cycle >= from && strobe.cycle < to && strobe.cycle != last) {
      count++;
      last = strobe.cycle;
    }
  return count;
}

std::string lock_text(const EnableReception *rx, int64_t p) {
  return rx ? text("lock p + %.2f us", (rx->t0 - p) / (double)CYCLES_PER_US) : std::string("no lock");
}

bool in_init(int state) { return state == ST_INIT || state == ST_SETTLE; }

// A machine still held after a failed case is sent to INIT by ENABLE, so the next case starts clean.
void settle_down(Env &env, const std::string &what) {
  if (wait_quiet(env, us(6), us(100))) return;
  note("%s: no quiet LISTEN 100 us after the case, ENABLE cleared and set again", what.c_str());
  env.enable(false);
  env.run(64);
  env.enable(true);
  if (!wait_quiet(env, 2560 + us(5), us(400))) env.check.error("%s: no quiet LISTEN after the case", what.c_str());
}

std::string since_e(int64_t cycle, int64_t e) {
  return cycle >= 0 ? text("e + %lld", (long long)(cycle - e)) : std::string("never");
}

// CTRL WRITE whose ENABLE change falls in `cycle`, the access phase in the cycle before it
bool set_enable_at(Env &env, int64_t cycle, bool on) {
  env.run_until([&] { return env.now() >= cycle - 6; }, std::max<int64_t>(cycle - 6 - env.now(), 0));
  const bool polling = env.polling;
  env.polling = false;
  env.run_until([&] { return env.now() >= cycle - 2; }, std::max<int64_t>(cycle - 2 - env.now(), 0));
  bool placed = env.now() == cycle - 2;
  if (placed) {
    for (auto &stream : env.demod.streams) {
      if (!on) {
        stream.allow_jump = true;
        stream.jump_until = INT64_MAX;
      } else if (stream.allow_jump) {
        stream.jump_until = env.now();
      }
    }
    ApbTransfer transfer;
    transfer.addr = reg("CTRL").addr;
    transfer.write = true;
    transfer.data = on ? 1u : 0u;
    placed = env.issue(transfer)->access_cycle + 1 == cycle;
  }
  env.polling = polling;
  return placed;
}

// Checks the IGNORE bound and then the LISTEN bound from base, IGNORE held in e.
void expect_ignore_bounds(Env &env, int64_t e, int64_t base, const Bounds &after_e, CaseLine &line) {
  const int64_t ignore_bound = base + after_e.ignore, listen_bound = base + after_e.listen;
  const BoundRead left = run_to_bound(env, e, ignore_bound, [](int s) { return s != ST_IGNORE; });
  const BoundRead listen = run_to_bound(env, e, listen_bound, [](int s) { return s == ST_LISTEN; });
  env.run_until([&] { return env.state() == ST_LISTEN; }, us(400));
  env.run(64);

  const int64_t exit_at = first_sample(env, e, [](int s) { return s != ST_IGNORE; });
  const int next = exit_at >= 0 ? env.state_at(exit_at) : -1;
  const int64_t listen_at = first_sample(env, e, [](int s) { return s == ST_LISTEN; });
  line.seen += text(", IGNORE left for %s at %s (%s), LISTEN at %s (%s)", next >= 0 ? state_name(next) : "-",
                    since_e(exit_at, e).c_str(), bound_text(left, ignore_bound).c_str(), since_e(listen_at, e).c_str(),
                    bound_text(listen, listen_bound).c_str());
  if (!left.met) line.miss("IGNORE held past its bound");
  if (next >= 0 && !in_init(next)) line.miss(text("IGNORE left for %s, not INIT", state_name(next)));
  if (!listen.met) line.miss("LISTEN after its bound");
}

// ENABLE CLEARED IN FINE, THEN IGNORE
// Four chains, reset configuration, no RFIC offset. A legacy 20 MHz PPDU of six data symbols at
// -59.7 dBm, then at -60.0 to -59.4 dBm, multipath and CFO, first L-STF sample p and last sample e.
// ENABLE falls in p + 170 and rises again in p + 1,162 to 1,178 (1,170 for the first). The INIT
// write at the rise takes its DC acquisition on packet samples. The PPDU is taken again from LISTEN
// after the flush and is not received: it locks too late for its L-SIG, which the demodulator
// fails, or no detector takes it and the watchdog expires, or, after a coarse step, it reaches the
// lock deadline. Every case waits in IGNORE to e. INIT with no strobe while ENABLE is low, IGNORE at
// e, IGNORE left for INIT by e + LOSS_HOLD + 16 x SHORT_WIN + 256 and LISTEN by the LISTEN bound,
// each read in its bound cycle. The multipath makes some L-STFs saturate at coarse step 0, so the
// machine is in COARSE at the fall. At least four cases must fall in FINE and one of them take
// the late lock and the failed L-SIG.
std::string test_ignore_enable(Env &env, Args &args) {
  const int cases = args.packets > 0 ? args.packets : 16;
  env.rfic.dc_max_lsb = 0.0;
  DcLoads loads(env);
  const Bounds after_e = bounds_after_e(reset_field("LOSS", "LOSS_HOLD"));
  bring_up(env);
  int failed = 0, in_fine = 0, late_locks = 0;
  for (int k = 0; k < cases; k++) {
    const double dbm = k ? env.gen.uniform(-60.0, -59.4) : -59.7;
    const int64_t rise_after = k ? 1170 + env.gen.pick(-8, 8) : 1170;
    if (!wait_quiet(env, us(6), us(400))) {
      env.check.error("case %d: no quiet LISTEN before it", k);
      break;
    }
    CaseLine line;
    auto ppdu = legacy(env, dbm, env.now() + us(2) + env.gen.pick(0, 319), 6, true);
    const int64_t p = ppdu->start, e = ppdu->end - 1, fall = p + 170, rise = p + rise_after;
    line.stimulus = text("case %d (legacy %.2f dBm, 6 symbols, ENABLE low from p + 170 to p + %lld)", k, dbm,
                         (long long)rise_after);
    const Counts before = read_counts(env);
    const size_t mark = env.mac.packets.size();
    env.transmit(ppdu);

    const bool fell = set_enable_at(env, fall, false);
    int64_t fall_sample = -1;
    const int at_fall = env.state_at(fall - 1, &fall_sample);
    const bool rose = set_enable_at(env, rise, true);
    env.run_until([&] { return env.now() > e; }, e + 1 - env.now());
    const int at_e = env.state_at(e);
    const int64_t base = loads.base(e);
    line.expected = text("INIT and no strobe while ENABLE is low, one of SIG_FAIL after a late lock, WATCHDOG or "
                         "LOCK_LATE, IGNORE at e, "
                         "IGNORE left for INIT by %s + %lld, LISTEN by %s + %lld",
                         base_name(base, e).c_str(), (long long)after_e.ignore, base_name(base, e).c_str(),
                         (long long)after_e.listen);

    // ENABLE LOW
    bool init_low = in_init(env.state_at(fall + 4));
    for (const StatusSample &sample : env.trace)
      if (sample.cycle > fall + 4 && sample.cycle < rise) init_low = init_low && in_init((int)(sample.value & 15));
    const int low_strobes = strobe_cycles(env, fall, rise);

    expect_ignore_bounds(env, e, base, after_e, line);
    env.reconcile();
    const EnableReception *rx = lock_in(env, rise, e, false);
    const int64_t ignore_at = first_sample(env, rise, [](int s) { return s == ST_IGNORE; });
    const Counts delta = counts_since(env, before);
    note("%s: states after p: %s", line.stimulus.c_str(), state_story(env, p, e + after_e.listen).c_str());
    line.seen = text("%s from p + %lld to the fall, %s while low with %d strobes, %s, IGNORE from p + %lld, %s at e",
                     state_name(at_fall), (long long)(fall_sample - p), init_low ? "INIT" : "not INIT", low_strobes,
                     lock_text(rx, p).c_str(), ignore_at >= 0 ? (long long)(ignore_at - p) : -1LL, state_name(at_e)) +
                line.seen + "; counters" + moved(delta);

    const uint32_t causes = delta[CNT_SIG_FAIL] + delta[CNT_WATCHDOG] + delta[CNT_LOCK_LATE];
    const bool sig_fail = rx && delta[CNT_SIG_FAIL] == 1 && causes == 1;
    in_fine += at_fall == ST_FINE;
    late_locks += at_fall == ST_FINE && sig_fail;
    if (!fell || !rose) line.miss("ENABLE write not placed");
    if (!init_low) line.miss("left INIT while ENABLE was low");
    if (low_strobes) line.miss("gain strobe while ENABLE was low");
    if (causes != 1 || (delta[CNT_SIG_FAIL] && !rx)) line.miss("not one IGNORE cause");
    if (env.mac.packets.size() != mark) line.miss("rx_start for the PPDU");
    if (ignore_at < 0 || ignore_at >= e || at_e != ST_IGNORE) line.miss("not in IGNORE at e, case not reached");
    failed += !close_case(env, line);
    settle_down(env, line.stimulus);
  }
  note("%d of %d cases failed, %d in FINE at the fall, %d of them with a late lock and SIG_FAIL", failed, cases, in_fine,
       late_locks);
  if (in_fine < 4 || !late_locks)
    env.check.error("%d cases in FINE at the fall and %d of them with a late lock and SIG_FAIL, at least 4 and 1 needed",
                    in_fine, late_locks);
  return fail_if_errors(env);
}

// 5 GHz DSSS FROM LISTEN, ONE CHAIN
// CHAIN_MASK 0x1 on the four-chain build, 5 GHz, 20 MHz, no RFIC offset. A DSSS PPDU, Barker-11
// with the short preamble and 20 us of PSDU at 2 Mbps, at -66.7 dBm, then at -67.2 to -66.2 dBm,
// flat with up to 50 kHz of CFO. Its detection sends the machine to IGNORE with DSSS_5G counted, no
// lock and no rx_start. IGNORE left for INIT by e + LOSS_HOLD + 16 x SHORT_WIN + 256, then LISTEN
// by the LISTEN bound, each read in its bound cycle.
std::string test_ignore_dsss_5g(Env &env, Args &args) {
  const int cases = args.packets > 0 ? args.packets : 4;
  env.rfic.dc_max_lsb = 0.0;
  env.active_chains = 1;
  DcLoads loads(env);
  const Bounds after_e = bounds_after_e(reset_field("LOSS", "LOSS_HOLD"));
  bring_up(env, [&] { env.write("MODE", directed_mode(0, 1, 0, 0, 0x1)); });
  int failed = 0;
  for (int k = 0; k < cases; k++) {
    if (!wait_quiet(env, us(6), us(400))) {
      env.check.error("case %d: no quiet LISTEN before it", k);
      break;
    }
    CaseLine line;
    PpduSpec spec;
    spec.format = FMT_DSSS;
    spec.dsss_short = true;
    spec.data_symbols = 5;
    spec.power_dbm = k ? env.gen.uniform(-67.2, -66.2) : -66.7;
    spec.channel.cfo_hz = env.gen.uniform(-50e3, 50e3);
    auto ppdu = std::make_shared<Ppdu>(env.gen.dsss(spec, env.channel, env.now() + us(2) + env.gen.pick(0, 319)));
    const int64_t p = ppdu->start, e = ppdu->end - 1;
    line.stimulus = text("case %d (5 GHz DSSS short preamble, 20 us PSDU, %.2f dBm, CHAIN_MASK 0x1)", k, spec.power_dbm);
    const Counts before = read_counts(env);
    const size_t mark = env.mac.packets.size(), locks = env.enables.size();
    env.transmit(ppdu);
    env.run_until([&] { return env.now() > e; }, e + 1 - env.now());
    const int at_e = env.state_at(e);
    const int64_t base = loads.base(e);
    line.expected = text("DSSS_5G, IGNORE at e with no lock, IGNORE left for INIT by %s + %lld, LISTEN by %s + %lld",
                         base_name(base, e).c_str(), (long long)after_e.ignore, base_name(base, e).c_str(),
                         (long long)after_e.listen);
    expect_ignore_bounds(env, e, base, after_e, line);
    env.reconcile();
    const int64_t ignore_at = first_sample(env, p, [](int s) { return s == ST_IGNORE; });
    const Counts delta = counts_since(env, before);
    line.seen = text("IGNORE from p + %lld, %s at e, %zu locks", ignore_at >= 0 ? (long long)(ignore_at - p) : -1LL,
                     state_name(at_e), env.enables.size() - locks) +
                line.seen + "; counters" + moved(delta);
    if (delta[CNT_DSSS_5G] != 1) line.miss(text("DSSS_5G +%u, expected +1", delta[CNT_DSSS_5G]));
    if (env.enables.size() != locks) line.miss("locked");
    if (env.mac.packets.size() != mark) line.miss("rx_start for the PPDU");
    if (ignore_at < 0 || ignore_at >= e || at_e != ST_IGNORE) line.miss("not in IGNORE at e, case not reached");
    failed += !close_case(env, line);
    settle_down(env, line.stimulus);
  }
  note("%d of %d cases failed", failed, cases);
  return fail_if_errors(env);
}

// DSSS CUT IN DSSS_SFD OR DSSS_HDR
// 2.4 GHz, no RFIC offset. A DSSS PPDU with the long preamble and 40 us of PSDU goes on air as a
// plain wave, so that its energy can be stopped after e, a given number of cycles after the lock
// (DSSS_SFD first polled) or after the SFD report is taken (DSSS_HDR first polled). CHAIN_MASK 0x1
// at -66.2 dBm, then four chains at -66.6 to -66.2 dBm. No DSSS reception has an rx_start before
// its header, so none is expected. The loss must close the reception after e with an abort tlast on
// every stream, LOSS counted, the DSSS state left for INIT, and LISTEN by
// e + LOSS_HOLD + 16 x SHORT_WIN + 260 + max(SETTLE, 1), from d + 240 after a late DC load.
struct DsssCut {
  bool after_sfd;
  int64_t offset;
};

bool dsss_cut_case(Env &env, DcLoads &loads, const Bounds &after_e, int mask, double dbm, const DsssCut &cut,
                   int index) {
  CaseLine line;
  const char *anchor = cut.after_sfd ? "DSSS_HDR" : "the lock";
  line.stimulus = text("case %d (DSSS long preamble, 40 us PSDU, %.2f dBm, CHAIN_MASK 0x%x, energy stops %lld after %s)",
                       index, dbm, mask, (long long)cut.offset, anchor);
  if (!wait_quiet(env, us(6), us(400))) {
    env.check.error("%s: no quiet LISTEN before it", line.stimulus.c_str());
    return false;
  }
  PpduSpec spec;
  spec.format = FMT_DSSS;
  spec.data_symbols = 5;
  spec.power_dbm = dbm;
  spec.channel.cfo_hz = env.gen.uniform(-50e3, 50e3);
  auto ppdu = std::make_shared<Ppdu>(env.gen.dsss(spec, env.channel, env.now() + us(2) + env.gen.pick(0, 319)));
  const int64_t p = ppdu->start;
  const Counts before = read_counts(env);
  const size_t mark = env.mac.packets.size(), locks = env.enables.size();
  const std::vector<size_t> marks = reception_marks(env);
  env.demod.air.push_back(ppdu);
  env.transmit(ppdu->wave);

  const int want = cut.after_sfd ? ST_DSSS_HDR : ST_DSSS_SFD;
  const bool anchored = wait_state(env, [&](int s) { return s == want; }, ppdu->end - env.now());
  const int64_t e = (anchored ? env.trace.back().cycle : env.now()) + cut.offset;
  if (!anchored || env.now() > e) {
    env.stop_waves(env.now());
    line.expected = text("%s before the PPDU ends", state_name(want));
    line.seen = text("%s at p + %lld", state_name(env.state()), (long long)(env.now() - p));
    line.miss(text("no %s, case not reached", state_name(want)));
    close_case(env, line);
    settle_down(env, line.stimulus);
    return false;
  }
  env.stop_waves(e + 1);
  env.run_until([&] { return env.now() > e; }, e + 1 - env.now());
  const int at_e = env.state_at(e);
  const int64_t load = loads.last_before(e), base = loads.base(e), bound = base + after_e.listen;
  line.expected = text("LOSS, the reception closed after e with abort tlast, INIT, LISTEN by %s + %lld, no rx_start",
                       base_name(base, e).c_str(), (long long)after_e.listen);
  const BoundRead listen = run_to_bound(env, e, bound, [](int s) { return s == ST_LISTEN; });
  env.run_until([&] { return env.state() == ST_LISTEN; }, us(400));
  auto closed = [&] { return env.enables.size() > locks && env.enables[locks].t1 >= 0; };
  env.run_until(closed, ppdu->end + us(40) - env.now());
  env.run(LATENCY + 64);
  env.reconcile();

  const EnableReception *rx = env.enables.size() > locks ? &env.enables[locks] : nullptr;
  const int64_t left = first_sample(env, e, [&](int s) { return s != ST_DSSS_SFD && s != ST_DSSS_HDR; });
  const int next = left >= 0 ? env.state_at(left) : -1;
  const int64_t listen_at = first_sample(env, e, [](int s) { return s == ST_LISTEN; });
  bool aborted = true;
  for (int s = 0; s < 5; s++) {
    const StreamMonitor &stream = env.demod.streams[s];
    aborted = aborted && marks[s] < stream.receptions.size() && stream.receptions[marks[s]].closed &&
              stream.receptions[marks[s]].abort;
  }
  const Counts delta = counts_since(env, before);
  line.seen = text("%s, e = t0 + %lld in %s, last DC load at e - %lld, close %s, %s for %s at %s, LISTEN at %s (%s), %s; counters",
                   lock_text(rx, p).c_str(), rx ? (long long)(e - rx->t0) : -1LL, state_name(at_e), (long long)(e - load), since_e(rx ? rx->t1 : -1, e).c_str(), state_name(want),
                   next >= 0 ? state_name(next) : "-", since_e(left, e).c_str(), since_e(listen_at, e).c_str(),
                   bound_text(listen, bound).c_str(),
                   aborted ? "abort tlast" : "not every stream with an abort tlast") +
              moved(delta);

  if (!rx || !rx->dsss) line.miss("no DSSS lock");
  if (at_e != want) line.miss(text("%s at e, case not placed", state_name(at_e)));
  if (rx && (rx->t1 < 0 || rx->t1 <= e || rx->t1 > bound)) line.miss("reception not closed between e and the bound");
  if (!aborted) line.miss("no abort tlast");
  if (!delta[CNT_LOSS]) line.miss("LOSS not counted");
  if (delta[CNT_TIMEOUT]) line.miss("TIMEOUT counted");
  if (env.mac.packets.size() != mark) line.miss("rx_start");
  if (next >= 0 && !in_init(next)) line.miss(text("%s left for %s, not INIT", state_name(want), state_name(next)));
  if (!listen.met) line.miss("LISTEN after its bound");
  const bool passed = close_case(env, line);
  settle_down(env, line.stimulus);
  return passed;
}

std::string test_loss_dsss(Env &env, Args &) {
  env.rfic.dc_max_lsb = 0.0;
  DcLoads loads(env);
  const Bounds after_e = bounds_after_e(reset_field("LOSS", "LOSS_HOLD"));
  const std::vector<DsssCut> one = {{false, 572}, {false, 250},  {false, 1200}, {false, 6000},
                                    {false, 24000}, {true, 300}, {true, 4000},  {true, 9000}};
  const std::vector<DsssCut> four = {{false, 572}, {false, 1200}, {false, 6000}, {true, 300}, {true, 6000}};
  int failed = 0, index = 0;
  env.active_chains = 1;
  bring_up(env, [&] { env.write("MODE", directed_mode(0, 0, 0, 0, 0x1)); });
  for (const DsssCut &cut : one) failed += !dsss_cut_case(env, loads, after_e, 0x1, -66.2, cut, index++);
  env.active_chains = 4;
  bring_up(env);
  for (const DsssCut &cut : four)
    failed += !dsss_cut_case(env, loads, after_e, 0xF, env.gen.uniform(-66.6, -66.2), cut, index++);
  note("%d of %d cases failed", failed, index);
  return fail_if_errors(env);
}

// DROPOUT INSIDE THE DATA, ONE CHAIN
// CHAIN_MASK 0x1 on the four-chain build, LOSS_HOLD 2,020, no RFIC offset. A legacy PPDU of 16 data
// symbols at -55.1 dBm with multipath and CFO carries no energy for 2,791 cycles from e + 1, where e
// is 1,500, 2,000, 2,500, 3,000 and two drawn counts of 1,500 to 3,000 cycles after its L-SIG left
// the streams. rx_start, rx_end with reason loss (not end) after e + LOSS_HOLD, and LISTEN by
// e + LOSS_HOLD + 16 x SHORT_WIN + 260 + max(SETTLE, 1), from d + 240 after a late DC load. The
// energy comes back after that bound.
std::string test_loss_dropout(Env &env, Args &) {
  const int hold = 2020, gap = 2791;
  env.rfic.dc_max_lsb = 0.0;
  env.active_chains = 1;
  DcLoads loads(env);
  const Bounds after_e = bounds_after_e(hold);
  bring_up(env, [&] {
    env.write("MODE", directed_mode(0, 0, 0, 0, 0x1));
    env.write("LOSS", field_insert("LOSS", "LOSS_HOLD", reg("LOSS").reset_value(), hold));
  });
  std::vector<int> afters = {1500, 2000, 2500, 3000};
  afters.push_back(env.gen.pick(1500, 3000));
  afters.push_back(env.gen.pick(1500, 3000));
  int failed = 0, index = 0;
  for (int after : afters) {
    CaseLine line;
    line.stimulus = text("case %d (legacy -55.10 dBm, 16 symbols, CHAIN_MASK 0x1, LOSS_HOLD %d, no energy for %d "
                         "cycles from %d after the L-SIG left the streams)",
                         index++, hold, gap, after);
    if (!wait_quiet(env, us(6), us(400))) {
      env.check.error("%s: no quiet LISTEN before it", line.stimulus.c_str());
      break;
    }
    auto ppdu = legacy(env, -55.1, env.now() + us(2) + env.gen.pick(0, 319), 16, true);
    const int64_t p = ppdu->start, e = p + us(20) + LATENCY + after;
    for (auto &chain : ppdu->wave.chain)
      for (int64_t n = e + 1 - p; n <= e + gap - p && n < (int64_t)chain.size(); n++) chain[n] = 0;
    const Counts before = read_counts(env);
    const size_t mark = env.mac.packets.size();
    env.transmit(ppdu);
    env.run_until([&] { return env.now() > e; }, e + 1 - env.now());
    const int at_e = env.state_at(e);
    const int64_t base = loads.base(e), bound = base + after_e.listen;
    line.expected = text("rx_start, rx_end reason loss after e + %d, LISTEN by %s + %lld", hold, base_name(base, e).c_str(),
                         (long long)after_e.listen);
    const BoundRead listen = run_to_bound(env, e, bound, [](int s) { return s == ST_LISTEN; });
    env.run_until([&] { return env.now() > ppdu->end + us(12); }, ppdu->end + us(20) - env.now());
    env.run_until([&] { return env.state() == ST_LISTEN; }, us(400));
    env.reconcile();

    const MacPacket *packet = env.mac.packets.size() > mark ? &env.mac.packets[mark] : nullptr;
    const int64_t listen_at = first_sample(env, e, [](int s) { return s == ST_LISTEN; });
    const Counts delta = counts_since(env, before);
    line.seen = text("%s at e, rx_start %s, rx_end at %s reason %d, LISTEN at %s (%s); counters", state_name(at_e),
                     packet ? "yes" : "no", since_e(packet ? packet->end : -1, e).c_str(), packet ? packet->reason : -1,
                     since_e(listen_at, e).c_str(), bound_text(listen, bound).c_str()) +
                moved(delta);
    if (at_e != ST_RX_HOLD) line.miss("not in RX_HOLD at e, case not reached");
    if (!packet) line.miss("no rx_start");
    else if (packet->reason != REASON_LOSS) line.miss(text("rx_end reason %d", packet->reason));
    else if (packet->end <= e + hold || packet->end > bound) line.miss("rx_end outside e + LOSS_HOLD to the bound");
    if (!listen.met) line.miss("LISTEN after its bound");
    failed += !close_case(env, line);
    settle_down(env, line.stimulus);
  }
  note("%d of %zu cases failed", failed, afters.size());
  return fail_if_errors(env);
}

// TONE NEAR THE CARRIER AFTER A PPDU CUT SHORT
// Four chains, noise -105 dBm per 20 MHz, no RFIC offset. A legacy PPDU of eight data symbols at
// -63.0 dBm with multipath and CFO stops after e, 2,000 to 4,500 cycles after its L-SIG left the
// streams, and its L-SIG reports an end 8,000 cycles past e + 1. A steady tone at -90.0 dBm a chain,
// 1.1 MHz above the primary centre, runs from e + 1 to 10 us past that end. The loss power takes
// from the tone only its window mean, so the tone reads at
//   10 log10(P_tone (1 - D^2) + P_noise (1 - 1/SHORT_WIN)),
// with D the mean of a tone over SHORT_WIN samples at 20 Msps, -89.95 dBm at reset.
const double TONE_DBM = -90.0;
const double TONE_OFFSET_HZ = 1.1e6;
const int64_t REPORTED_PAST_E = 8000;

double tone_reading_dbm(const Env &env) {
  const int window = std::min(std::max(reset_field("WINDOW", "SHORT_WIN"), 4), 32);
  const double x = M_PI * TONE_OFFSET_HZ / 20e6;
  const double mean = std::sin(window * x) / (window * std::sin(x));
  return 10.0 * std::log10(dbm_to_mw(TONE_DBM) * (1.0 - mean * mean) +
                           dbm_to_mw(noise_dbm_20mhz(env)) * (1.0 - 1.0 / window));
}

bool tone_case(Env &env, DcLoads &loads, const Bounds &after_e, double thresh, bool loss, int after, int index) {
  CaseLine line;
  line.stimulus = text("case %d (legacy -63.00 dBm, LOSS_THRESH %.2f dBm, energy stops %d after the L-SIG left the "
                       "streams, tone %.1f dBm at +%.1f MHz)",
                       index, thresh, after, TONE_DBM, TONE_OFFSET_HZ / 1e6);
  if (!wait_quiet(env, us(6), us(400))) {
    env.check.error("%s: no quiet LISTEN before it", line.stimulus.c_str());
    return false;
  }
  auto ppdu = legacy(env, -63.0, env.now() + us(2) + env.gen.pick(0, 319), 8, true);
  const int64_t p = ppdu->start, e = p + us(20) + LATENCY + after;
  for (auto &chain : ppdu->wave.chain) chain.resize((size_t)(e + 1 - p));
  ppdu->end = e + 1 + REPORTED_PAST_E;
  const int64_t reported = ppdu->end;
  const double offset = env.channel.sub_center_hz(env.channel.primary) + TONE_OFFSET_HZ;
  const Counts before = read_counts(env);
  const size_t mark = env.mac.packets.size();
  env.transmit(ppdu);
  env.transmit(env.gen.tone(offset, TONE_DBM, e + 1, reported - e - 1 + us(10)));
  env.run_until([&] { return env.now() > e; }, e + 1 - env.now());
  const int at_e = env.state_at(e);
  const int64_t base = loads.base(e), bound = base + after_e.listen;

  BoundRead listen;
  uint32_t loss_count = 0;
  if (loss) {
    line.expected = text("rx_end reason loss, LISTEN by %s + %lld", base_name(base, e).c_str(), (long long)after_e.listen);
    listen = run_to_bound(env, e, bound, [](int s) { return s == ST_LISTEN; });
  } else {
    line.expected = "no LOSS, rx_end reason end at the reported end e + 8,001";
    env.run_until([&] { return env.now() >= reported - 128; }, reported - 128 - env.now());
    loss_count = env.counter(CNT_LOSS) - before[CNT_LOSS];
  }
  env.run_until([&] { return env.now() > reported + us(12); }, reported + us(20) - env.now());
  env.run_until([&] { return env.state() == ST_LISTEN; }, us(400));
  env.reconcile();

  const MacPacket *packet = env.mac.packets.size() > mark ? &env.mac.packets[mark] : nullptr;
  const int64_t listen_at = first_sample(env, e, [](int s) { return s == ST_LISTEN; });
  const Counts delta = counts_since(env, before);
  line.seen = text("%s at e, rx_start %s, rx_end at %s reason %d, LISTEN at %s", state_name(at_e), packet ? "yes" : "no",
                   since_e(packet ? packet->end : -1, e).c_str(), packet ? packet->reason : -1,
                   since_e(listen_at, e).c_str());
  if (loss) line.seen += " (" + bound_text(listen, bound) + ")";
  else line.seen += text(", LOSS +%u by the reported end", loss_count);
  line.seen += "; counters" + moved(delta);
  if (at_e != ST_RX_HOLD) line.miss("not in RX_HOLD at e, case not reached");
  if (!packet) {
    line.miss("no rx_start");
  } else if (loss) {
    if (packet->reason != REASON_LOSS) line.miss(text("rx_end reason %d", packet->reason));
    if (!listen.met) line.miss("LISTEN after its bound");
  } else {
    if (packet->reason != REASON_END || packet->end != reported) line.miss("no normal rx_end at the reported end");
    if (loss_count) line.miss("LOSS counted before the reported end");
  }
  const bool passed = close_case(env, line);
  settle_down(env, line.stimulus);
  return passed;
}

void tone_setup(Env &env) {
  env.rfic.dc_max_lsb = 0.0;
  env.rfic.nf_db = -4.0;
}

bool set_thresh(Env &env, double thresh) {
  return env.configure([&] {
    env.write("LOSS", field_insert("LOSS", "LOSS_THRESH", reg("LOSS").reset_value(), (uint32_t)std::lround(thresh * 4)));
  });
}

// LOSS_THRESH -88 dBm, the energy stopping 2,000, 2,625, 3,250, 3,875 and 4,500 cycles after the
// L-SIG left the streams: rx_end with reason loss and LISTEN by the LISTEN bound.
std::string test_loss_tone(Env &env, Args &) {
  tone_setup(env);
  DcLoads loads(env);
  const Bounds after_e = bounds_after_e(reset_field("LOSS", "LOSS_HOLD"));
  const double thresh = -88.0;
  env.reset(4);
  env.run(4);
  if (!set_thresh(env, thresh)) return fail_if_errors(env, "configuration refused");
  wait_quiet(env, 2560 + us(5), us(200));
  note("noise %.2f dBm in 20 MHz, tone reads %.2f dBm", noise_dbm_20mhz(env), tone_reading_dbm(env));
  int failed = 0, index = 0;
  for (int after : {2000, 2625, 3250, 3875, 4500})
    failed += !tone_case(env, loads, after_e, thresh, true, after, index++);
  note("%d of %d cases failed", failed, index);
  return fail_if_errors(env);
}

// LOSS_THRESH from -94 to -83 dBm in 1 dB steps, one PPDU each with the energy stopping 2,000 to
// 4,500 cycles after the L-SIG left the streams. A threshold 1 dB or more under the tone's reading
// must give no loss and a normal rx_end at the reported end, one 1 dB or more over it a loss by the
// LISTEN bound. Thresholds within 1 dB of the reading are left out, because the specification
// gives the reading only on average, and it spreads by a few tenths of a dB on the noise.
std::string test_loss_tone_sweep(Env &env, Args &) {
  tone_setup(env);
  DcLoads loads(env);
  const Bounds after_e = bounds_after_e(reset_field("LOSS", "LOSS_HOLD"));
  env.reset(4);
  env.run(4);
  env.enable(true);
  const double reading = tone_reading_dbm(env);
  note("noise %.2f dBm in 20 MHz, tone reads %.2f dBm", noise_dbm_20mhz(env), reading);
  int failed = 0, index = 0;
  for (int thresh = -94; thresh <= -83; thresh++) {
    if (std::fabs(thresh - reading) < 1.0) {
      note("LOSS_THRESH %d dBm left out, %.2f dB from the tone's reading", thresh, thresh - reading);
      continue;
    }
    if (!set_thresh(env, thresh)) return fail_if_errors(env, "configuration refused");
    wait_quiet(env, 2560 + us(5), us(200));
    failed += !tone_case(env, loads, after_e, thresh, thresh > reading, env.gen.pick(2000, 4500), index++);
  }
  note("%d of %d cases failed", failed, index);
  return fail_if_errors(env);
}

// ADC WORDS of every chain from a start cycle
class AdcRecord {
 public:
  explicit AdcRecord(Env &env) : env_(env) {
    env.adc_override = [this](int64_t now, int chain, int &i, int &q, bool &valid) {
      if (from_ < 0 || now < from_) return;
      if (words_[chain].size() == (size_t)(now - from_))
        words_[chain].push_back(valid ? std::complex<double>(i, q) : std::complex<double>(0, 0));
    };
  }
  ~AdcRecord() { env_.adc_override = nullptr; }

  void start(int64_t cycle) {
    from_ = cycle;
    for (auto &chain : words_) chain.clear();
  }

  bool holds(int chain, int64_t first, int64_t last) const {
    return from_ >= 0 && first >= from_ && last - from_ < (int64_t)words_[chain].size();
  }

  std::complex<double> at(int chain, int64_t cycle) const { return words_[chain][(size_t)(cycle - from_)]; }

 private:
  Env &env_;
  int64_t from_ = -1;
  std::vector<std::complex<double>> words_[4];
};

bool holds_gain(int state) {
  return state == ST_OFDM_SIG || state == ST_RX_HOLD || state == ST_DSSS_SFD || state == ST_DSSS_HDR ||
         state == ST_RIFS || state == ST_IGNORE;
}

// ENABLE SET AGAIN BEFORE THE PPDU, ACQUISITION ACROSS THE L-STF END
// Four chains, no RFIC offset. ENABLE is cleared in a quiet LISTEN and set again a lead before the
// first L-STF sample p of a legacy 20 MHz PPDU of six data symbols at -65.3 to -64.7 dBm with
// multipath and CFO. Detection stays off for FLUSH cycles after the rise, so the PPDU is detected
// on entry to LISTEN late in its L-STF, and the fine write s follows FINE_WAIT updates later. The
// lead is steered from the rise-to-s spans seen so far, so that the first L-LTF sample p + 2,560
// falls inside the acquisition after s (cycles s + max(SETTLE, 1) to that + A - 1), a chosen
// number of samples before its end.
//
// At the reset configuration that is 12 samples before the end, which leaves the last L-STF
// periods for a lock. The lock is too late for the L-SIG and the gain is held from it, so these
// cases end in IGNORE by SIG_FAIL. With WATCHDOG at 16 x FINE_WAIT + max(SETTLE, 1) + A + 24 the
// aim is the middle of the acquisition, and the watchdog sends the machine to IGNORE some 20 cycles
// after the load, so the estimate is held nearly as loaded.
//
// Every case: no strobe while ENABLE is low, one IGNORE cause, no rx_start, IGNORE at e, IGNORE left
// for INIT by the IGNORE bound and LISTEN by the LISTEN bound, each read in its bound cycle. The case
// line also gives per chain the mean the acquisition loaded, the estimate when the gain hold began
// (the DC loop run on the recorded ADC words from the load) and P20_POWER at e + 1,000. At least 6
// of the 8 reset-configuration cases must straddle the L-STF end and 4 of those lock, and at least
// 12 of the 16 watchdog cases must straddle it.
struct LtfGroup {
  const char *name;
  int cases, wdog;
  int64_t tail, spread;  // L-LTF samples aimed for in the acquisition, drawn within +-spread
  int straddles, locks;  // required
};

std::string test_ignore_ltf(Env &env, Args &) {
  const int settle = std::max(reset_field("RFIC", "SETTLE"), 1);
  const int samples = 1 << std::min(std::max(reset_field("DC_ACQ_LEN", "LOG2"), 8), 10);
  const int shift = reset_field("ADC", "DC_SHIFT");
  const int fine_wait = reset_field("SAMPLES", "FINE_WAIT");
  const int64_t ltf = 2560;
  env.rfic.dc_max_lsb = 0.0;
  DcLoads loads(env);
  AdcRecord words(env);
  const Bounds after_e = bounds_after_e(reset_field("LOSS", "LOSS_HOLD"));
  const std::vector<LtfGroup> groups = {
      {"reset configuration", 8, 0, 12, 8, 6, 4},
      {"short watchdog", 16, 16 * fine_wait + settle + samples + 24, samples / 2, samples / 4, 12, 0}};

  int failed = 0, index = 0;
  for (const LtfGroup &group : groups) {
    if (group.wdog) bring_up(env, [&] { env.write("WATCHDOG", group.wdog); });
    else bring_up(env);
    const std::string config = group.wdog ? text(", WATCHDOG %d", group.wdog) : std::string();

    // rise-to-strobe spans of the cases with the INIT and fine writes only
    std::vector<int64_t> spans;
    int straddles = 0, locks = 0;
    for (int k = 0; k < group.cases; k++, index++) {
      if (!wait_quiet(env, us(6), us(400))) {
        env.check.error("case %d: no quiet LISTEN before it", index);
        break;
      }
      int64_t span = reset_field("FLUSH", "FLUSH") + 16 * fine_wait + 12;
      if (!spans.empty()) {
        std::vector<int64_t> sorted = spans;
        std::sort(sorted.begin(), sorted.end());
        span = sorted[sorted.size() / 2];
      }
      const int64_t aim = ltf - settle - samples + group.tail + env.gen.pick(-group.spread, group.spread);
      const int64_t lead = span - aim;
      const double dbm = env.gen.uniform(-65.3, -64.7);
      CaseLine line;
      auto ppdu = legacy(env, dbm, env.now() + lead + us(4) + env.gen.pick(0, 319), 6, true);
      const int64_t p = ppdu->start, e = ppdu->end - 1, rise = p - lead, fall = rise - us(2);
      line.stimulus = text("case %d (%s, legacy %.2f dBm, 6 symbols, ENABLE low from p - %lld to p - %lld%s)", index,
                           group.name, dbm, (long long)(p - fall), (long long)lead, config.c_str());
      const Counts before = read_counts(env);
      const size_t mark = env.mac.packets.size();
      words.start(rise);
      env.transmit(ppdu);

      const bool fell = set_enable_at(env, fall, false);
      const bool rose = set_enable_at(env, rise, true);
      env.run_until([&] { return env.now() > e; }, e + 1 - env.now());
      const int at_e = env.state_at(e);
      const int64_t base = loads.base(e);
      const int low_strobes = strobe_cycles(env, fall, rise);

      // LAST GAIN WRITE AND ITS ACQUISITION
      int64_t s = -1;
      int chains = 0, writes = 0;
      for (const Strobe &strobe : env.strobes)
        if (strobe.cycle >= rise && strobe.cycle <= e) {
          if (strobe.cycle != s) {
            writes++;
            chains = 0;
          }
          s = strobe.cycle;
          chains |= 1 << strobe.chain;
        }
      const int64_t first = s + settle, last = first + samples - 1, taken = last - (p + ltf) + 1;
      const bool kept = s >= 0 && loads.last_before(e) == last + 2;
      const bool across = kept && taken >= 1 && taken <= samples - 1;
      if (s >= 0 && writes == 2) spans.push_back(s - rise);

      // ESTIMATE AT THE GAIN HOLD
      // The loop runs from the load on the samples from last + 1 until the first polled state that
      // holds the gain, which is up to two cycles late.
      const int64_t hold = first_sample(env, s, holds_gain);
      std::string means, held;
      double worst = 0;
      for (int c = 0; c < 4 && kept; c++) {
        if (!words.holds(c, first, std::max(last, hold))) {
          means += " -";
          continue;
        }
        std::complex<double> mean = 0;
        for (int64_t n = first; n <= last; n++) mean += words.at(c, n);
        mean /= (double)samples;
        std::complex<double> estimate = mean;
        for (int64_t n = last + 1; n + 1 < hold; n++) estimate += (words.at(c, n) - estimate) / (double)(1 << shift);
        means += text(" %+.1f%+.1fj", mean.real(), mean.imag());
        held += text(" %+.1f%+.1fj", estimate.real(), estimate.imag());
        worst = std::max(worst, std::abs(estimate));
      }
      env.run_until([&] { return env.now() >= e + 1000; }, e + 1000 - env.now());
      const double p20 = db_field("P20_POWER", "P20_DBM", env.read("P20_POWER"));
      line.expected = text("no strobe while ENABLE is low, one of SIG_FAIL, WATCHDOG or LOCK_LATE, IGNORE at e, "
                           "IGNORE left for INIT by %s + %lld, LISTEN by %s + %lld",
                           base_name(base, e).c_str(), (long long)after_e.ignore, base_name(base, e).c_str(),
                           (long long)after_e.listen);

      expect_ignore_bounds(env, e, base, after_e, line);
      env.reconcile();
      const EnableReception *rx = lock_in(env, rise, e, false);
      const int64_t ignore_at = first_sample(env, rise, [](int state) { return state == ST_IGNORE; });
      const Counts delta = counts_since(env, before);
      note("%s: states after p: %s", line.stimulus.c_str(), state_story(env, p, e + after_e.listen).c_str());
      const std::string window =
          !kept ? std::string("abandoned")
                : taken < 1 ? std::string("clear of the L-STF end")
                            : taken > samples - 1 ? std::string("all after the L-STF end")
                                                  : text("%lld L-LTF samples", (long long)taken);
      line.seen = text("%d strobes while low, %d writes after the rise, the last at p + %lld on chains 0x%x, its "
                       "acquisition p + %lld to p + %lld (%s), means%s LSB, held from p + %lld at%s LSB (largest "
                       "%.1f), %s, IGNORE from p + %lld, %s at e, P20 %.2f dBm at e + 1000",
                       low_strobes, writes, (long long)(s - p), chains, (long long)(first - p), (long long)(last - p),
                       window.c_str(), means.c_str(), (long long)(hold - p), held.c_str(), worst,
                       lock_text(rx, p).c_str(), ignore_at >= 0 ? (long long)(ignore_at - p) : -1LL,
                       state_name(at_e), p20) +
                  line.seen + "; counters" + moved(delta);

      const uint32_t causes = delta[CNT_SIG_FAIL] + delta[CNT_WATCHDOG] + delta[CNT_LOCK_LATE];
      straddles += across;
      locks += across && rx;
      if (!fell || !rose) line.miss("ENABLE write not placed");
      if (low_strobes) line.miss("gain strobe while ENABLE was low");
      if (causes != 1 || (delta[CNT_SIG_FAIL] && !rx)) line.miss("not one IGNORE cause");
      if (env.mac.packets.size() != mark) line.miss("rx_start for the PPDU");
      if (ignore_at < 0 || ignore_at >= e || at_e != ST_IGNORE) line.miss("not in IGNORE at e, case not reached");
      failed += !close_case(env, line);
      settle_down(env, line.stimulus);
    }
    note("%s: %d of %d cases with the acquisition across the L-STF end, %d of them locked", group.name, straddles,
         group.cases, locks);
    if (straddles < group.straddles || locks < group.locks)
      env.check.error("%s: %d cases with the acquisition across the L-STF end and %d of them locked, at least %d and "
                      "%d needed",
                      group.name, straddles, locks, group.straddles, group.locks);
  }
  note("%d of %d cases failed", failed, index);
  return fail_if_errors(env);
}

TestRegistrar r1("recv-dc-ignore-enable", 3000000, test_ignore_enable);
TestRegistrar r2("recv-dc-ignore-dsss-5g", 3000000, test_ignore_dsss_5g);
TestRegistrar r3("recv-dc-loss-dsss", 6000000, test_loss_dsss);
TestRegistrar r4("recv-dc-loss-dropout", 3000000, test_loss_dropout);
TestRegistrar r5("recv-dc-loss-tone", 3000000, test_loss_tone);
TestRegistrar r6("recv-dc-loss-tone-sweep", 6000000, test_loss_tone_sweep);
TestRegistrar r7("recv-dc-ignore-ltf", 10000000, test_ignore_ltf);

}  // namespace
