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

// One reception as seen on p20, for the pending count and the order checks.
struct Closing {
  int64_t lock, close;
  bool abort;
};

// Every reception from `mark` on gets START and tlast on every stream, in order,
// with ABORT exactly when `aborts` says so. Returns the receptions seen on p20.
std::vector<Closing> check_receptions(Env &env, const std::vector<size_t> &marks, const std::vector<bool> &aborts,
                                      const char *phase) {
  std::vector<Closing> seen;
  const int wanted = (int)aborts.size();
  for (size_t s = 0; s < 5; s++) {
    const auto &stream = env.demod.streams[s];
    const int count = (int)(stream.receptions.size() - marks[s]);
    if (count != wanted)
      env.check.error("%s, %s: %d receptions with START for %d locks", phase, stream.name.c_str(), count, wanted);
    int64_t previous_last = -1;
    for (size_t k = marks[s]; k < stream.receptions.size(); k++) {
      const auto &rx = stream.receptions[k];
      const size_t index = k - marks[s];
      const bool abort = index < aborts.size() && aborts[index];
      if (!rx.closed || rx.last_ts < 0)
        env.check.error("%s, %s: reception %d has no tlast", phase, stream.name.c_str(), rx.num);
      else if (rx.abort != abort)
        env.check.error("%s, %s: reception %d closed with ABORT = %d, expected %d", phase, stream.name.c_str(), rx.num,
                        (int)rx.abort, (int)abort);
      if (rx.start_ts < previous_last)
        env.check.error("%s, %s: START of reception %d before the tlast of the one before", phase, stream.name.c_str(),
                        rx.num);
      previous_last = rx.last_ts;
      if (s == 0) seen.push_back({rx.start_ts, rx.last_ts, rx.abort});
    }
  }
  return seen;
}

int64_t closest(const std::vector<int64_t> &cycles) {
  int64_t spacing = -1;
  for (size_t k = 1; k < cycles.size(); k++)
    if (spacing < 0 || cycles[k] - cycles[k - 1] < spacing) spacing = cycles[k] - cycles[k - 1];
  return spacing;
}

// BACK-TO-BACK ABORTS, THEN A RIFS BURST OF SHORT PACKETS
// First every reception is closed by ENABLE = 0 as soon as the state machine
// locks, and the next one locks on the same STF after ENABLE returns. Then
// every lock gets an L-SIG report of a PPDU that has already ended, so rx_end
// follows rx_start at once and RIFS takes the same STF straight to FINE. The
// first fine write of the burst brings the ADC to TA, so the later ones strobe
// no chain and the loop settles on the next sample without a window restart.
std::string test_evq_burst(Env &env, Args &args) {
  const int wanted = args.packets > 0 ? args.packets : 12;
  const int burst = (int)args.number("burst", 16);
  const double dbm = args.number("dbm", -45);
  bring_up(env, [&] {
    env.write_field("MODE", "RIFS_EN", 1);
    env.write_field("FLUSH", "FLUSH", 0);
    env.write_field("RFIC", "SETTLE", (int)args.number("settle", 16));
    env.write_field("WINDOW", "SHORT_WIN", (int)args.number("short_win", 16));
    env.write_field("LOOP", "N", 1);
    env.write_field("LOOP", "DEV", 255);
    // a short correlator window and no template threshold let the detector
    // rise soon after each restart, so the locks come as close as FINE allows
    env.write_field("OFDM", "WIN", (int)args.number("win", 2));
    env.write_field("OFDM", "PLATEAU", (int)args.number("plateau", 1));
    env.write_field("OFDM_X", "XTHRESH", (int)args.number("xthresh", 0));
    env.write_field("RIFS", "WAIT", 0);
    env.write_field("RIFS", "RANGE", 400);
  });
  std::vector<size_t> marks;
  for (auto &stream : env.demod.streams) marks.push_back(stream.receptions.size());

  env.transmit(endless_stf(env, dbm, env.now() + us(1), us(30) * (wanted + burst + 4)));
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
  std::vector<Closing> aborted = check_receptions(env, marks, std::vector<bool>(locks, true), "ENABLE toggles");
  if (locks < wanted) env.check.error("only %d of %d receptions locked", locks, wanted);

  // RIFS burst: a report of an ended PPDU for every lock but the last
  for (size_t s = 0; s < 5; s++) marks[s] = env.demod.streams[s].receptions.size();
  const size_t packets = env.mac.packets.size();
  const uint32_t rifs_before = env.counter(CNT_RIFS), stale_before = env.counter(CNT_STALE);
  std::vector<int64_t> burst_locks;
  int reported = 0, last_num = -1;
  env.on_cycle = [&](Env &e) {
    if (e.state() != ST_OFDM_SIG) return;
    const int num = (int)(e.status() >> 4) & 15;
    if (num == last_num) return;
    last_num = num;
    burst_locks.push_back(e.now());
    if (reported == burst) return;
    Report report;
    report.rx_num = num;
    report.kind = FB_LSIG;
    report.ok = true;
    report.format = FMT_LEGACY;
    report.ppdu_end = e.now();
    report.field_end = e.now();
    e.demod.queue(report);
    reported++;
  };
  env.enable(true);
  const bool closed = env.run_until([&] { return (int)burst_locks.size() > burst; }, us(20) * (burst + 1));
  env.on_cycle = nullptr;
  if (!closed)
    env.check.error("RIFS burst: %d locks of %d, state %s", (int)burst_locks.size(), burst + 1, state_name(env.state()));
  env.enable(false);
  env.run(2 * LATENCY + us(4));
  env.reconcile();

  std::vector<bool> burst_aborts(burst_locks.size(), false);
  if (!burst_aborts.empty()) burst_aborts.back() = true;
  std::vector<Closing> short_packets = check_receptions(env, marks, burst_aborts, "RIFS burst");
  const int ended = (int)(env.mac.packets.size() - packets);
  if (ended != reported) env.check.error("RIFS burst: %d rx_start for %d reports", ended, reported);
  for (size_t i = packets; i < env.mac.packets.size(); i++)
    if (env.mac.packets[i].reason != 0)
      env.check.error("RIFS burst: rx_end of packet %d with reason %d", (int)(i - packets), env.mac.packets[i].reason);
  const uint32_t rifs = env.counter(CNT_RIFS) - rifs_before, stale = env.counter(CNT_STALE) - stale_before;
  if (burst_locks.size() > 1 && rifs != (uint32_t)burst_locks.size() - 1)
    env.check.error("RIFS burst: RIFS counted %u times for %d locks after the first", rifs,
                    (int)burst_locks.size() - 1);
  if (stale) env.check.error("RIFS burst: %u reports counted STALE", stale);

  // LOCK AND CLOSE EVENTS PENDING AT ONCE
  std::vector<int64_t> toggled, rifs_events;
  for (const Closing &rx : aborted) {
    toggled.push_back(rx.lock);
    if (rx.close >= 0) toggled.push_back(rx.close);
  }
  for (const Closing &rx : short_packets) {
    rifs_events.push_back(rx.lock);
    if (rx.close >= 0) rifs_events.push_back(rx.close);
  }
  const int toggled_pending = most_pending(toggled), rifs_pending = most_pending(rifs_events);
  const int pending = std::max(toggled_pending, rifs_pending);
  std::printf("ENABLE toggles: receptions %d, closest locks %lld cycles apart, most events within L - 1 cycles %d\n",
              locks, (long long)closest(lock_cycles), toggled_pending);
  std::printf("RIFS burst: receptions %d, closest locks %lld cycles apart, most events within L - 1 cycles %d\n",
              (int)burst_locks.size(), (long long)closest(burst_locks), rifs_pending);
  std::string spacing;
  for (size_t k = 1; k < burst_locks.size(); k++) spacing += std::to_string(burst_locks[k] - burst_locks[k - 1]) + " ";
  note("RIFS burst lock spacing, cycles: %s", spacing.c_str());
  // Ten is the most the correlator restart allows: five locks and their closes.
  figure("evq_events_pending_at_once", pending, ">=", 10, "");
  if (pending < 10) env.check.error("the bursts kept at most %d events pending, not the ten the restart rule allows", pending);
  return fail_if_errors(env);
}

TestRegistrar evq_burst("evq-burst", 20000000, test_evq_burst);

}  // namespace
