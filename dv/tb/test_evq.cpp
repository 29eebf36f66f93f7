#include <algorithm>
#include <cmath>
#include <cstdio>

#include "tests.h"

namespace {

const double PI = 3.14159265358979323846;
const int64_t LATENCY = 1216;

// Continuous L-STF on every chain at `dbm` per chain. Its tones sit on every
// fourth 312.5 kHz subcarrier, so it repeats every 256 cycles (0.8 us).
Waveform endless_stf(Env &env, double dbm, int64_t start, int64_t cycles) {
  const auto &tones = lstf_tones();
  double energy = 0;
  for (const auto &tone : tones) energy += std::norm(tone);
  const double amplitude = std::sqrt(dbm_to_mw(dbm) / energy);
  std::vector<std::complex<float>> period(256);
  for (int n = 0; n < 256; n++) {
    cplx x = 0;
    for (int k = -26; k <= 26; k++) x += tones[k + 26] * std::polar(1.0, 2.0 * PI * k * n / 1024.0);
    x *= amplitude;
    period[n] = std::complex<float>((float)x.real(), (float)x.imag());
  }
  Waveform wave;
  wave.start = start;
  wave.chain.assign(4, std::vector<std::complex<float>>(cycles));
  for (int c = 0; c < 4; c++) {
    const std::complex<float> turn = std::polar(1.0f, (float)env.gen.uniform(0.0, 2.0 * PI));
    for (int64_t n = 0; n < cycles; n++) wave.chain[c][n] = period[n % 256] * turn;
  }
  return wave;
}

// Largest number of lock and close events whose queue stays overlap, taking
// each event as pending from its time for L - 1 cycles.
int most_pending(std::vector<int64_t> times) {
  std::sort(times.begin(), times.end());
  int most = 0;
  for (size_t i = 0; i < times.size(); i++) {
    int pending = 0;
    for (size_t j = i; j < times.size() && times[j] < times[i] + LATENCY - 1; j++) pending++;
    most = std::max(most, pending);
  }
  return most;
}

// BACK-TO-BACK ABORTS
// Each reception is closed by ENABLE = 0 as soon as the state machine locks,
// and the next one locks on the same STF after ENABLE returns.
std::string test_evq_burst(Env &env, Args &args) {
  const int wanted = args.packets > 0 ? args.packets : 12;
  const double dbm = args.number("dbm", -45);
  bring_up(env, [&] {
    env.write_field("FLUSH", "FLUSH", 0);
    env.write_field("RFIC", "SETTLE", (int)args.number("settle", 16));
    env.write_field("WINDOW", "SHORT_WIN", (int)args.number("short_win", 16));
    env.write_field("LOOP", "N", 1);
    env.write_field("LOOP", "DEV", 255);
    env.write_field("OFDM", "WIN", (int)args.number("win", 8));
    env.write_field("OFDM", "PLATEAU", (int)args.number("plateau", 1));
  });
  std::vector<size_t> marks;
  for (auto &stream : env.demod.streams) marks.push_back(stream.receptions.size());

  env.transmit(endless_stf(env, dbm, env.now() + us(1), us(30) * wanted));
  int locks = 0;
  std::vector<int64_t> lock_cycles;
  int64_t since = env.now();
  for (int i = 0; i < wanted; i++) {
    // only a poll taken after ENABLE returned can show the next lock
    bool locked = env.run_until([&] {
      return !env.trace.empty() && env.trace.back().cycle > since && (env.trace.back().value & 15) == ST_OFDM_SIG;
    }, us(20));
    if (!locked) {
      env.check.error("reception %d: no OFDM lock within 20 us (state %s)", i, state_name(env.state()));
      break;
    }
    locks++;
    lock_cycles.push_back(env.now());
    env.enable(false);
    if (i + 1 < wanted) env.enable(true);
    since = env.now();
  }
  env.run(2 * LATENCY + us(4));
  env.reconcile();

  // every lock gets START and tlast on every stream, in order
  std::vector<int64_t> events;
  for (size_t s = 0; s < 5; s++) {
    const auto &stream = env.demod.streams[s];
    const int seen = (int)(stream.receptions.size() - marks[s]);
    if (seen != locks)
      env.check.error("%s: %d receptions with START for %d locks", stream.name.c_str(), seen, locks);
    int64_t previous_last = -1;
    for (size_t k = marks[s]; k < stream.receptions.size(); k++) {
      const auto &rx = stream.receptions[k];
      if (!rx.closed || rx.last_ts < 0)
        env.check.error("%s: reception %d has no tlast", stream.name.c_str(), rx.num);
      else if (!rx.abort)
        env.check.error("%s: reception %d closed by ENABLE = 0 without ABORT", stream.name.c_str(), rx.num);
      if (rx.start_ts < previous_last)
        env.check.error("%s: START of reception %d before the tlast of the one before", stream.name.c_str(), rx.num);
      previous_last = rx.last_ts;
      if (s == 0) {
        events.push_back(rx.start_ts);
        if (rx.last_ts >= 0) events.push_back(rx.last_ts);
      }
    }
  }

  int64_t spacing = -1;
  for (size_t k = 1; k < lock_cycles.size(); k++)
    if (spacing < 0 || lock_cycles[k] - lock_cycles[k - 1] < spacing) spacing = lock_cycles[k] - lock_cycles[k - 1];
  const int pending = most_pending(events);
  std::printf("receptions %d, closest locks %lld cycles apart, most lock and close events within L - 1 cycles %d\n",
              locks, (long long)spacing, pending);
  figure("evq_events_pending_at_once", pending, ">", 4, "");
  if (locks < wanted) env.check.error("only %d of %d receptions locked", locks, wanted);
  if (pending <= 4) env.check.error("the burst kept at most %d events pending, not past the old depth of four", pending);
  return fail_if_errors(env);
}

TestRegistrar evq_burst("evq-burst", 20000000, test_evq_burst);

}  // namespace
