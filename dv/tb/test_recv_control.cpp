#include <algorithm>
#include <array>
#include <climits>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "directed.h"
#include "tests.h"

namespace {

using namespace directed;

const uint32_t RIFS_EN = 1u << 12;

// COUNTER DELTAS
struct Counts {
  std::array<uint32_t, NUM_COUNTERS> value{};
};

Counts read_counts(Env &env) {
  Counts counts;
  env.counters(counts.value.data());
  return counts;
}

std::array<uint32_t, NUM_COUNTERS> counts_since(Env &env, const Counts &before, const char *what) {
  Counts after = read_counts(env);
  std::array<uint32_t, NUM_COUNTERS> delta{};
  std::string moved;
  for (int i = 0; i < NUM_COUNTERS; i++) {
    delta[i] = after.value[i] - before.value[i];
    if (delta[i] && (i < CNT_OVF0 || i >= CNT_REFUSED))
      moved += std::string(counter_name(i)) + "+" + std::to_string(delta[i]) + " ";
  }
  note("%s: counters %s", what, moved.c_str());
  return delta;
}

void expect_count(Env &env, const std::array<uint32_t, NUM_COUNTERS> &delta, int counter, uint32_t want,
                  const char *what) {
  if (delta[counter] != want)
    env.check.error("%s: %s +%u, expected +%u", what, counter_name(counter), delta[counter], want);
}

// STATUS TRACE
// The poll reads RX_STATUS every second cycle, so a state entered in cycle c is first seen in c or c + 1.
struct StateSpan {
  int64_t first = -1, last = -1;  // first and last samples in the state
  int next = -1;                  // state of the first sample after `last`
  int64_t next_at = -1;
};

StateSpan span_of(const Env &env, int64_t from, int state) {
  StateSpan span;
  for (const StatusSample &sample : env.trace) {
    if (sample.cycle < from) continue;
    const int seen = (int)(sample.value & 15);
    if (span.first < 0) {
      if (seen == state) span.first = span.last = sample.cycle;
      continue;
    }
    if (seen != state) {
      span.next = seen;
      span.next_at = sample.cycle;
      break;
    }
    span.last = sample.cycle;
  }
  return span;
}

int64_t first_sample(const Env &env, int64_t from, const std::function<bool(uint32_t)> &accept) {
  for (const StatusSample &sample : env.trace)
    if (sample.cycle >= from && accept(sample.value)) return sample.cycle;
  return -1;
}

int strobe_cycles(const Env &env, int64_t from, int64_t to) {
  int count = 0;
  int64_t last = -1;
  for (const Strobe &strobe : env.strobes)
    if (strobe.cycle >= from && strobe.cycle <= to && strobe.cycle != last) {
      count++;
      last = strobe.cycle;
    }
  return count;
}

const MacPacket *packet_after(const Env &env, size_t mark, int64_t from) {
  for (size_t i = mark; i < env.mac.packets.size(); i++)
    if (env.mac.packets[i].start >= from) return &env.mac.packets[i];
  return nullptr;
}

void settle_down(Env &env, const char *what) {
  if (!wait_quiet(env, us(6), us(400))) env.check.error("%s: LISTEN not reached after the case", what);
}

// The waveform goes on air as a plain wave, so it can be cut at the lock. False when no lock came.
bool send_to_lock(Env &env, const std::shared_ptr<Ppdu> &ppdu, const char *what) {
  env.demod.air.push_back(ppdu);
  env.transmit(ppdu->wave);
  if (wait_state(env, [](int s) { return s == ST_OFDM_SIG; }, us(12))) return true;
  env.check.error("%s: PPDU not locked", what);
  env.stop_waves(env.now());
  settle_down(env, what);
  return false;
}

// SATURATION INSIDE AN OPEN ACQUISITION
// A tone 1.7 MHz off the primary centre is detected and held in CLASSIFY from the exit from LISTEN
// in cycle a. It stops 1,500 to 3,000 cycles later, and 100 to 1,000 cycles after that a legacy PPDU
// at -35 to -20 dBm saturates the fine gain. Coarse step 1 restarts the lock deadline, so the PPDU
// must lock within 6.4 us of its start and be received, with no LOCK_LATE. Its lock must lie past
// the deadline of the tone's acquisition, with no state outside COARSE, FINE and CLASSIFY from a
// to the lock, so that only the restart lets it lock. The lock latency target of 4.8 us for 99%
// of PPDUs applies as in top-lock.
std::string test_sat_restart(Env &env, Args &args) {
  const int packets = args.packets > 0 ? args.packets : 12;
  const int64_t deadline = reset_field("LOCK_TIME", "DEADLINE") + 1;
  Stats lock_times;
  bring_up(env);
  for (int k = 0; k < packets; k++) {
    char what[96];
    const double tone_dbm = env.gen.uniform(-66, -58);
    const int64_t stop_after = env.gen.pick(1500, 3000);
    const int64_t gap = env.gen.pick(100, 1000);
    const double dbm = env.gen.uniform(-35, -20);
    std::snprintf(what, sizeof what, "packet %d (tone %.1f dBm, stop a + %lld, PPDU %.1f dBm %lld later)", k, tone_dbm,
                  (long long)stop_after, dbm, (long long)gap);
    const size_t mark = env.mac.packets.size();
    const Counts before = read_counts(env);
    const int64_t tone_start = env.now() + us(2);
    const double offset_hz = env.channel.sub_center_hz(env.channel.primary) + 1.7e6;
    env.transmit(env.gen.tone(offset_hz, tone_dbm, tone_start, us(40)));

    // exit from LISTEN on the tone
    if (!wait_state(env, [](int s) { return s == ST_FINE || s == ST_COARSE; }, us(20))) {
      env.check.error("%s: tone never acquired", what);
      env.stop_waves(env.now());
      settle_down(env, what);
      continue;
    }
    const int64_t a = env.now() - 2;
    if (env.state() != ST_FINE) env.check.error("%s: tone acquired through %s, expected FINE", what, state_name(env.state()));
    const int64_t stop = a + stop_after;
    env.stop_waves(stop);
    auto ppdu = legacy(env, dbm, stop + gap, 2, true);
    env.transmit(ppdu);
    env.run_until([&] { return env.now() >= ppdu->start; }, ppdu->start - env.now() + 1);
    if (env.state() != ST_CLASSIFY)
      env.check.error("%s: tone not held in CLASSIFY at the PPDU start (%s)", what, state_name(env.state()));
    env.run_until([&] { return env.now() > ppdu->end + us(12); }, ppdu->end + us(20) - env.now());
    env.reconcile();

    const EnableReception *rx = lock_in(env, ppdu->start - us(1), ppdu->end, false);
    const StateSpan coarse = span_of(env, ppdu->start, ST_COARSE);
    const MacPacket *packet = packet_after(env, mark, ppdu->start);
    const double lock_us = rx ? (double)(rx->t0 - ppdu->start) / CYCLES_PER_US : -1.0;
    note("%s: acquisition a %lld, PPDU %lld, COARSE from %lld, lock %lld (%.3f us), rx_start %lld reason %d", what,
         (long long)a, (long long)ppdu->start, (long long)coarse.first, rx ? (long long)rx->t0 : -1LL, lock_us,
         packet ? (long long)packet->start : -1LL, packet ? packet->reason : -1);
    if (coarse.first < 0 || coarse.first > ppdu->start + us(2))
      env.check.error("%s: the PPDU did not take a coarse step within 2 us of its start", what);
    if (!rx) env.check.error("%s: PPDU not locked", what);
    else if (!figure("recv_sat_restart_lock_us", lock_us, "<=", 6.4, "us"))
      env.check.error("%s: lock %.3f us after the PPDU start", what, lock_us);
    if (rx) {
      lock_times.add(lock_us);
      if (rx->t0 - a <= deadline)
        env.check.error("%s: lock %lld cycles after a, inside the deadline of the tone's acquisition", what,
                        (long long)(rx->t0 - a));
      for (const StatusSample &sample : env.trace) {
        if (sample.cycle < a + 2 || sample.cycle >= rx->t0) continue;
        const int seen = (int)(sample.value & 15);
        if (seen != ST_COARSE && seen != ST_FINE && seen != ST_CLASSIFY) {
          env.check.error("%s: %s at %lld between the exit from LISTEN and the lock", what, state_name(seen),
                          (long long)sample.cycle);
          break;
        }
      }
    }
    if (!packet || packet->reason != 0) env.check.error("%s: PPDU not received with a normal rx_end", what);
    std::array<uint32_t, NUM_COUNTERS> delta = counts_since(env, before, what);
    expect_count(env, delta, CNT_LOCK_LATE, 0, what);
    expect_count(env, delta, CNT_LEGACY, 1, what);
    expect_count(env, delta, CNT_RX_START, 1, what);
    expect_count(env, delta, CNT_RX_ABORT, 0, what);
    settle_down(env, what);
  }
  if (lock_times.size() &&
      !figure("recv_sat_restart_within_4.8us", lock_times.fraction_at_most(4.8), ">=", 0.99, ""))
    env.check.error("%zu locks, %.3f of them within 4.8 us", lock_times.size(), lock_times.fraction_at_most(4.8));
  return fail_if_errors(env);
}

// RIFS EXIT
// After the rx_end in cycle end, RIFS must be entered within 4 cycles and left for INIT with no gain
// write from the end up to that INIT. RIFS is entered in the rx_end cycle and the wait runs out
// RIFS.WAIT cycles later. An update out of range sends it to INIT only from the RIFS_WIN-th update
// after the wait, and RIFS ends at most RIFS_WIN + W + 12 updates after the wait, or on the first
// clean update (32W + 448 cycles after the end) when that is later. INIT follows the deciding
// update by one cycle and the poll sees it up to one cycle later.
struct RifsExit {
  StateSpan rifs;
  int64_t init_at;
  int writes;
};

struct RifsTiming {
  int wait = 0, window = 1, short_win = 16;
};

RifsExit expect_rifs_to_init(Env &env, int64_t end, const RifsTiming &timing, const char *what) {
  RifsExit result;
  result.rifs = span_of(env, end, ST_RIFS);
  result.init_at = first_sample(env, end, [](uint32_t v) { return (v & 15) == ST_INIT || (v & 15) == ST_SETTLE; });
  result.writes = strobe_cycles(env, end, result.init_at >= 0 ? result.init_at - 2 : env.now());
  if (result.rifs.first < 0 || result.rifs.first > end + 4) env.check.error("%s: RIFS not entered at the end", what);
  if (result.rifs.next != ST_INIT && result.rifs.next != ST_SETTLE)
    env.check.error("%s: RIFS left for %s, expected INIT", what,
                    result.rifs.next >= 0 ? state_name(result.rifs.next) : "-");
  if (result.writes) env.check.error("%s: %d gain writes after the end before INIT", what, result.writes);

  const int window = std::max(timing.window, 1), w = std::min(std::max(timing.short_win, 4), 32);
  const int64_t earliest = timing.wait + 16 * (window - 1) + 1;
  const int64_t latest = std::max<int64_t>(timing.wait + 16 * (window + w + 12), 32 * w + 448 + 15) + 2;
  if (result.init_at >= 0 && (result.init_at - end < earliest || result.init_at - end > latest))
    env.check.error("%s: INIT seen %lld cycles after the end, RIFS rule gives %lld to %lld", what,
                    (long long)(result.init_at - end), (long long)earliest, (long long)latest);
  return result;
}

// RIFS PAIR OUTSIDE RANGE, STRONGER SIDE
// RANGE drawn from 4 to 12 dB, a legacy PPDU at -80 to -65 dBm and a second one RANGE + 3 to 8 dB
// stronger 2 us after its end, both through the multipath channel. No RIFS match may be taken on the
// window that fills with the second PPDU: RIFS not counted, RIFS left for INIT within the RIFS rule
// and no gain write from the first end to that INIT. The second PPDU must then be acquired from
// LISTEN and locked.
std::string test_rifs_range(Env &env, Args &args) {
  const int packets = args.packets > 0 ? args.packets : 10;
  bring_up(env);
  for (int k = 0; k < packets; k++) {
    char what[96];
    const int range_q = env.gen.pick(16, 48);
    const double first_dbm = env.gen.uniform(-80, -65);
    const double second_dbm = first_dbm + range_q / 4.0 + env.gen.uniform(3, 8);
    std::snprintf(what, sizeof what, "pair %d (RANGE %.2f dB, %.1f then %.1f dBm)", k, range_q / 4.0, first_dbm,
                  second_dbm);
    if (!env.configure([&] {
          env.write("MODE", directed_mode(0, 0, 0, RIFS_EN));
          env.write("RIFS", field_insert("RIFS", "RANGE", reg("RIFS").reset_value(), (uint32_t)range_q));
        }))
      return fail_if_errors(env, "configuration refused");
    wait_quiet(env, 2560 + us(5), us(200));
    auto first = legacy(env, first_dbm, env.now() + us(2), 3, true);
    auto second = legacy(env, second_dbm, first->end + us(2), 3, true);
    const size_t mark = env.mac.packets.size();
    const Counts before = read_counts(env);
    env.transmit(first);
    env.transmit(second);
    env.run_until([&] { return env.now() > second->end + us(12); }, second->end + us(30) - env.now());
    env.reconcile();

    const MacPacket *a = packet_after(env, mark, first->start);
    if (!a || a->reason != 0 || a->end < 0) {
      env.check.error("%s: first PPDU not received with a normal rx_end", what);
      settle_down(env, what);
      continue;
    }
    const EnableReception *rx = lock_in(env, second->start - us(1), second->end, false);
    RifsTiming timing;
    timing.wait = reset_field("RIFS", "WAIT");
    timing.window = reset_field("SAMPLES", "RIFS_WIN");
    timing.short_win = reset_field("WINDOW", "SHORT_WIN");
    const RifsExit exit = expect_rifs_to_init(env, a->end, timing, what);
    const StateSpan &rifs = exit.rifs;
    const int64_t listen = exit.init_at < 0 ? -1 : first_sample(env, exit.init_at, [](uint32_t v) {
      return (v & 15) == ST_LISTEN;
    });
    const int64_t acquired = listen < 0 ? -1 : first_sample(env, listen, [](uint32_t v) {
      return (v & 15) == ST_COARSE || (v & 15) == ST_FINE;
    });
    if (listen < 0 || acquired < 0 || acquired >= second->end)
      env.check.error("%s: second PPDU not acquired from LISTEN after the INIT", what);
    if (!rx) env.check.error("%s: second PPDU not locked", what);
    note("%s: first rx_end %lld, RIFS %lld to %lld, then %s at %lld, second lock %lld (%.3f us)", what, (long long)a->end,
         (long long)rifs.first, (long long)rifs.last, rifs.next >= 0 ? state_name(rifs.next) : "-",
         (long long)rifs.next_at, rx ? (long long)rx->t0 : -1LL, rx ? (rx->t0 - second->start) / 320.0 : -1.0);
    std::array<uint32_t, NUM_COUNTERS> delta = counts_since(env, before, what);
    expect_count(env, delta, CNT_RIFS, 0, what);
    settle_down(env, what);
  }
  return fail_if_errors(env);
}

// RIFS WITH NO HOLD
// RIFS.WAIT 0 and RIFS_WIN drawn from 4 to 31, one legacy PPDU at -70 to -30 dBm and noise after it.
// The window of the ended PPDU must not match: RIFS not counted, no gain write before the INIT that
// follows the window, and RIFS left for INIT within the RIFS rule.
std::string test_rifs_wait0(Env &env, Args &args) {
  const int packets = args.packets > 0 ? args.packets : 10;
  bring_up(env);
  for (int k = 0; k < packets; k++) {
    char what[96];
    const int window = env.gen.pick(4, 31);
    const double dbm = env.gen.uniform(-70, -30);
    std::snprintf(what, sizeof what, "packet %d (%.1f dBm, RIFS_WIN %d)", k, dbm, window);
    if (!env.configure([&] {
          env.write("MODE", directed_mode(0, 0, 0, RIFS_EN));
          env.write("RIFS", field_insert("RIFS", "WAIT", reg("RIFS").reset_value(), 0));
          env.write("SAMPLES", field_insert("SAMPLES", "RIFS_WIN", reg("SAMPLES").reset_value(), (uint32_t)window));
        }))
      return fail_if_errors(env, "configuration refused");
    wait_quiet(env, 2560 + us(5), us(200));
    auto ppdu = legacy(env, dbm, env.now() + us(2), 3, true);
    const size_t mark = env.mac.packets.size();
    const Counts before = read_counts(env);
    env.transmit(ppdu);
    env.run_until([&] { return env.now() > ppdu->end + us(12); }, ppdu->end + us(30) - env.now());
    env.reconcile();

    const MacPacket *packet = packet_after(env, mark, ppdu->start);
    if (!packet || packet->reason != 0 || packet->end < 0) {
      env.check.error("%s: PPDU not received with a normal rx_end", what);
      settle_down(env, what);
      continue;
    }
    RifsTiming timing;
    timing.wait = 0;
    timing.window = window;
    timing.short_win = reset_field("WINDOW", "SHORT_WIN");
    const RifsExit exit = expect_rifs_to_init(env, packet->end, timing, what);
    const StateSpan &rifs = exit.rifs;
    const int64_t init_at = exit.init_at;
    const int writes = exit.writes;
    note("%s: rx_end %lld, RIFS %lld to %lld, then %s at %lld, INIT at %lld, %d gain writes before it", what,
         (long long)packet->end, (long long)rifs.first, (long long)rifs.last, rifs.next >= 0 ? state_name(rifs.next) : "-",
         (long long)rifs.next_at, (long long)init_at, writes);
    if (init_at < 0) env.check.error("%s: no INIT after rx_end", what);
    std::array<uint32_t, NUM_COUNTERS> delta = counts_since(env, before, what);
    expect_count(env, delta, CNT_RIFS, 0, what);
    expect_count(env, delta, CNT_LEGACY, 1, what);
    settle_down(env, what);
  }
  return fail_if_errors(env);
}

// LOSS AROUND THE EARLY BOUND
// LOSS_HOLD and DECODE_MAX from the run, E = LOSS_HOLD + 4416 and H = 6400 + L + DECODE_MAX. Before the
// first accepted report a loss in cycle x ends the reception at once while x - t0 < E or x - t0 >= H,
// and waits for the report in between. The energy of a legacy PPDU at -50 to -30 dBm is cut so that
// its loss falls up to 32 cycles before or 47 cycles after E, on alternate packets. Where the wait is
// long enough for an L-SIG to come within DECODE_MAX, every waiting loss in turn gets no report, an
// L-SIG whose reported end has passed, or one whose end lies ahead.
enum LateReport { REPORT_NONE, REPORT_ENDED, REPORT_AHEAD };

std::string loss_at_early_bound(Env &env, Args &args) {
  const int packets = args.packets > 0 ? args.packets : 10;
  const int64_t loss_hold = (int64_t)args.number("loss_hold", reset_field("LOSS", "LOSS_HOLD"));
  const int64_t decode_max = (int64_t)args.number("decode_max", reset_field("DECODE", "DECODE_MAX"));
  if (loss_hold < 0 || loss_hold > 65535 || decode_max < 0 || decode_max > 65535)
    return fail_if_errors(env, "LOSS_HOLD and DECODE_MAX take 0 to 65535");
  // The loss cycle comes from the event model, so the case cannot run without the scoreboard.
  if (!env.scoreboard || !env.scoreboard->ready())
    return fail_if_errors(env, "the reference model is off, so the loss cycle cannot be read");
  const int64_t early = loss_hold + 4416;
  const int64_t limit = 6400 + LATENCY + decode_max;
  const int64_t window = std::max<int64_t>(0, limit - early);
  // An L-SIG ends 20 us after the PPDU start and the lock comes up to 6.4 us after it.
  const bool late_reports = window > us(6.4) + 64;
  // the SIG timer must outlast the wait and the latest loss
  const int64_t sig_to = std::max<int64_t>(reset_field("SIG_TIMEOUT", "SIG_TO"), std::max(early, limit) + 1024);
  const int64_t bound_after_e = loss_hold + 16 * reset_field("WINDOW", "SHORT_WIN") + 260 +
                                std::max(reset_field("RFIC", "SETTLE"), 1);
  // the LISTEN bound less the least loss latency, LOSS_HOLD + 65
  const int64_t bound_after_exit = bound_after_e - loss_hold - 65;
  note("LOSS_HOLD %lld, DECODE_MAX %lld: E %lld, H %lld, wait %lld cycles, SIG_TO %lld, late reports %s",
       (long long)loss_hold, (long long)decode_max, (long long)early, (long long)limit, (long long)window,
       (long long)sig_to, late_reports ? "on" : "off");

  env.rfic.dc_max_lsb = 0.0;
  bring_up(env);
  if (!env.configure([&] {
        env.write("ADC", field_insert("ADC", "DC_EN", reg("ADC").reset_value(), 0));
        env.write("LOSS", field_insert("LOSS", "LOSS_HOLD", reg("LOSS").reset_value(), (uint32_t)loss_hold));
        env.write("DECODE", field_insert("DECODE", "DECODE_MAX", reg("DECODE").reset_value(), (uint32_t)decode_max));
        env.write("SIG_TIMEOUT",
                  field_insert("SIG_TIMEOUT", "SIG_TO", reg("SIG_TIMEOUT").reset_value(), (uint32_t)sig_to));
      }))
    return fail_if_errors(env, "configuration refused");
  wait_quiet(env, 2560 + us(5), us(200));

  int64_t delay_sum = 0, delay_count = 0;  // x - e - LOSS_HOLD so far
  int near_before = 0, near_after = 0, waited = 0, turn = 0;
  int64_t closest_before = INT64_MIN, closest_after = INT64_MAX;  // x - t0 - E
  std::array<int, 3> reported{};
  for (int k = 0; k < packets; k++) {
    char what[112];
    // Below about -50 dBm the window falls under the loss level sooner, which would blur the aim.
    const double dbm = env.gen.uniform(-50, -30);
    const int64_t aim = k % 4 == 1 ? env.gen.pick(0, 23) : k % 4 == 3 ? env.gen.pick(24, 47) : -env.gen.pick(1, 32);
    std::snprintf(what, sizeof what, "packet %d (%.1f dBm, loss aimed at E %+lld)", k, dbm, (long long)aim);
    auto ppdu = legacy(env, dbm, env.now() + us(2), 10, true);
    ppdu->reports.clear();
    const std::vector<size_t> marks = reception_marks(env);
    const size_t mark = env.mac.packets.size();
    const Counts before = read_counts(env);
    if (!send_to_lock(env, ppdu, what)) continue;

    // loss level as the state machine reads it, from `base` on
    const int64_t base = env.now();
    const int number = (int)((env.status() >> 4) & 15);
    std::vector<uint8_t> level;
    int64_t t0 = -1, x = -1, report_at = -1;
    LateReport kind = REPORT_NONE;
    Report report;
    env.on_cycle = [&](Env &bench) {
      const int64_t c = bench.now();
      const bool lost = bench.scoreboard->model().evt().out().loss;
      level.push_back(lost);
      if (lost && x < 0) {
        x = c;
        const int64_t first = std::max(x + 2, ppdu->start + us(20) + LATENCY);
        const int64_t last = std::min(t0 + limit - 1, ppdu->start + us(20) + LATENCY + decode_max);
        if (late_reports && t0 >= 0 && x - t0 >= early && x - t0 < limit) {
          kind = (LateReport)(turn++ % 3);
          if (kind != REPORT_NONE && first <= last) {
            report_at = bench.gen.pick((int)(first - c), (int)(last - c)) + c;
            report.rx_num = number;
            report.kind = FB_LSIG;
            report.format = FMT_LEGACY;
            report.field_end = ppdu->start + us(20);
            report.ppdu_end = kind == REPORT_ENDED ? std::min(ppdu->start + us(24), report_at) : report_at + us(40);
          } else {
            kind = REPORT_NONE;
          }
        }
      }
      // drive_fb runs ahead of the hook, so the report is queued one cycle early
      if (report_at >= 0 && c == report_at - 1) bench.demod.queue(report);
    };

    // t0 from ofdm_en, L after the lock
    env.run(LATENCY + 8);
    const EnableReception *lock = lock_in(env, base - 8, env.now(), false);
    if (!lock || x >= 0) {
      env.check.error("%s: %s", what, lock ? "loss before the cut" : "no OFDM lock on ofdm_en");
      env.on_cycle = nullptr;
      env.stop_waves(env.now());
      settle_down(env, what);
      continue;
    }
    t0 = lock->t0;
    const int64_t delay = delay_count ? delay_sum / delay_count : 490;
    const int64_t e = t0 + early + aim - loss_hold - delay;
    if (e <= env.now()) env.check.error("%s: cut at %lld already past", what, (long long)e);
    env.stop_waves(e + 1);
    env.run_until([&] { return x >= 0 && env.now() > x + 64 && env.state() == ST_LISTEN && !env.mac.open(); },
                  t0 + std::max(early, limit) + bound_after_e + us(40) - env.now());
    env.on_cycle = nullptr;
    env.run(us(4));
    env.reconcile();
    if (x < 0) {
      env.check.error("%s: no loss from the event model by %lld", what, (long long)env.now());
      settle_down(env, what);
      continue;
    }
    delay_sum += x - e - loss_hold;
    delay_count++;

    // EXIT BY THE RULE
    auto lost_at = [&](int64_t c) { return c >= base && c - base < (int64_t)level.size() && level[c - base]; };
    const int64_t recorded = base + (int64_t)level.size();
    int64_t exit = -1, close = -1, started = -1;
    int reason = -1;
    for (int64_t c = t0; c < recorded && exit < 0; c++) {
      if (lost_at(c) && (c - t0 < early || c - t0 >= limit)) {
        exit = close = c;
      } else if (c == report_at) {
        // L-SIG accepted: rx_start, then RX_HOLD tests the end before the loss
        started = c + 1;
        for (int64_t hold = c + 1; hold < recorded && exit < 0; hold++) {
          if (hold >= report.ppdu_end - 1) {
            exit = hold;
            reason = 0;
            close = std::max<int64_t>(report.ppdu_end, hold - (LATENCY - 4));
          } else if (lost_at(hold)) {
            exit = close = hold;
            reason = 1;
          }
        }
      }
    }
    const int64_t age = x - t0;
    const bool waits = age >= early && age < limit;
    near_before += age < early && age >= early - 32;
    near_after += age >= early && age < early + 32;
    if (age < early) closest_before = std::max(closest_before, age - early);
    else closest_after = std::min(closest_after, age - early);
    waited += waits;
    if (kind != REPORT_NONE) reported[kind]++;
    else if (waits && late_reports) reported[REPORT_NONE]++;
    const int64_t listen =
        first_sample(env, std::max<int64_t>(exit, 0), [](uint32_t v) { return (v & 15) == ST_LISTEN; });
    note("%s: t0 %lld, e t0 %+lld, loss x t0 %+lld (E %+lld), %s, report %lld, exit t0 %+lld, LISTEN exit %+lld", what,
         (long long)t0, (long long)(e - t0), (long long)age, (long long)(age - early),
         started >= 0 ? (reason ? "L-SIG then loss" : "L-SIG with its end passed") : waits ? "waits" : "at once",
         (long long)(report_at >= 0 ? report_at - t0 : -1), (long long)(exit - t0), (long long)(listen - exit));
    if (exit < 0) {
      const EnableReception *seen = lock_in(env, t0, t0 + 1, false);
      env.check.error("%s: the rule gives no exit up to t0 %+lld, the reception was closed at t0 %+lld", what,
                      (long long)(recorded - t0), seen ? (long long)(seen->t1 - t0) : -1LL);
      settle_down(env, what);
      continue;
    }

    // CLOSE, PORTS AND COUNTERS
    const EnableReception *rx = lock_in(env, t0, t0 + 1, false);
    if (!rx || rx->t1 != close)
      env.check.error("%s: close time t0 %+lld, expected t0 %+lld", what, rx ? (long long)(rx->t1 - t0) : -1LL,
                      (long long)(close - t0));
    expect_closed(env, marks, reason != 0, close, what);
    const MacPacket *packet = packet_after(env, mark, ppdu->start);
    if (started < 0 && packet) env.check.error("%s: rx_start at %lld with no report", what, (long long)packet->start);
    if (started >= 0) {
      if (!packet) {
        env.check.error("%s: no rx_start for the L-SIG at %lld", what, (long long)report_at);
      } else if (packet->start != started || packet->end != exit + 1 || packet->reason != reason) {
        env.check.error("%s: rx_start %lld, rx_end %lld reason %d, expected %lld, %lld reason %d", what,
                        (long long)packet->start, (long long)packet->end, packet->reason, (long long)started,
                        (long long)(exit + 1), reason);
      }
    }
    if (env.state_at(exit - 4) != ST_OFDM_SIG)
      env.check.error("%s: state %s 4 cycles before the exit, expected OFDM_SIG", what,
                      state_name(env.state_at(exit - 4)));
    if (!((env.status_at(exit - 4) >> 12) & 1)) env.check.error("%s: PD busy clear before the exit", what);
    for (const StatusSample &sample : env.trace)
      if (sample.cycle >= exit + 4 && sample.cycle <= env.now() && ((sample.value >> 12) & 1)) {
        env.check.error("%s: PD busy set at %lld, after the exit", what, (long long)sample.cycle);
        break;
      }
    if (listen < 0) {
      env.check.error("%s: LISTEN not reached", what);
    } else if (exit == x && started < 0) {
      figure("recv_loss_early_bound_listen", (double)(listen - 1 - e), "<=", (double)bound_after_e, "cycles");
      if (listen - 1 > e + bound_after_e)
        env.check.error("%s: LISTEN %lld cycles after e, bound %lld", what, (long long)(listen - e),
                        (long long)bound_after_e);
    } else {
      figure("recv_loss_early_bound_listen_exit", (double)(listen - 1 - exit), "<=", (double)bound_after_exit,
             "cycles");
      if (listen - 1 > exit + bound_after_exit)
        env.check.error("%s: LISTEN %lld cycles after the exit, bound %lld", what, (long long)(listen - exit),
                        (long long)bound_after_exit);
    }
    std::array<uint32_t, NUM_COUNTERS> delta = counts_since(env, before, what);
    if (delta[CNT_LOSS] < 1) env.check.error("%s: LOSS not counted", what);
    expect_count(env, delta, CNT_RX_START, started >= 0 ? 1 : 0, what);
    expect_count(env, delta, CNT_LEGACY, started >= 0 ? 1 : 0, what);
    expect_count(env, delta, CNT_RX_ABORT, reason == 1 ? 1 : 0, what);
    expect_count(env, delta, CNT_TIMEOUT, 0, what);
    expect_count(env, delta, CNT_SIG_FAIL, 0, what);
    settle_down(env, what);
  }

  // CASES REACHED
  note("losses within 32 cycles before E %d (closest x - t0 - E %lld), after E %d (closest %lld), waiting %d, "
       "waits with no report %d, L-SIG with end passed %d, L-SIG with end ahead %d", near_before,
       (long long)closest_before, near_after, (long long)closest_after, waited, reported[REPORT_NONE],
       reported[REPORT_ENDED], reported[REPORT_AHEAD]);
  if (!near_before) env.check.error("no loss fell within 32 cycles before E");
  if (!near_after) env.check.error("no loss fell within 32 cycles after E");
  if (window > 0 && !waited) env.check.error("no loss fell in the wait");
  if (late_reports && (!reported[REPORT_NONE] || !reported[REPORT_ENDED] || !reported[REPORT_AHEAD]))
    env.check.error("not every late-report case was reached");
  return fail_if_errors(env);
}

// LOSS BETWEEN LOCK AND L-SIG
// ADC.DC_EN 0 with no RFIC offset, a legacy PPDU at -70 to -30 dBm whose energy stops 200 to 2,000 cycles after its lock,
// before its L-SIG, and no report. With e the last sample of its energy, the machine must be in
// LISTEN by e + LOSS_HOLD + 16 x SHORT_WIN + 260 + max(SETTLE, 1), OFDM_SIG must be left for INIT
// and PD busy must clear when it leaves OFDM_SIG on the loss.
std::string test_loss_before_sig(Env &env, Args &args) {
  if (args.options.count("loss_hold") || args.options.count("decode_max")) return loss_at_early_bound(env, args);
  const int packets = args.packets > 0 ? args.packets : 10;
  // Without the DC loop an RFIC offset stays at the ADC, and at the gain of a -60 dBm PPDU ten LSB read
  // about -85 dBm on the primary, above LOSS_THRESH. The bound holds for noise below the loss level,
  // so the RFIC model draws no offset here.
  env.rfic.dc_max_lsb = 0.0;
  bring_up(env);
  if (!env.configure([&] { env.write("ADC", field_insert("ADC", "DC_EN", reg("ADC").reset_value(), 0)); }))
    return fail_if_errors(env, "configuration refused");
  wait_quiet(env, 2560 + us(5), us(200));
  const int64_t bound_after_e = reset_field("LOSS", "LOSS_HOLD") + 16 * reset_field("WINDOW", "SHORT_WIN") + 260 +
                                std::max(reset_field("RFIC", "SETTLE"), 1);
  for (int k = 0; k < packets; k++) {
    char what[96];
    const double dbm = env.gen.uniform(-70, -30);
    const int64_t cut = env.gen.pick(200, 2000);
    std::snprintf(what, sizeof what, "packet %d (%.1f dBm, energy for %lld cycles after the lock)", k, dbm, (long long)cut);
    auto ppdu = legacy(env, dbm, env.now() + us(2), 10, true);
    ppdu->reports.clear();
    const std::vector<size_t> marks = reception_marks(env);
    const size_t mark = env.mac.packets.size();
    const Counts before = read_counts(env);
    if (!send_to_lock(env, ppdu, what)) continue;
    const int64_t locked = env.now() - 1;
    const int64_t e = locked + cut - 1;
    if (e >= ppdu->start + us(20)) env.check.error("%s: energy runs into the L-SIG", what);
    env.stop_waves(e + 1);
    env.run_until([&] { return env.now() > e + bound_after_e && env.state() == ST_LISTEN; }, bound_after_e + us(40));
    env.run(us(4));
    env.reconcile();

    const int64_t bound = e + bound_after_e;
    const StateSpan sig = span_of(env, locked - 4, ST_OFDM_SIG);
    const int64_t listen = first_sample(env, e, [](uint32_t v) { return (v & 15) == ST_LISTEN; });
    bool pd_after = false;
    for (const StatusSample &sample : env.trace)
      if (sig.next_at >= 0 && sample.cycle >= sig.next_at && sample.cycle <= env.now())
        pd_after |= (sample.value >> 12) & 1;
    const bool pd_in_sig = (env.status_at(sig.last) >> 12) & 1;
    note("%s: lock seen %lld, e %lld, OFDM_SIG left for %s at %lld (e %+lld), LISTEN at %lld (e %+lld, bound e + %lld)",
         what, (long long)locked, (long long)e, sig.next >= 0 ? state_name(sig.next) : "-", (long long)sig.next_at,
         (long long)(sig.next_at - e), (long long)listen, (long long)(listen - e), (long long)bound_after_e);
    if (!pd_in_sig) env.check.error("%s: PD busy not set in OFDM_SIG", what);
    if (listen < 0) {
      env.check.error("%s: LISTEN not reached by e + %lld", what, (long long)(bound_after_e + us(40)));
    } else {
      figure("recv_loss_before_sig_listen", (double)(listen - 1 - e), "<=", (double)bound_after_e, "cycles");
      if (listen - 1 > bound) env.check.error("%s: LISTEN %lld cycles after e, bound %lld", what, (long long)(listen - e),
                                              (long long)bound_after_e);
    }
    if (sig.next_at < 0 || sig.next_at - 1 > bound)
      env.check.error("%s: OFDM_SIG held past the LISTEN bound", what);
    if (sig.next != ST_INIT && sig.next != ST_SETTLE)
      env.check.error("%s: OFDM_SIG left for %s, expected INIT", what, sig.next >= 0 ? state_name(sig.next) : "-");
    if (pd_after) env.check.error("%s: PD busy still set after OFDM_SIG was left", what);
    if (packet_after(env, mark, ppdu->start)) env.check.error("%s: rx_start for a PPDU with no report", what);
    expect_closed(env, marks, true, -1, what);
    std::array<uint32_t, NUM_COUNTERS> delta = counts_since(env, before, what);
    if (delta[CNT_LOSS] < 1) env.check.error("%s: LOSS not counted", what);
    expect_count(env, delta, CNT_RX_START, 0, what);
    expect_count(env, delta, CNT_TIMEOUT, 0, what);
    expect_count(env, delta, CNT_SIG_FAIL, 0, what);
    settle_down(env, what);
  }
  return fail_if_errors(env);
}

// RELOCK AROUND THE FIRST LTF BEAT
// VHT 20 MHz at -60 to -30 dBm whose VHT-SIG-A report comes field_end + L + 1,100 to 1,275 cycles
// after its STF, inside DECODE_MAX, and two more at 1,203 and 1,217. LATE_RELOCK must count exactly
// the relocks whose RELOCK tag misses the first LTF beat on any stream, and no RELOCK may come
// before that beat. The run must see relocks on both sides of that beat.
std::string test_late_relock(Env &env, Args &args) {
  const int drawn = args.packets > 0 ? args.packets : 12;
  const int fixed[] = {1203, 1217};
  const int packets = drawn + 2;
  bring_up(env);
  int missed_total = 0;
  for (int k = 0; k < packets; k++) {
    char what[96];
    const double dbm = env.gen.uniform(-60, -30);
    const int delay = k >= drawn ? fixed[k - drawn] : k % 2 ? env.gen.pick(1195, 1275) : env.gen.pick(1100, 1200);
    std::snprintf(what, sizeof what, "packet %d (%.1f dBm, VHT-SIG-A at field_end + L + %d)", k, dbm, delay);
    PpduSpec spec;
    spec.format = FMT_VHT;
    spec.power_dbm = dbm;
    spec.data_symbols = 6;
    spec.channel.taps = 4;
    spec.channel.spread_ns = 40;
    spec.channel.cfo_hz = env.gen.uniform(-100e3, 100e3);
    auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, env.now() + us(2)));
    ppdu->reports.resize(1);
    const std::vector<size_t> marks = reception_marks(env);
    const size_t mark = env.mac.packets.size();
    const Counts before = read_counts(env);
    env.transmit(ppdu);
    if (!wait_state(env, [](int s) { return s == ST_OFDM_SIG; }, us(12))) {
      env.check.error("%s: PPDU not locked", what);
      settle_down(env, what);
      continue;
    }
    Report report;
    report.rx_num = (int)((env.status() >> 4) & 15);
    report.kind = FB_VHTSIGA;
    report.format = FMT_VHT;
    report.ppdu_end = ppdu->end;
    report.field_end = ppdu->stf2;
    const int64_t at = ppdu->stf2 + LATENCY + delay;
    // drive_fb runs ahead of the hook, so the report is queued one cycle early
    env.on_cycle = [&](Env &e) {
      if (e.now() == at - 1) e.demod.queue(report);
    };
    env.run_until([&] { return env.now() > ppdu->end + us(10); }, ppdu->end + us(40) - env.now());
    env.on_cycle = nullptr;
    env.reconcile();

    bool sent = false;
    for (const Report &item : env.demod.sent) sent |= item.kind == FB_VHTSIGA && item.cycle == at;
    if (!sent) env.check.error("%s: VHT-SIG-A not on the port in cycle %lld", what, (long long)at);
    bool missed = false;
    std::string tags;
    for (int s = 0; s < 5; s++) {
      const StreamMonitor &stream = env.demod.streams[s];
      if (marks[s] >= stream.receptions.size()) {
        env.check.error("%s: no reception on %s", what, stream.name.c_str());
        continue;
      }
      const int64_t tag = stream.receptions[marks[s]].relock_ts;
      const int64_t first = beat_at_or_after(env, ppdu->ltf2, stream.spacing);
      tags += stream.name + " " + std::to_string(tag - first) + " ";
      if (tag < first) env.check.error("%s: %s RELOCK at TS %lld, first LTF beat %lld", what, stream.name.c_str(),
                                       (long long)tag, (long long)first);
      missed |= tag > first;
    }
    missed_total += missed;
    const MacPacket *packet = packet_after(env, mark, ppdu->start);
    note("%s: RELOCK against the first LTF beat (cycles): %s", what, tags.c_str());
    if (!packet || packet->reason != 0) env.check.error("%s: PPDU not received with a normal rx_end", what);
    std::array<uint32_t, NUM_COUNTERS> delta = counts_since(env, before, what);
    expect_count(env, delta, CNT_LATE_RELOCK, missed ? 1 : 0, what);
    expect_count(env, delta, CNT_VHT, 1, what);
    settle_down(env, what);
  }
  note("%d of %d relocks missed the first LTF beat on a stream", missed_total, packets);
  if (missed_total == 0 || missed_total == packets)
    env.check.error("relocks on one side of the first LTF beat only (%d of %d late)", missed_total, packets);
  return fail_if_errors(env);
}

// PRIMARY AFTER A SATURATING NEIGHBOUR
// CHAIN_MASK 0x1 in 5 GHz, flat channels. A legacy 20 MHz PPDU of 12 data symbols on another
// subchannel starts in cycle a with no reports, and a legacy PPDU of 6 data symbols on the primary
// starts in cycle p = a + ahead. The neighbour saturates at coarse step 0 (SAT counted), and the
// acquisition begins on its first samples or soon after p. The neighbour record takes only updates
// from the (W + 16)-th after that decision, whose windows hold no sample from before it, so a
// neighbour within NBR_MARGIN of the primary must not stop it.
// The primary must lock within 4.8 us of p with no lock before it and no IGNORE in the poll trace
// from a to its rx_end, and be received. A neighbour more than NBR_MARGIN above the primary must
// still stop it: no lock, no rx_start and IGNORE before the primary ends.
struct NeighbourPair {
  int bw, primary, sub;
  double neighbour_dbm, primary_dbm;
  int64_t ahead;
  bool blocked;
  int phase = -1;  // TIMESTAMP(a) mod 16, -1 for any
};

std::shared_ptr<Ppdu> flat_legacy(Env &env, double dbm, int64_t start, int symbols, int sub) {
  PpduSpec spec;
  spec.power_dbm = dbm;
  spec.data_symbols = symbols;
  spec.subchannel = sub;
  spec.channel.cfo_hz = env.gen.uniform(-100e3, 100e3);
  return std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, start));
}

// The neighbour from a, the primary ahead cycles later, run to 12 us past the primary's end. The
// lock is the first with t0 in [a, primary end).
struct NeighbourRun {
  int64_t p;
  std::shared_ptr<Ppdu> primary;
  size_t mark;  // MAC packets before the run
  Counts before;
  const EnableReception *rx = nullptr;
};

NeighbourRun send_neighbour_first(Env &env, int64_t a, int64_t ahead, double neighbour_dbm, int sub,
                                  double primary_dbm) {
  NeighbourRun run;
  run.p = a + ahead;
  auto neighbour = flat_legacy(env, neighbour_dbm, a, 12, sub);
  neighbour->reports.clear();
  run.primary = flat_legacy(env, primary_dbm, run.p, 6, -1);
  run.mark = env.mac.packets.size();
  run.before = read_counts(env);
  env.transmit(neighbour);
  env.transmit(run.primary);
  const int64_t end = run.primary->end;
  env.run_until([&] { return env.now() > end + us(12); }, end + us(40) - env.now());
  env.reconcile();
  for (const EnableReception &seen : env.enables)
    if (seen.t0 >= a && seen.t0 < end) {
      run.rx = &seen;
      break;
    }
  return run;
}

// true when the primary was received with its lock within 4.8 us (or, when blocked, stopped)
bool neighbour_pair(Env &env, const NeighbourPair &c, Stats &lock_times) {
  char what[160];
  std::snprintf(what, sizeof what, "W=%d primary %d, neighbour on %d at %.1f dBm, primary %.1f dBm %lld cycles later%s",
                20 << c.bw, c.primary, c.sub, c.neighbour_dbm, c.primary_dbm, (long long)c.ahead,
                c.phase >= 0 ? (", TIMESTAMP(a) mod 16 = " + std::to_string(c.phase)).c_str() : "");
  const uint64_t errors = env.check.count();
  if (!wait_quiet(env, us(5), us(600))) {
    env.check.error("%s: no quiet LISTEN before the pair", what);
    return false;
  }
  int64_t a = env.now() + us(2);
  if (c.phase >= 0) a += (c.phase - (int64_t)env.ts(a)) & 15;
  const NeighbourRun run = send_neighbour_first(env, a, c.ahead, c.neighbour_dbm, c.sub, c.primary_dbm);
  const int64_t p = run.p;
  const std::shared_ptr<Ppdu> &primary = run.primary;
  const Counts &before = run.before;
  const EnableReception *rx = run.rx;
  const MacPacket *packet = packet_after(env, run.mark, p);
  const int64_t until = packet && packet->end >= 0 ? packet->end : primary->end;
  const StateSpan ignore = span_of(env, a, ST_IGNORE);
  const bool ignored = ignore.first >= 0 && ignore.first <= until;
  const double lock_us = rx ? (double)(rx->t0 - p) / CYCLES_PER_US : -1.0;
  // the first state outside the acquisition, OFDM_SIG when it locked
  const int64_t left = first_sample(env, a, [](uint32_t v) {
    const int s = (int)(v & 15);
    return s != ST_LISTEN && s != ST_COARSE && s != ST_FINE && s != ST_CLASSIFY;
  });
  const int left_for = left >= 0 ? env.state_at(left) : -1;
  char exit_text[64];
  std::snprintf(exit_text, sizeof exit_text, "acquisition left for %s at p %+lld", left_for >= 0 ? state_name(left_for) : "-",
                left >= 0 ? (long long)(left - p) : 0LL);
  note("%s: lock %lld (p %+lld, %.3f us), %s, rx_start %lld rx_end %lld reason %d, IGNORE seen %s; states from a: %s",
       what, rx ? (long long)rx->t0 : -1LL, rx ? (long long)(rx->t0 - p) : 0LL, lock_us, exit_text,
       packet ? (long long)packet->start : -1LL, packet ? (long long)packet->end : -1LL, packet ? packet->reason : -1,
       ignored ? ("at p " + std::to_string((long long)(ignore.first - p))).c_str() : "before the end: none",
       state_story(env, a, until).c_str());
  std::array<uint32_t, NUM_COUNTERS> delta = counts_since(env, before, what);
  if (!delta[CNT_SAT]) env.check.error("%s: no saturation, so the case was not reached", what);
  if (c.blocked) {
    if (rx) env.check.error("%s: lock at p %+lld with the neighbour above NBR_MARGIN", what, (long long)(rx->t0 - p));
    if (packet) env.check.error("%s: rx_start at %lld with the neighbour above NBR_MARGIN", what, (long long)packet->start);
    if (!ignored) env.check.error("%s: no IGNORE before the primary ended", what);
    expect_count(env, delta, CNT_RX_START, 0, what);
  } else {
    if (!rx) {
      env.check.error("%s: primary not locked, %s", what, exit_text);
    } else if (rx->t0 < p) {
      env.check.error("%s: lock at p %+lld, before the primary", what, (long long)(rx->t0 - p));
    } else {
      lock_times.add(lock_us);
      if (lock_us > 4.8) env.check.error("%s: primary locked %.3f us after its start, %s", what, lock_us, exit_text);
    }
    if (ignored)
      env.check.error("%s: IGNORE at p %+lld, before the primary's rx_end", what, (long long)(ignore.first - p));
    if (!packet || packet->reason != 0 || packet->end < 0)
      env.check.error("%s: primary not received with a normal rx_end", what);
    expect_count(env, delta, CNT_RX_START, 1, what);
    expect_count(env, delta, CNT_LEGACY, 1, what);
    expect_count(env, delta, CNT_LOCK_LATE, 0, what);
  }
  settle_down(env, what);
  return env.check.count() == errors;
}

void run_neighbour_pairs(Env &env, const std::vector<NeighbourPair> &pairs, Stats &lock_times, int &missed) {
  int bw = -1, primary = -1;
  for (const NeighbourPair &c : pairs) {
    if (c.bw != bw || c.primary != primary) {
      bw = c.bw;
      primary = c.primary;
      env.channel.bw = bw;
      env.channel.primary = primary;
      env.active_chains = 1;
      bring_up(env, [&] { env.write("MODE", directed_mode(bw, 1, primary, 0, 0x1)); });
    }
    missed += !neighbour_pair(env, c, lock_times);
  }
}

// 80 MHz, primary 3, neighbour on subchannel 0 at -57.4 dBm and the primary at -62.4 dBm 175 cycles
// later, with a on each of the 16 phases of the update grid, then the neighbour NBR_MARGIN + 6 dB
// above the primary.
std::string test_neighbour_after_sat(Env &env, Args &) {
  const double margin = reset_field("NEIGHBOR", "NBR_MARGIN") / 4.0;
  std::vector<NeighbourPair> pairs;
  for (int phase = 0; phase < 16; phase++)
    pairs.push_back({2, 3, 0, -57.4, -62.4, 175, false, phase});
  pairs.push_back({2, 3, 0, -62.4 + margin + 6.0, -62.4, 175, true});
  Stats lock_times;
  int missed = 0;
  run_neighbour_pairs(env, pairs, lock_times, missed);
  note("%d of %zu cases failed", missed, pairs.size());
  return fail_if_errors(env);
}

// Neighbour 3 to 7 dB above the primary, 100 to 250 cycles ahead, at -59 to -55 dBm so that it
// saturates at coarse step 0, five pairs on each of two placements at 40 and 80 MHz.
std::string test_neighbour_after_sat_sweep(Env &env, Args &args) {
  const int per_placement = args.packets > 0 ? args.packets : 5;
  const int placements[][3] = {{1, 1, 0}, {1, 0, 1}, {2, 3, 0}, {2, 1, 2}};
  std::vector<NeighbourPair> pairs;
  for (const auto &place : placements)
    for (int k = 0; k < per_placement; k++) {
      const double neighbour = env.gen.uniform(-59, -55);
      const double above = 3.0 + 4.0 * k / std::max(per_placement - 1, 1);
      pairs.push_back({place[0], place[1], place[2], neighbour, neighbour - above, env.gen.pick(100, 250), false});
    }
  Stats lock_times;
  int missed = 0;
  run_neighbour_pairs(env, pairs, lock_times, missed);
  note("%d of %zu pairs failed, %zu locks from %.3f to %.3f us", missed, pairs.size(), lock_times.size(),
       lock_times.size() ? lock_times.min() : -1.0, lock_times.size() ? lock_times.max() : -1.0);
  figure("recv_nbr_sweep_received_within_4.8us", (double)(pairs.size() - missed) / pairs.size(), ">=", 1.0, "");
  return fail_if_errors(env);
}

// PRIMARY UNDER A LEADING NEIGHBOUR
// Four chains, flat channels with CFO. A legacy 20 MHz PPDU of 12 data symbols at -56.5 to
// -55.5 dBm on a secondary subchannel starts in cycle a with no reports. It saturates at coarse
// step 0, so it begins an acquisition on its own before p = a + 1 to 8 us, where a legacy PPDU of
// six data symbols starts on the primary at -20 to -60 dBm. The neighbour is placed just above
// -57.2 dBm because it does not reliably clip at coarse step 0 below that. It is then at most 5 dB
// above the primary, well inside NBR_MARGIN of the packet reference, so the primary must be locked
// within 4.8 us of p (no lock before it) and received with a normal rx_end. Two cases put the
// neighbour NBR_MARGIN + 6 dB above the primary, which must then not be received.
struct LeadCase {
  int band, bw, primary, sub;
  double neighbour_dbm, primary_dbm, ahead_us;
  bool blocked;
};

bool lead_case(Env &env, const LeadCase &c, Stats &lock_times) {
  char what[192];
  const int64_t ahead = (int64_t)std::lround(c.ahead_us * CYCLES_PER_US);
  const int phase = env.gen.pick(0, 15);
  std::snprintf(what, sizeof what,
                "%s GHz W=%d primary %d, neighbour on %d at %.1f dBm, primary %.1f dBm %.2f us later, "
                "TIMESTAMP(a) mod 16 = %d",
                c.band ? "5" : "2.4", 20 << c.bw, c.primary, c.sub, c.neighbour_dbm, c.primary_dbm, c.ahead_us, phase);
  const uint64_t errors = env.check.count();
  if (!wait_quiet(env, us(5), us(600))) {
    env.check.error("%s: no quiet LISTEN before the case", what);
    return false;
  }
  int64_t a = env.now() + us(2);
  a += (phase - (int64_t)env.ts(a)) & 15;
  const NeighbourRun run = send_neighbour_first(env, a, ahead, c.neighbour_dbm, c.sub, c.primary_dbm);
  const int64_t p = run.p;
  const std::shared_ptr<Ppdu> &primary = run.primary;
  const Counts &before = run.before;
  const EnableReception *rx = run.rx;
  const MacPacket *packet = packet_after(env, run.mark, a);
  const int64_t until = packet && packet->end >= 0 ? packet->end : primary->end;
  const int64_t begun = first_sample(env, a, [](uint32_t v) { return (int)(v & 15) != ST_LISTEN; });
  const int at_p = env.state_at(p);
  const StateSpan ignore = span_of(env, a, ST_IGNORE);
  const double lock_us = rx ? (double)(rx->t0 - p) / CYCLES_PER_US : -1.0;
  note("%s: acquisition from a %+lld, %s at p, lock %lld (p %+lld, %.3f us), rx_start %lld rx_end %lld reason %d, "
       "first IGNORE at p %+lld; states from a: %s",
       what, begun >= 0 ? (long long)(begun - a) : -1LL, at_p >= 0 ? state_name(at_p) : "-",
       rx ? (long long)rx->t0 : -1LL, rx ? (long long)(rx->t0 - p) : 0LL, lock_us,
       packet ? (long long)packet->start : -1LL, packet ? (long long)packet->end : -1LL, packet ? packet->reason : -1,
       ignore.first >= 0 ? (long long)(ignore.first - p) : 0LL, state_story(env, a, until).c_str());
  std::array<uint32_t, NUM_COUNTERS> delta = counts_since(env, before, what);

  // the neighbour alone must have begun an acquisition
  if (begun < 0 || begun >= p)
    env.check.error("%s: no acquisition begun before the primary, so the case was not reached", what);
  if (!delta[CNT_SAT]) env.check.error("%s: no saturation, so the case was not reached", what);

  if (c.blocked) {
    if (rx) env.check.error("%s: lock at p %+lld with the neighbour above NBR_MARGIN", what, (long long)(rx->t0 - p));
    if (packet) env.check.error("%s: rx_start at %lld with the neighbour above NBR_MARGIN", what, (long long)packet->start);
    if (ignore.first < 0 || ignore.first > primary->end) env.check.error("%s: no IGNORE before the primary ended", what);
    expect_count(env, delta, CNT_RX_START, 0, what);
  } else {
    if (!rx) {
      env.check.error("%s: primary not locked", what);
    } else if (rx->t0 < p) {
      env.check.error("%s: lock at p %+lld, before the primary", what, (long long)(rx->t0 - p));
    } else {
      lock_times.add(lock_us);
      if (lock_us > 4.8) env.check.error("%s: primary locked %.3f us after its start", what, lock_us);
    }
    if (!packet || packet->start < p || packet->reason != 0 || packet->end < 0)
      env.check.error("%s: primary not received with a normal rx_end", what);
    expect_count(env, delta, CNT_RX_START, 1, what);
    expect_count(env, delta, CNT_LEGACY, 1, what);
    expect_count(env, delta, CNT_LOCK_LATE, 0, what);
  }
  settle_down(env, what);
  return env.check.count() == errors;
}

std::string test_neighbour_lead(Env &env, Args &) {
  const double margin = reset_field("NEIGHBOR", "NBR_MARGIN") / 4.0;
  struct Placement { int band, bw, primary, sub; } placements[] = {
      {0, 1, 0, 1}, {0, 1, 1, 0}, {1, 1, 0, 1}, {1, 2, 3, 1}, {1, 2, 0, 2}};
  // primary level and lead in us, three per placement
  const double plan[][2] = {{-20, 1.0}, {-45, 4.5}, {-60, 8.0}, {-25, 6.0}, {-50, 2.0},
                            {-35, 7.0}, {-30, 3.0}, {-55, 5.5}, {-20, 2.5}, {-20, 7.5},
                            {-40, 1.5}, {-60, 4.0}, {-25, 5.0}, {-58, 3.5}};
  std::vector<LeadCase> cases;
  for (size_t k = 0; k < sizeof plan / sizeof plan[0]; k++) {
    const Placement &place = placements[k / 3];
    const double neighbour = env.gen.uniform(-56.5, -55.5);
    cases.push_back({place.band, place.bw, place.primary, place.sub, neighbour, plan[k][0], plan[k][1], false});
  }
  cases.push_back({1, 2, 0, 2, -56.0, -56.0 - margin - 6.0, 3.0, true});
  cases.push_back({1, 2, 0, 2, -62.0 + margin + 6.0, -62.0, 6.0, true});

  Stats lock_times;
  int missed = 0, band = -1, bw = -1, primary = -1;
  for (const LeadCase &c : cases) {
    if (c.band != band || c.bw != bw || c.primary != primary) {
      band = c.band;
      bw = c.bw;
      primary = c.primary;
      env.channel.bw = bw;
      env.channel.primary = primary;
      bring_up(env, [&] { env.write("MODE", directed_mode(bw, band, primary)); });
    }
    missed += !lead_case(env, c, lock_times);
  }
  note("%d of %zu cases failed, %zu locks from %.3f to %.3f us", missed, cases.size(), lock_times.size(),
       lock_times.size() ? lock_times.min() : -1.0, lock_times.size() ? lock_times.max() : -1.0);
  figure("recv_nbr_lead_cases_passed", (double)(cases.size() - missed) / cases.size(), ">=", 1.0, "");
  return fail_if_errors(env);
}

// RIFS LOCK LATENCY
// Reset configuration with MODE.RIFS_EN set. A legacy or HT-MF 20 MHz PPDU of six data symbols at
// -61 to -34 dBm is received and ends at its reported end x, and a legacy 20 MHz PPDU starts at
// x + RIFS.WAIT, 6 to 9 dB weaker or stronger, or within 4 dB. Both have a flat channel, so the
// levels read on the L-STF differ by the drawn step only. The second PPDU must be taken from RIFS
// straight to FINE on an update no earlier than the clean time x + 32W + 448, with no gain write and
// no INIT before it, count RIFS once, lock within 4.8 us of its start and be received. The stronger
// pairs draw the first PPDU up to -40 dBm so that the second stays at -31 dBm or below.
std::string test_rifs_lock(Env &env, Args &args) {
  const int drawn = args.packets > 0 ? args.packets : 12;
  const int wait = reset_field("RIFS", "WAIT");
  const int w = std::min(std::max(reset_field("WINDOW", "SHORT_WIN"), 4), 32);
  bring_up(env, [&] { env.write("MODE", reg("MODE").reset_value() | RIFS_EN); });
  Stats lock_times;
  int missed = 0;
  for (int k = 0; k <= drawn; k++) {
    // the first pair is the one given in the RIFS findings, then weaker, stronger and near in turn
    double first_dbm = -57.4, second_dbm = -65.1;
    const int kind = (k - 1) % 3;
    if (k > 0) {
      first_dbm = env.gen.uniform(-61, kind == 1 ? -40 : -34);
      const double step = kind == 2 ? env.gen.uniform(-4, 4) : env.gen.uniform(6, 9);
      second_dbm = first_dbm + (kind == 0 ? -step : step);
    }
    const int format = k % 2 ? FMT_HT_MF : FMT_LEGACY;
    char what[128];
    std::snprintf(what, sizeof what, "pair %d (%s at %.1f dBm, then legacy at %.1f dBm, %+.1f dB)", k,
                  format_name(format), first_dbm, second_dbm, second_dbm - first_dbm);
    const uint64_t errors = env.check.count();
    if (!wait_quiet(env, us(6), us(400))) {
      env.check.error("%s: no quiet LISTEN before the pair", what);
      missed++;
      continue;
    }
    PpduSpec spec;
    spec.format = format;
    spec.power_dbm = first_dbm;
    spec.data_symbols = 6;
    auto first = std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, env.now() + us(2)));
    auto second = legacy(env, second_dbm, first->end + wait, 6, false);
    const size_t mark = env.mac.packets.size();
    const size_t strobes = env.strobes.size();
    const Counts before = read_counts(env);
    env.transmit(first);
    env.transmit(second);
    env.run_until([&] { return env.now() > second->end + us(12); }, second->end + us(40) - env.now());
    env.reconcile();

    const MacPacket *a = packet_after(env, mark, first->start);
    if (!a || a->reason != 0 || a->end < 0) {
      env.check.error("%s: first PPDU not received with a normal rx_end", what);
      missed++;
      settle_down(env, what);
      continue;
    }
    const int64_t x = first->end;
    const StateSpan rifs = span_of(env, a->end, ST_RIFS);
    const EnableReception *rx = lock_in(env, a->end, second->end, false);
    const MacPacket *b = packet_after(env, mark, second->start);
    const int64_t restart = first_sample(env, a->end, [](uint32_t v) {
      const int s = (int)(v & 15);
      return s == ST_INIT || s == ST_SETTLE || s == ST_LISTEN;
    });
    int writes = 0;
    for (size_t i = strobes; i < env.strobes.size(); i++)
      writes += env.strobes[i].cycle >= a->end && rifs.next_at >= 0 && env.strobes[i].cycle < rifs.next_at;
    const double lock_us = rx ? (double)(rx->t0 - second->start) / CYCLES_PER_US : -1.0;
    note("%s: x %lld, rx_end %lld, RIFS %lld to %lld (x %+lld to %+lld), then %s, lock %.3f us after the start, "
         "rx_start %lld reason %d",
         what, (long long)x, (long long)a->end, (long long)rifs.first, (long long)rifs.last,
         (long long)(rifs.first - x), (long long)(rifs.last - x), rifs.next >= 0 ? state_name(rifs.next) : "-",
         lock_us, b ? (long long)b->start : -1LL, b ? b->reason : -1);

    if (rifs.first < 0 || rifs.first > a->end + 4) env.check.error("%s: RIFS not entered at the first end", what);
    if (rifs.next != ST_FINE)
      env.check.error("%s: RIFS left for %s, expected FINE", what, rifs.next >= 0 ? state_name(rifs.next) : "-");
    else if (rifs.next_at < x + 32 * w + 448)
      env.check.error("%s: FINE at x %+lld, before the clean time x + %d", what, (long long)(rifs.next_at - x),
                      32 * w + 448);
    if (writes) env.check.error("%s: %d gain writes in RIFS", what, writes);
    if (restart >= 0 && (!rx || restart < rx->t0))
      env.check.error("%s: %s at %lld, before the second lock", what, state_name(env.state_at(restart)),
                      (long long)restart);
    if (!rx) {
      env.check.error("%s: second PPDU not locked", what);
    } else {
      lock_times.add(lock_us);
      if (lock_us > 4.8) env.check.error("%s: second PPDU locked %.3f us after its start", what, lock_us);
    }
    if (!b || b->reason != 0 || b->end < 0) env.check.error("%s: second PPDU not received with a normal rx_end", what);
    std::array<uint32_t, NUM_COUNTERS> delta = counts_since(env, before, what);
    expect_count(env, delta, CNT_RIFS, 1, what);
    expect_count(env, delta, CNT_RX_START, 2, what);
    expect_count(env, delta, CNT_LEGACY, format == FMT_LEGACY ? 2 : 1, what);
    expect_count(env, delta, CNT_HT, format == FMT_HT_MF ? 1 : 0, what);
    expect_count(env, delta, CNT_LOCK_LATE, 0, what);
    settle_down(env, what);
    missed += env.check.count() != errors;
  }
  note("%d of %d pairs failed, %zu locks from %.3f to %.3f us", missed, drawn + 1, lock_times.size(),
       lock_times.size() ? lock_times.min() : -1.0, lock_times.size() ? lock_times.max() : -1.0);
  if (lock_times.size()) figure("recv_rifs_lock_max_us", lock_times.max(), "<=", 4.8, "us");
  return fail_if_errors(env);
}

TestRegistrar r1("recv-sat-restart", 6000000, test_sat_restart);
TestRegistrar r2("recv-rifs-range", 6000000, test_rifs_range);
TestRegistrar r3("recv-rifs-wait0", 6000000, test_rifs_wait0);
TestRegistrar r4("recv-loss-before-sig", 6000000, test_loss_before_sig);
TestRegistrar r5("recv-late-relock", 6000000, test_late_relock);
TestRegistrar r6("recv-nbr-after-sat", 4000000, test_neighbour_after_sat);
TestRegistrar r7("recv-nbr-after-sat-sweep", 16000000, test_neighbour_after_sat_sweep);
TestRegistrar r8("recv-rifs-lock", 12000000, test_rifs_lock);
TestRegistrar r9("recv-nbr-lead", 3000000, test_neighbour_lead);

}  // namespace
