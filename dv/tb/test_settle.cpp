#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "directed.h"
#include "tests.h"

using namespace directed;

namespace {

// Interface specification, RFIC gain port, Lock latency
const double LOCK_LIMIT_US = 4.8;
const double STRONG_LIMIT_US = 6.3;
const int SETTLE_RESET = 64;
const int LOCK_DEADLINE = 2048;  // cycles from the decision that began the acquisition
const int COARSE_TO_STROBE = 2;  // decision to the strobe of a coarse step
const int64_t LSTF = 2560;
const int64_t MIN_STF = 512;  // L-STF the demodulator needs after the lock

// Interface specification, Ignored packets, plus INIT and its settle
int64_t listen_bound(int settle) {
  const int hold = (int)field_value("LOSS", "LOSS_HOLD", reg("LOSS").reset_value());
  const int window = (int)field_value("WINDOW", "SHORT_WIN", reg("WINDOW").reset_value());
  return hold + 16 * window + 227 + std::max(settle, 1);
}

int64_t state_after(const Env &env, int64_t from, int state) {
  for (const auto &sample : env.trace)
    if (sample.cycle >= from && (int)(sample.value & 15) == state) return sample.cycle;
  return -1;
}

struct SettleCase {
  int bw = 0;
  int settle = 0;
  std::vector<double> sub_dbm;
  double base_us = LOCK_LIMIT_US;
  std::string label;
};

// One PPDU: the lock comes within the base limit plus the settle excess of every
// gain write before it, or, only where that limit lies past 6.4 us, the packet is
// not received and LISTEN follows in time. LOCK_LATE counts it, or WATCHDOG when
// the L-STF ended inside the settles and nothing was detected, or SIG_FAIL when
// it locked inside the deadline but too late for the demodulator.
// Returns true when the case met its criteria.
bool run_case(Env &env, const SettleCase &c, bool &abandoned) {
  abandoned = false;
  OperatingChannel op;
  op.bw = c.bw;
  op.primary = 0;
  env.channel = op;
  env.rfic.settle_cycles = c.settle;
  if (!env.configure([&] {
        env.write("MODE", directed_mode(c.bw, 1, 0));
        env.write("RFIC", (uint32_t)c.settle);
      })) {
    env.check.error("%s: configuration refused", c.label.c_str());
    return false;
  }
  if (!wait_quiet(env, 2560 + us(5), us(300))) {
    env.check.error("%s: no quiet LISTEN before the packet (state %s)", c.label.c_str(), state_name(env.state()));
    return false;
  }

  PpduSpec spec;
  spec.bw = c.bw;
  spec.data_symbols = 1;
  spec.sub_dbm = c.sub_dbm;
  spec.channel.taps = 4;
  spec.channel.spread_ns = 40;
  spec.channel.tap_spacing_ns = 25;
  spec.channel.cfo_hz = env.gen.uniform(-100e3, 100e3);
  auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, op, env.now() + us(1) + env.gen.pick(0, 319)));
  const size_t strobes = env.strobes.size();
  uint32_t before[NUM_COUNTERS], after[NUM_COUNTERS];
  env.counters(before);
  // long enough for a late lock to reach its SIG failure, IGNORE and LISTEN
  PacketResult result = receive(env, ppdu, std::max<int64_t>(us(8), listen_bound(c.settle) + us(1)) + us(12));
  env.counters(after);
  const uint32_t late = after[CNT_LOCK_LATE] - before[CNT_LOCK_LATE];
  const uint32_t watchdog = after[CNT_WATCHDOG] - before[CNT_WATCHDOG];
  const uint32_t sig_fail = after[CNT_SIG_FAIL] - before[CNT_SIG_FAIL];
  const uint32_t starts = after[CNT_RX_START] - before[CNT_RX_START];
  std::string counts;
  for (int i = 0; i < NUM_COUNTERS; i++)
    if (after[i] != before[i] && (i < CNT_OVF0 || i > CNT_INVALID0 + 3))
      counts += std::string(counter_name(i)) + " " + std::to_string(after[i] - before[i]) + " ";

  // gain writes at the RFIC port before the lock, or over the packet when none came
  const int64_t until = result.rx ? result.rx->t0 : ppdu->end;
  int writes = 0;
  int64_t first_coarse = -1;
  const int step1_index = (int)field_value("STEP1", "INDEX", reg("STEP1").reset_value());
  const int step1_lna = (int)field_value("STEP1", "LNA", reg("STEP1").reset_value());
  for (size_t i = strobes; i < env.strobes.size(); i++) {
    const Strobe &s = env.strobes[i];
    if (s.chain != 0 || s.cycle < ppdu->start || s.cycle > until) continue;
    if (writes == 0 && s.index == step1_index && s.lna == step1_lna) first_coarse = s.cycle;
    writes++;
  }
  const double limit = c.base_us + writes * std::max(0, c.settle - SETTLE_RESET) / (double)CYCLES_PER_US;
  const bool may_fail = limit > (LSTF - MIN_STF) / (double)CYCLES_PER_US;
  const bool lock_too_late = result.rx && result.rx->t0 - ppdu->start > LSTF - MIN_STF;

  bool ok = true;
  std::string outcome;
  if (result.rx && !(lock_too_late && may_fail)) {
    outcome = "locked";
    if (result.lock_us > limit) {
      ok = false;
      env.check.error("%s: lock after %.3f us, limit %.3f us (%d gain writes)", c.label.c_str(), result.lock_us, limit,
                      writes);
    }
    if (result.rx->t0 - ppdu->start > LSTF - MIN_STF) {
      ok = false;
      env.check.error("%s: lock %.3f us after the L-STF start leaves less than %.1f us of it", c.label.c_str(),
                      result.lock_us, MIN_STF / (double)CYCLES_PER_US);
    }
    if (first_coarse >= 0 && result.rx->t0 - (first_coarse - COARSE_TO_STROBE) > LOCK_DEADLINE) {
      ok = false;
      env.check.error("%s: lock %lld cycles after the acquisition began, deadline %d", c.label.c_str(),
                      (long long)(result.rx->t0 - (first_coarse - COARSE_TO_STROBE)), LOCK_DEADLINE);
    }
    if (!result.rx_start || result.reason != 0) {
      ok = false;
      env.check.error("%s: locked but not received normally (rx_start %d reason %d)", c.label.c_str(), result.rx_start,
                      result.reason);
    }
    if (late) {
      ok = false;
      env.check.error("%s: locked, yet LOCK_LATE counted %u", c.label.c_str(), late);
    }
  } else {
    // a lock too late for the demodulator, inside the deadline, is lost at its SIG
    abandoned = true;
    const uint32_t lost = lock_too_late ? sig_fail : 0;
    const int64_t ignore = state_after(env, ppdu->start, ST_IGNORE);
    const int64_t listen = state_after(env, std::max(ppdu->end, ignore), ST_LISTEN);
    const int64_t bound = std::max(ppdu->end - 1, ignore) + listen_bound(c.settle);
    char text[128];
    std::snprintf(text, sizeof text, "not received, LOCK_LATE %u WATCHDOG %u SIG_FAIL %u, LISTEN %+.2f us after the end",
                  late, watchdog, lost, listen < 0 ? -1.0 : (listen - ppdu->end) / (double)CYCLES_PER_US);
    outcome = text;
    if (!may_fail) {
      ok = false;
      env.check.error("%s: not locked, though the limit %.3f us lies inside the deadline (%d gain writes)",
                      c.label.c_str(), limit, writes);
    }
    if (late + watchdog + lost != 1 || (lock_too_late && lost != 1)) {
      ok = false;
      env.check.error("%s: not received, LOCK_LATE counted %u, WATCHDOG %u and SIG_FAIL %u, expected one of them once",
                      c.label.c_str(), late, watchdog, sig_fail);
    }
    if (ignore < 0) {
      ok = false;
      env.check.error("%s: not locked and no IGNORE entered", c.label.c_str());
    }
    if (result.rx_start || starts) {
      ok = false;
      env.check.error("%s: rx_start for a packet that was not received", c.label.c_str());
    }
    for (const StreamMonitor &stream : env.demod.streams)
      for (const StreamReception &rx : stream.receptions)
        if (!lock_too_late && rx.start_ts >= ppdu->start && rx.start_ts < ppdu->end) {
          ok = false;
          env.check.error("%s: %s START at %.2f us for a packet that was not locked", c.label.c_str(),
                          stream.name.c_str(), (rx.start_ts - ppdu->start) / (double)CYCLES_PER_US);
        }
    if (listen < 0 || listen > bound) {
      ok = false;
      env.check.error("%s: LISTEN %s, bound %.2f us after the packet end", c.label.c_str(),
                      listen < 0 ? "not reached" : "late", (bound - ppdu->end) / (double)CYCLES_PER_US);
    }
  }
  std::printf("CASE %-26s lock %7.3f us  writes %d  limit %6.3f us  %s  %s\n", c.label.c_str(), result.lock_us, writes,
              limit, outcome.c_str(), ok ? "met" : "MISSED");
  note("%s: counted %s", c.label.c_str(), counts.c_str());
  return ok;
}

std::string label(int bw, int settle, double dbm) {
  char text[64];
  std::snprintf(text, sizeof text, "W=%d SETTLE %d %.0f dBm", 20 << bw, settle, dbm);
  return text;
}

const int SETTLES[] = {0, SETTLE_RESET, 192, 256, 640, 1023};

// LOCK WITH LONG SETTLE COUNTS
// One legacy PPDU of the operating width per case, with RFIC.SETTLE and the RFIC
// model's settle time equal: -82 and -50 dBm in every 20 MHz part, and -10 dBm
// in all, the top of the acceptance range. Each case starts from a swap, so an
// IGNORE left by the case before cannot hold the next one.
std::string test_lock_settle(Env &env, Args &args) {
  const int bw = (int)args.number("bw", 0);
  const int parts = 1 << bw;
  bring_up(env);
  int cases = 0, missed = 0, abandoned = 0;
  for (int settle : SETTLES) {
    for (double dbm : {-82.0, -50.0, -10.0}) {
      SettleCase c;
      c.bw = bw;
      c.settle = settle;
      const double part = dbm == -10.0 ? dbm - 10.0 * std::log10((double)parts) : dbm;
      c.sub_dbm.assign(parts, part);
      c.label = label(bw, settle, dbm);
      bool dropped = false;
      cases++;
      missed += !run_case(env, c, dropped);
      abandoned += dropped;
    }
  }
  figure("lock_settle_cases_missed", missed, "<=", 0, "");
  note("W=%d: %d cases, %d not received, %d missed", 20 << bw, cases, abandoned, missed);
  return fail_if_errors(env);
}

// STRONG 160 MHZ PPDU
// Every 20 MHz part at -10 dBm, -1 dBm in all, above the acceptance range. It
// clips at coarse step 2 only now and then, so its own limit allows the third
// coarse step to come at the end of the step 2 measurement window.
std::string test_lock_strong(Env &env, Args &) {
  bring_up(env);
  int cases = 0, missed = 0, abandoned = 0;
  for (int settle : SETTLES) {
    SettleCase c;
    c.bw = 3;
    c.settle = settle;
    c.sub_dbm.assign(8, -10.0);
    c.base_us = STRONG_LIMIT_US;
    c.label = label(3, settle, -1.0);
    bool dropped = false;
    cases++;
    missed += !run_case(env, c, dropped);
    abandoned += dropped;
  }
  figure("lock_settle_strong_cases_missed", missed, "<=", 0, "");
  note("-1 dBm at 160 MHz: %d cases, %d not received, %d missed", cases, abandoned, missed);
  return fail_if_errors(env);
}

TestRegistrar settle("lock-settle", 10000000, test_lock_settle);
TestRegistrar strong("lock-settle-strong", 5000000, test_lock_strong);

}  // namespace
