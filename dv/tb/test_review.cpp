#include <algorithm>
#include <cmath>

#include "directed.h"
#include "tests.h"
#include "test_sweep.h"

using namespace directed;

namespace {

// Idle time of one ED bit, or of the secondary 20 output, inside [from, to).
struct IdleSpan {
  int64_t cycles = 0;
  int64_t first = -1;
  std::string list;  // idle intervals in us from `origin`
};

IdleSpan idle_inside(const Env &env, int64_t from, int64_t to, int64_t origin,
                     const std::function<int(const CcaWord &)> &bit) {
  IdleSpan span;
  int64_t at = from;
  auto add = [&](int64_t begin, int64_t end) {
    char text[48];
    std::snprintf(text, sizeof text, "%.2f-%.2f ", (double)(begin - origin) / CYCLES_PER_US,
                  (double)(end - origin) / CYCLES_PER_US);
    span.list += text;
  };
  int state = bit(cca_at(env, from));
  if (!state) span.first = from;
  for (const CcaEvent &event : env.mac.cca) {
    if (event.cycle <= from) continue;
    if (event.cycle >= to) break;
    CcaWord word;
    word.primary = event.primary;
    word.bitmap = event.bitmap;
    word.sec20 = event.sec20;
    word.sec40 = event.sec40;
    word.sec80 = event.sec80;
    if (!state) {
      span.cycles += event.cycle - at;
      add(at, event.cycle);
    }
    at = event.cycle;
    state = bit(word);
    if (!state && span.first < 0) span.first = event.cycle;
  }
  if (!state) {
    span.cycles += to - at;
    add(at, to);
    if (span.first < 0) span.first = at;
  }
  return span;
}

// ED THROUGH THE GAIN WRITES OF A RECEPTION
// A long 40 MHz PPDU at `dbm` per chain with RFIC.SETTLE at `settle`. Both subchannels stay at
// least 3 dB above ED_THRESH and S20_THRESH, so from one long window after the PPDU start the ED
// bits and the secondary 20 output must read busy until the PPDU ends.
std::string test_review_ed_agc(Env &env, Args &args) {
  bring_up(env);
  const CcaLimits limits = cca_limits();
  const double dbm = args.number("dbm", 5);
  const uint32_t settle = (uint32_t)args.number("settle", 64);
  OperatingChannel op;
  op.bw = 1;
  op.primary = 0;
  env.channel = op;
  if (!env.configure([&] {
        env.write("MODE", directed_mode(1, 1, 0));
        env.write("RFIC", settle);
      }))
    return fail_if_errors(env, "configuration refused");
  wait_quiet(env, 2560 + us(5), us(200));

  PpduSpec spec;
  spec.bw = 1;
  spec.data_symbols = 12;
  spec.sub_dbm.assign(2, dbm - 10 * std::log10(2.0));
  if (spec.sub_dbm[0] < std::max(limits.ed, limits.s20) + 3)
    return fail_if_errors(env, "level too close to the ED thresholds for this check");
  auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, op, env.now() + us(2)));
  const size_t strobes = env.strobes.size();

  // RECEPTION WITH ED_POWER1 READ EVERY 0.1 US
  env.transmit(ppdu);
  int floor_reads = 0;
  int64_t floor_first = -1, floor_last = -1;
  double low = 1e9;
  int64_t low_at = -1;
  int last_state = -1;
  double p20_low = 1e9;
  int64_t p20_low_at = -1;
  std::string states;  // receive states seen, us from the PPDU start
  while (env.now() < ppdu->end + us(2 * limits.window_us)) {
    const int64_t at = env.now();
    const double ed = db_field("ED_POWER1", "ED_DBM", env.read("ED_POWER1"));
    const int state = (int)field_value("RX_STATUS", "STATE", env.read("RX_STATUS"));
    const double p20 = db_field("P20_POWER", "P20_DBM", env.read("P20_POWER"));
    if (at >= ppdu->start && at < ppdu->end && p20 < p20_low) {
      p20_low = p20;
      p20_low_at = at;
    }
    if (state != last_state && at < ppdu->end) {
      char text[48];
      std::snprintf(text, sizeof text, "%s@%.2f ", state_name(state), (double)(at - ppdu->start) / CYCLES_PER_US);
      states += text;
      last_state = state;
    }
    if (at >= ppdu->start + us(limits.window_us) && at < ppdu->end && ed > -512 && ed < low) {
      low = ed;
      low_at = at;
    }
    if (at >= ppdu->start + us(limits.window_us) && at < ppdu->end && ed <= -512) {
      floor_reads++;
      if (floor_first < 0) floor_first = at;
      floor_last = at;
    }
    env.run_until([&] { return env.now() >= at + 32; }, 64);
  }
  env.reconcile();
  PacketResult result;
  result.rx = lock_in(env, ppdu->start - us(1), ppdu->end, false);
  if (result.rx) result.lock_us = (double)(result.rx->t0 - ppdu->start) / CYCLES_PER_US;
  note("lowest ED_POWER1 above -2048 inside the PPDU: %.2f dBm at %.2f us after its start", low,
       (double)(low_at - ppdu->start) / CYCLES_PER_US);
  if (floor_reads)
    note("ED_POWER1 read -2048 (no counted block) %d times inside the PPDU, from %.2f to %.2f us after its start",
         floor_reads, (double)(floor_first - ppdu->start) / CYCLES_PER_US,
         (double)(floor_last - ppdu->start) / CYCLES_PER_US);
  std::string writes;
  for (size_t i = strobes; i < env.strobes.size(); i++)
    if (env.strobes[i].chain == 0 && env.strobes[i].cycle < ppdu->end) {
      char text[32];
      std::snprintf(text, sizeof text, "%.2f ", (double)(env.strobes[i].cycle - ppdu->start) / CYCLES_PER_US);
      writes += text;
    }
  note("gain writes on chain 0, us from the PPDU start: %s", writes.c_str());
  note("receive states read every 0.1 us: %s", states.c_str());
  note("lowest P20_POWER inside the PPDU: %.2f dBm at %.2f us after its start", p20_low,
       (double)(p20_low_at - ppdu->start) / CYCLES_PER_US);
  std::string counts;
  for (int i = 0; i < NUM_COUNTERS; i++) {
    const uint32_t count = env.read(std::string("COUNTER_") + counter_name(i));
    if (count && i < 25) counts += std::string(counter_name(i)) + " " + std::to_string(count) + " ";
  }
  note("event and packet counters since reset: %s", counts.c_str());
  const int64_t from = ppdu->start + us(limits.window_us);
  const int64_t to = ppdu->end;
  note("RFIC.SETTLE %u cycles", settle);
  note("PPDU %.1f dBm, start %lld, end %lld, lock %.3f us", dbm, (long long)ppdu->start, (long long)ppdu->end,
       result.lock_us);

  struct Watch {
    const char *name;
    std::function<int(const CcaWord &)> bit;
  } watches[] = {
      {"ED bit of subchannel 0", [](const CcaWord &w) { return w.bitmap & 1; }},
      {"ED bit of subchannel 1", [](const CcaWord &w) { return (w.bitmap >> 1) & 1; }},
      {"cca_sec20_busy", [](const CcaWord &w) { return w.sec20; }},
  };
  for (const Watch &watch : watches) {
    IdleSpan span = idle_inside(env, from, to, ppdu->start, watch.bit);
    note("%s: idle for %.3f us of the %.3f us checked (%s)", watch.name, (double)span.cycles / CYCLES_PER_US,
         (double)(to - from) / CYCLES_PER_US, span.list.c_str());
    if (span.cycles)
      env.check.error("%s idle for %.3f us from %.3f us after the PPDU start, at %.1f dBm", watch.name,
                      (double)span.cycles / CYCLES_PER_US, (double)(span.first - ppdu->start) / CYCLES_PER_US, dbm);
  }
  return fail_if_errors(env);
}

// STRONG INTERFERER THAT IS NOT A PPDU
// A modulated in-band interferer at `dbm` on a 20 MHz channel for 60 us, with RFIC.SETTLE at
// `settle`. Nothing decodes it, so PD stays clear and the primary busy output rests on ED alone.
// After one long window the ED bit and cca_primary_busy must read busy until the interferer ends.
std::string test_review_ed_interferer(Env &env, Args &args) {
  bring_up(env);
  const CcaLimits limits = cca_limits();
  const double dbm = args.number("dbm", -20);
  const uint32_t settle = (uint32_t)args.number("settle", 64);
  OperatingChannel op;
  op.bw = 0;
  op.primary = 0;
  env.channel = op;
  if (!env.configure([&] {
        env.write("MODE", directed_mode(0, 1, 0));
        env.write("RFIC", settle);
      }))
    return fail_if_errors(env, "configuration refused");
  wait_quiet(env, 2560 + us(5), us(200));

  Interferer spec;
  spec.kind = Interferer::MODULATED;
  spec.freq_hz = 0;
  spec.rate_hz = 10e6;
  spec.power_dbm = dbm;
  const int64_t start = env.now() + us(2);
  const int64_t length = us(60);
  env.transmit(env.gen.interferer(spec, start, length));
  const size_t strobes = env.strobes.size();
  env.run_until([&] { return env.now() >= start + length + us(2); }, length + us(10));
  int writes = 0;
  for (size_t i = strobes; i < env.strobes.size(); i++)
    writes += env.strobes[i].chain == 0 && env.strobes[i].cycle >= start && env.strobes[i].cycle < start + length;
  note("interferer %.1f dBm for 60 us, RFIC.SETTLE %u: %d gain writes on chain 0", dbm, settle, writes);

  const int64_t from = start + us(limits.window_us);
  const int64_t to = start + length;
  struct Watch {
    const char *name;
    std::function<int(const CcaWord &)> bit;
  } watches[] = {
      {"ED bit of the primary", [](const CcaWord &w) { return w.bitmap & 1; }},
      {"cca_primary_busy", [](const CcaWord &w) { return w.primary; }},
  };
  for (const Watch &watch : watches) {
    IdleSpan span = idle_inside(env, from, to, start, watch.bit);
    note("%s: idle for %.3f us of the %.3f us checked (%s)", watch.name, (double)span.cycles / CYCLES_PER_US,
         (double)(to - from) / CYCLES_PER_US, span.list.c_str());
    if (span.cycles)
      env.check.error("%s idle for %.3f us from %.3f us after the interferer start, at %.1f dBm", watch.name,
                      (double)span.cycles / CYCLES_PER_US, (double)(span.first - start) / CYCLES_PER_US, dbm);
  }
  return fail_if_errors(env);
}

TestRegistrar r1("review-ed-agc", 4000000, test_review_ed_agc);
TestRegistrar r2("review-ed-interferer", 4000000, test_review_ed_interferer);

}  // namespace
