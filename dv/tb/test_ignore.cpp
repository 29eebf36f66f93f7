#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "directed.h"
#include "tests.h"

using namespace directed;

namespace {

// IGNORE ends by e + LOSS_HOLD + 16 x SHORT_WIN + 223 for a last packet sample
// in cycle e (interface specification, Ignored packets), 1,759 cycles at reset.
int64_t ignore_bound() {
  const int hold = (int)field_value("LOSS", "LOSS_HOLD", reg("LOSS").reset_value());
  const int window = (int)field_value("WINDOW", "SHORT_WIN", reg("WINDOW").reset_value());
  return hold + 16 * window + 223;
}

struct IgnoreSpan {
  int64_t entry = -1;
  int64_t exit = -1;  // -1 while still in IGNORE
  int next = -1;
};

std::vector<IgnoreSpan> ignore_spans(const Env &env, size_t from) {
  std::vector<IgnoreSpan> spans;
  for (size_t i = from; i < env.trace.size(); i++) {
    const int state = (int)(env.trace[i].value & 15);
    const bool open = !spans.empty() && spans.back().exit < 0;
    if (state == ST_IGNORE && !open) {
      IgnoreSpan span;
      span.entry = env.trace[i].cycle;
      spans.push_back(span);
    } else if (state != ST_IGNORE && open) {
      spans.back().exit = env.trace[i].cycle;
      spans.back().next = state;
    }
  }
  return spans;
}

int64_t listen_after(const Env &env, int64_t from) {
  for (const auto &sample : env.trace)
    if (sample.cycle >= from && (int)(sample.value & 15) == ST_LISTEN) return sample.cycle;
  return -1;
}

double us_of(int64_t cycles) { return (double)cycles / CYCLES_PER_US; }

// Every IGNORE entered from `from` on must be over by the bound after the last
// signal sample at `end` - 1. The RX_STATUS poll gives the last IGNORE sample,
// which must come before the bound. Returns the number of spans seen.
int check_ignore(Env &env, size_t from, int64_t start, int64_t end, const char *what) {
  const std::vector<IgnoreSpan> spans = ignore_spans(env, from);
  const int64_t limit = end - 1 + ignore_bound();
  for (const IgnoreSpan &span : spans) {
    if (span.exit < 0) {
      env.check.error("%s: IGNORE entered %.2f us after the signal start still held %.2f us after the signal ended, "
                      "bound %.2f us",
                      what, us_of(span.entry - start), us_of(env.now() - end), us_of(limit - end));
      continue;
    }
    int64_t last = span.entry;
    for (const auto &sample : env.trace)
      if (sample.cycle >= span.entry && sample.cycle < span.exit) last = sample.cycle;
    note("%s: IGNORE from %.2f to %.2f us after the signal start (%.2f us), left for %s %.2f us after its end, "
         "bound %.2f us",
         what, us_of(span.entry - start), us_of(span.exit - start), us_of(span.exit - span.entry), state_name(span.next),
         us_of(span.exit - end), us_of(limit - end));
    if (last >= limit)
      env.check.error("%s: IGNORE still held %.2f us after the signal ended, bound %.2f us", what, us_of(last - end),
                      us_of(limit - end));
  }
  if (!spans.empty() && spans.back().exit >= 0) {
    const int64_t ready = listen_after(env, std::max(spans.back().exit, end));
    if (ready >= 0) note("%s: LISTEN %.2f us after the signal end", what, us_of(ready - end));
  }
  return (int)spans.size();
}

// SIG FAILURE ON A STRONG PACKET, THEN A WEAK ONE
// A legacy PPDU whose L-SIG the demodulator does not find, at each level, and
// a -80 dBm legacy PPDU 16 us after its end. IGNORE_MAX stays at its reset value.
std::string test_ignore_strong(Env &env, Args &) {
  const double levels[] = {-20.0, 0.0, 5.0};
  for (double dbm : levels) {
    bring_up(env);
    char what[64];
    std::snprintf(what, sizeof what, "%+.0f dBm SIG failure", dbm);
    const size_t from = env.trace.size();
    const uint32_t fails = env.counter(CNT_SIG_FAIL);
    auto strong = legacy(env, dbm, env.now() + us(2), 20);
    strong->reports[0].ok = false;
    auto weak = legacy(env, -80, strong->end + us(16), 2);
    env.transmit(strong);
    PacketResult result = receive(env, weak, us(12));

    if (!lock_in(env, strong->start - us(1), strong->end, false))
      env.check.error("%s: strong packet not locked, so its L-SIG was never reported", what);
    if (env.counter(CNT_SIG_FAIL) != fails + 1)
      env.check.error("%s: SIG_FAIL counted %u times", what, env.counter(CNT_SIG_FAIL) - fails);
    if (check_ignore(env, from, strong->start, strong->end, what) == 0)
      env.check.error("%s: no IGNORE after the failed L-SIG", what);
    if (!result.rx)
      env.check.error("%s: -80 dBm packet 16 us after the end not locked (state %s at its end)", what,
                      state_name(env.state_at(weak->end)));
    else if (!result.rx_start || result.reason != 0)
      env.check.error("%s: -80 dBm packet locked at %.2f us without a normal rx_start and rx_end", what,
                      result.lock_us);
    note("%s: -80 dBm packet %s, lock %.2f us", what, result.rx ? "locked" : "not locked", result.lock_us);
  }
  return fail_if_errors(env);
}

// CAPTURE OUT OF IGNORE
// A -70 dBm legacy PPDU whose L-SIG is not found holds IGNORE, and a -10 dBm
// PPDU that saturates starts 40 us into it, long after the lock deadline of the
// first acquisition. The saturation edge starts an acquisition with its own
// deadline, so the strong PPDU is received normally.
std::string test_ignore_capture(Env &env, Args &) {
  bring_up(env);
  const uint32_t late = env.counter(CNT_LOCK_LATE), fails = env.counter(CNT_SIG_FAIL);
  auto weak = legacy(env, -70, env.now() + us(2), 30);
  weak->reports[0].ok = false;
  auto strong = legacy(env, -10, weak->start + us(40), 3);
  env.transmit(weak);
  PacketResult result = receive(env, strong, us(12));

  const int before = env.state_at(strong->start - 1);
  if (before != ST_IGNORE)
    env.check.error("state %s at the start of the -10 dBm PPDU, expected IGNORE", state_name(before));
  if (env.counter(CNT_SIG_FAIL) != fails + 1)
    env.check.error("SIG_FAIL counted %u times for the -70 dBm PPDU", env.counter(CNT_SIG_FAIL) - fails);
  if (env.counter(CNT_LOCK_LATE) != late)
    env.check.error("LOCK_LATE counted %u times", env.counter(CNT_LOCK_LATE) - late);
  if (!result.rx) return fail_if_errors(env, "-10 dBm PPDU not captured out of IGNORE");
  if (!result.rx_start || result.reason != 0)
    env.check.error("-10 dBm PPDU locked at %.2f us without a normal rx_start and rx_end", result.lock_us);
  figure("ignore_capture_lock_us", result.lock_us, "<=", 4.8, "us");
  if (result.lock_us > 4.8) env.check.error("-10 dBm PPDU locked %.3f us after its start, limit 4.8 us", result.lock_us);
  note("-10 dBm PPDU captured out of IGNORE, lock %.3f us", result.lock_us);
  return fail_if_errors(env);
}

// HOW LONG EVERY IGNORE LASTS
// Each cause of IGNORE from a fresh reset, with IGNORE_MAX at its reset value.
// An IGNORE still held `--observe_us` after the signal ended is not followed further.
struct Cause {
  const char *name;
  int band;
  double dbm;
  enum Kind { SIG_FAIL, SIG_TIMEOUT, WATCHDOG, DSSS_5G } kind;
};

// Above 20 MHz (--bw=1..3) every cause runs in 5 GHz on a primary drawn from
// the seed, and each PPDU is a non-HT duplicate of the operating width at the
// level given in total.
std::string test_ignore_bound(Env &env, Args &args) {
  const double observe_us = args.number("observe_us", 100);
  const int bw = (int)args.number("bw", 0);
  const Cause causes[] = {
      {"SIG failure at -20 dBm", 0, -20, Cause::SIG_FAIL},
      {"SIG failure at -60 dBm", 0, -60, Cause::SIG_FAIL},
      {"SIG timeout at -20 dBm", 0, -20, Cause::SIG_TIMEOUT},
      {"watchdog on a -20 dBm noise burst", 1, -20, Cause::WATCHDOG},
      {"5 GHz DSSS at -20 dBm", 1, -20, Cause::DSSS_5G},
  };
  for (const Cause &cause : causes) {
    env.channel = OperatingChannel();
    env.channel.bw = bw;
    if (bw > 0) env.channel.primary = env.gen.pick(0, (1 << bw) - 1);
    const int band = bw > 0 ? 1 : cause.band;
    bring_up(env, [&] { env.write("MODE", directed_mode(bw, band, env.channel.primary)); });
    note("%s: W=%d MHz, %s GHz, primary %d", cause.name, 20 << bw, band ? "5" : "2.4", env.channel.primary);
    const size_t from = env.trace.size();
    uint32_t before[NUM_COUNTERS];
    env.counters(before);
    int64_t start = 0, end = 0;
    int counter = CNT_SIG_FAIL;
    if (cause.kind == Cause::WATCHDOG) {
      // White noise over the whole ADC band has no 0.8 us period and no Barker
      // code, so detect is followed by no lock and the watchdog expires.
      start = env.now() + us(2);
      end = start + us(60);
      Waveform burst;
      burst.start = start;
      burst.chain.assign(4, std::vector<std::complex<float>>(end - start));
      std::normal_distribution<double> normal(0.0, std::sqrt(dbm_to_mw(cause.dbm) / 2.0));
      for (auto &chain : burst.chain)
        for (auto &x : chain) x = std::complex<float>((float)normal(env.gen.rng()), (float)normal(env.gen.rng()));
      env.transmit(burst);
      counter = CNT_WATCHDOG;
    } else if (cause.kind == Cause::DSSS_5G) {
      PpduSpec spec;
      spec.format = FMT_DSSS;
      spec.power_dbm = cause.dbm;
      spec.data_symbols = 4;
      auto ppdu = std::make_shared<Ppdu>(env.gen.dsss(spec, env.channel, env.now() + us(2)));
      start = ppdu->start;
      end = ppdu->end;
      env.transmit(ppdu);
      counter = CNT_DSSS_5G;
    } else {
      auto ppdu = legacy(env, cause.dbm, env.now() + us(2), 20, true, bw);
      if (cause.kind == Cause::SIG_FAIL) ppdu->reports[0].ok = false;
      else ppdu->reports.clear();
      start = ppdu->start;
      end = ppdu->end;
      env.transmit(ppdu);
      counter = cause.kind == Cause::SIG_FAIL ? CNT_SIG_FAIL : CNT_TIMEOUT;
    }
    bool entered = false;
    env.run_until([&] {
      entered |= env.state() == ST_IGNORE;
      if (env.now() < end) return false;
      return env.now() >= end + us(observe_us) || (entered && env.state() == ST_LISTEN);
    }, end + us(observe_us) - env.now() + 1);
    if (env.state() == ST_LISTEN) env.run(us(2));
    uint32_t after[NUM_COUNTERS];
    env.counters(after);
    const uint32_t count = after[counter] - before[counter];
    std::string counts;
    for (int i = 0; i < NUM_COUNTERS; i++)
      if (after[i] != before[i] && i < CNT_OVF0) counts += std::string(counter_name(i)) + " " + std::to_string(after[i] - before[i]) + " ";
    note("%s: counted %s", cause.name, counts.c_str());
    if (count == 0) env.check.error("%s: %s not counted, the cause was not produced", cause.name, counter_name(counter));
    if (check_ignore(env, from, start, end, cause.name) == 0)
      env.check.error("%s: no IGNORE entered", cause.name);
  }
  return fail_if_errors(env);
}

TestRegistrar strong("ignore-strong", 3000000, test_ignore_strong);
TestRegistrar bound("ignore-bound", 4000000, test_ignore_bound);
TestRegistrar capture("ignore-capture", 1000000, test_ignore_capture);

}  // namespace
