#include <algorithm>
#include <cmath>
#include <cstdint>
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

struct StreamMarks {
  size_t receptions, lost;
};

std::vector<StreamMarks> stream_marks(Env &env) {
  std::vector<StreamMarks> marks;
  for (auto &stream : env.demod.streams) marks.push_back({stream.receptions.size(), stream.lost.size()});
  return marks;
}

// Every reception from `marks` on either gets START and tlast on every stream,
// in order, with ABORT exactly when `aborts` says so, or is lost whole there
// (its lock and close fell in the window of one beat). Returns the receptions
// seen on p20, a lost one as a lock and a close at the beat that showed it.
std::vector<Closing> check_receptions(Env &env, const std::vector<StreamMarks> &marks, const std::vector<bool> &aborts,
                                      const char *phase) {
  std::vector<Closing> seen;
  const int wanted = (int)aborts.size();
  for (size_t s = 0; s < 5; s++) {
    const auto &stream = env.demod.streams[s];
    // receptions and lost ones in stream order, a lost one ahead of a START on its beat
    struct Entry {
      int64_t ts;
      bool lost;
      size_t index;
    };
    std::vector<Entry> order;
    for (size_t k = marks[s].receptions; k < stream.receptions.size(); k++)
      order.push_back({stream.receptions[k].start_ts, false, k});
    for (size_t k = marks[s].lost; k < stream.lost.size(); k++) {
      order.push_back({stream.lost[k].ts, true, k});
      if (stream.lost[k].gap)
        env.check.error("%s, %s: reception %d lost behind a GAP with tready high", phase, stream.name.c_str(),
                        stream.lost[k].num);
    }
    std::stable_sort(order.begin(), order.end(),
                     [](const Entry &a, const Entry &b) { return a.ts < b.ts || (a.ts == b.ts && a.lost && !b.lost); });
    if ((int)order.size() != wanted)
      env.check.error("%s, %s: %d receptions with START and %d lost whole for %d locks", phase, stream.name.c_str(),
                      (int)(stream.receptions.size() - marks[s].receptions), (int)(stream.lost.size() - marks[s].lost),
                      wanted);
    int64_t previous_last = -1;
    for (size_t index = 0; index < order.size(); index++) {
      if (order[index].lost) {
        const int64_t at = order[index].ts;
        if (s == 0) seen.push_back({at, at, false});
        continue;
      }
      const auto &rx = stream.receptions[order[index].index];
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
// every lock gets an L-SIG report of a PPDU that ended 4.8 us before the lock,
// so rx_end follows rx_start at once and the close goes to the lock time plus
// one. The STF after that end is the next packet. Its windows already lie
// clear of the end when RIFS is entered, even at SHORT_WIN 32, so RIFS takes it
// straight to FINE on the first update. The first fine write of the burst
// brings the ADC to TA, so the later ones strobe no chain and the loop settles
// on the next sample without a window restart.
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
  std::vector<StreamMarks> marks = stream_marks(env);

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
  marks = stream_marks(env);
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
    report.ppdu_end = e.now() - us(4.8);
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

// MERGED RECEPTION TAGS
// One RIFS burst on an endless L-STF, each lock closed by an L-SIG report whose
// PPDU ends at once or 1 us later. Three receptions end at once, so their lock
// and close tend to fall in the window of one p20 beat. Then tready is held low
// on every stream over a whole reception, over a close and the next lock, and
// over a close, a whole reception and the next lock. Every delivered beat of
// the burst is checked against the tag rules worked from the lock and close
// times that ofdm_en shows, and the three merged cases must each appear.
struct MergeHold {
  int from;
  bool from_close;
  int to;
  bool to_close;
};

// expected tags of a beat whose events are those after `after` up to `ts`
struct MergeTags {
  bool start = false, last = false, abort = false, ofdm = false, dsss = false;
  int rx_num = -1;
};

std::string test_stream_merge(Env &env, Args &args) {
  const double dbm = args.number("dbm", -45);
  // ppdu end after the lock (cycles), 0 for a PPDU that has already ended
  const std::vector<int64_t> length = {0, 0, 0, 320, 320, 320, 320, 320, 320, 320};
  const std::vector<MergeHold> holds = {{3, false, 3, true}, {4, true, 5, false}, {6, true, 8, false}};
  const int receptions = (int)length.size();
  bring_up(env, [&] {
    env.write_field("MODE", "RIFS_EN", 1);
    env.write_field("FLUSH", "FLUSH", 0);
    env.write_field("RFIC", "SETTLE", 16);
    env.write_field("LOOP", "N", 1);
    env.write_field("LOOP", "DEV", 255);
    env.write_field("OFDM", "WIN", 2);
    env.write_field("OFDM", "PLATEAU", 1);
    env.write_field("OFDM_X", "XTHRESH", 0);
    env.write_field("RIFS", "WAIT", 0);
    env.write_field("RIFS", "RANGE", 400);
  });
  env.demod.report_false_ofdm = false;
  std::vector<StreamMarks> marks = stream_marks(env);
  for (auto &stream : env.demod.streams) {
    stream.keep = true;
    stream.history.clear();
  }
  const int64_t burst_start = env.now();
  env.transmit(endless_stf(env, dbm, env.now() + us(1), us(30) * (receptions + 4)));

  // lock (polled) and close time of each reception, -1 until known
  std::vector<int64_t> lock_seen, close_at;
  std::vector<int> nums;
  std::vector<std::vector<size_t>> hold_slot(holds.size());
  auto anchor = [&](int rx, bool close) -> int64_t {
    if (rx >= (int)lock_seen.size()) return -1;
    return close ? close_at[rx] : lock_seen[rx];
  };
  int last_num = -1;
  env.on_cycle = [&](Env &e) {
    if (e.state() != ST_OFDM_SIG) return;
    const int num = (int)(e.status() >> 4) & 15;
    if (num == last_num || (int)lock_seen.size() == receptions) return;
    last_num = num;
    const int index = (int)lock_seen.size();
    lock_seen.push_back(e.now());
    nums.push_back(num);
    close_at.push_back(-1);
    if (index + 1 < receptions) {
      Report report;
      report.rx_num = num;
      report.kind = FB_LSIG;
      report.ok = true;
      report.format = FMT_LEGACY;
      report.ppdu_end = e.now() + length[index];
      report.field_end = e.now();
      e.demod.queue(report);
      close_at[index] = report.ppdu_end;
    }
    // A hold starts 16 beats and 48 cycles before the beat of its first event
    // is offered, so that beat finds the FIFO full, and ends 40 cycles after
    // the beat of its last event.
    for (size_t h = 0; h < holds.size(); h++) {
      const int64_t from = anchor(holds[h].from, holds[h].from_close);
      const int64_t to = anchor(holds[h].to, holds[h].to_close);
      for (auto &stream : e.demod.streams) {
        auto &windows = stream.pressure.hold_low;
        if (hold_slot[h].size() < 5 && from >= 0) {
          hold_slot[h].push_back(windows.size());
          windows.push_back({from + LATENCY - 16 * stream.spacing - 48, INT64_MAX});
        }
        if (hold_slot[h].size() == 5 && to >= 0)
          windows[hold_slot[h][stream.index]].second = to + LATENCY + 40 + stream.spacing;
      }
    }
  };
  env.enable(true);
  const bool all = env.run_until([&] { return (int)lock_seen.size() == receptions; }, us(20) * (receptions + 1));
  env.run(us(2));
  env.on_cycle = nullptr;
  if (!all) env.check.error("%d of %d receptions locked (state %s)", (int)lock_seen.size(), receptions,
                            state_name(env.state()));
  env.enable(false);
  env.run(2 * LATENCY + us(4));
  for (auto &stream : env.demod.streams) stream.pressure.hold_low.clear();
  env.reconcile();

  // LOCK AND CLOSE TIMES FROM OFDM_EN
  struct Rx {
    int64_t t0, t1;
    int num;
    bool abort;
  };
  std::vector<Rx> rx;
  for (const auto &en : env.enables)
    if (en.t0 >= burst_start && !en.dsss) rx.push_back({en.t0, en.t1, -1, false});
  if (rx.size() != nums.size()) {
    env.check.error("%zu enable rises for %zu locks", rx.size(), nums.size());
    return fail_if_errors(env);
  }
  for (size_t k = 0; k < rx.size(); k++) {
    rx[k].num = nums[k];
    rx[k].abort = (int)k + 1 == receptions;
    if (rx[k].t1 < 0) env.check.error("reception %d never closed", nums[k]);
  }
  // the last beat checked is the first at or after the close by ENABLE = 0
  const int64_t fall = rx.empty() ? env.now() : rx.back().t1 + 16;
  auto beat_at_or_after = [&](const Env &e, int64_t t, int spacing) {
    const int64_t offset = t - e.ts0();
    return e.ts0() + (offset + spacing - 1) / spacing * spacing;
  };

  // TAGS OF EVERY BEAT
  auto tags_of = [&](int spacing, int64_t after, int64_t ts) {
    MergeTags want;
    struct Event {
      int64_t time;
      bool lock;
      bool abort;
    };
    std::vector<Event> events;
    bool open_before = false;
    for (const Rx &r : rx) {
      const int64_t start = beat_at_or_after(env, r.t0, spacing), last = beat_at_or_after(env, r.t1, spacing);
      if (start > after && start <= ts) events.push_back({r.t0, true, false});
      if (last > after && last <= ts) events.push_back({r.t1, false, r.abort});
      if (start <= after && last > after) open_before = true;
      if (r.t0 <= ts) want.rx_num = r.num;
    }
    std::sort(events.begin(), events.end(), [](const Event &a, const Event &b) { return a.time < b.time; });
    want.last = !events.empty() && !events.front().lock;
    want.abort = want.last && events.front().abort;
    want.start = !events.empty() && events.back().lock;
    want.ofdm = want.start || open_before;
    return want;
  };
  int checked = 0;
  for (int s = 0; s < 5; s++) {
    const StreamMonitor &stream = env.demod.streams[s];
    int64_t after = -1;
    for (const Beat &beat : stream.history) {
      const int64_t ts = env.abs_of_ts(beat.ts);
      const int64_t span_after = after < 0 ? ts - stream.spacing : after;
      after = ts;
      if (ts < burst_start || ts > fall) continue;
      MergeTags want = tags_of(stream.spacing, span_after, ts);
      if (want.rx_num < 0) want.rx_num = beat.rx_num;  // before the burst
      checked++;
      if (beat.start != want.start || beat.last != want.last || beat.abort != want.abort || beat.ofdm != want.ofdm ||
          beat.dsss || beat.rx_num != want.rx_num)
        env.check.error("%s TS %lld: START %d tlast %d ABORT %d OFDM_EN %d DSSS_EN %d RX_NUM %d, the rules give "
                        "%d %d %d %d 0 %d", stream.name.c_str(), (long long)ts, beat.start, beat.last, beat.abort,
                        beat.ofdm, beat.dsss, beat.rx_num, want.start, want.last, want.abort, want.ofdm, want.rx_num);
    }
  }

  // THE MERGED CASES
  auto lost_on = [&](const StreamMonitor &stream, int num, bool gap) {
    for (size_t k = marks[stream.index].lost; k < stream.lost.size(); k++)
      if (stream.lost[k].num == num && stream.lost[k].gap == gap) return true;
    return false;
  };
  auto merged_beat = [&](const StreamMonitor &stream, int num) {
    for (const Beat &beat : stream.history)
      if (beat.start && beat.last && beat.gap && beat.rx_num == num) return true;
    return false;
  };
  int in_window = 0;
  if (rx.size() == (size_t)receptions) {
    const StreamMonitor &p20 = env.demod.streams[0];
    for (int k = 0; k < 3; k++)
      if (beat_at_or_after(env, rx[k].t0, 16) == beat_at_or_after(env, rx[k].t1, 16)) {
        in_window++;
        if (!lost_on(p20, rx[k].num, false))
          env.check.error("p20: reception %d locked and closed in one window is not shown lost", rx[k].num);
      }
    int dropped_whole = 0, close_start = 0, close_whole_start = 0;
    for (const StreamMonitor &stream : env.demod.streams) {
      dropped_whole += lost_on(stream, rx[3].num, true);
      close_start += merged_beat(stream, rx[5].num);
      close_whole_start += merged_beat(stream, rx[8].num) && lost_on(stream, rx[7].num, true);
    }
    std::printf("receptions %d, beats checked %d, p20 lock and close in one window %d of 3, dropped whole on %d of 5 "
                "streams, tlast and START on one beat on %d of 5, tlast, a whole reception and START on one beat on "
                "%d of 5\n", receptions, checked, in_window, dropped_whole, close_start, close_whole_start);
    if (!in_window) env.check.error("no reception locked and closed in one p20 window");
    if (dropped_whole != 5) env.check.error("reception %d dropped whole on %d of 5 streams", rx[3].num, dropped_whole);
    if (close_start != 5) env.check.error("tlast and the START of %d on one beat on %d of 5 streams", rx[5].num,
                                          close_start);
    if (close_whole_start != 5)
      env.check.error("tlast, whole reception %d and the START of %d on one beat on %d of 5 streams", rx[7].num,
                      rx[8].num, close_whole_start);
  }
  if (checked < 1000) env.check.error("only %d beats checked", checked);
  return fail_if_errors(env);
}

TestRegistrar evq_burst("evq-burst", 20000000, test_evq_burst);
TestRegistrar stream_merge("stream-merge", 20000000, test_stream_merge);

}  // namespace
