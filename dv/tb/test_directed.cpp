#include <algorithm>
#include <cmath>
#include <map>

#include "directed.h"
#include "tests.h"

// SHARED HELPERS, also used by the other directed test files
namespace directed {

uint32_t directed_mode(int bw, int band, int primary, uint32_t extra, int mask) {
  uint32_t mode = reg("MODE").reset_value();
  mode = field_insert("MODE", "CHAIN_MASK", mode, (uint32_t)mask);
  mode = field_insert("MODE", "BW", mode, (uint32_t)bw);
  mode = field_insert("MODE", "BAND", mode, (uint32_t)band);
  mode = field_insert("MODE", "PRIMARY", mode, (uint32_t)primary);
  return mode | extra;
}

// first beat timestamp at or after t on a stream of this spacing
int64_t beat_at_or_after(const Env &env, int64_t t, int spacing) {
  int64_t offset = t - env.ts0();
  return env.ts0() + (offset + spacing - 1) / spacing * spacing;
}

double lane_dbfs(Env &env, const std::vector<Beat> &beats, int chain, int64_t from, int64_t to) {
  double sum = 0;
  int64_t count = 0;
  for (const Beat &beat : beats) {
    int64_t ts = env.abs_of_ts(beat.ts);
    if (ts < from || ts >= to) continue;
    double i = (int16_t)(beat.lane[chain] & 0xffff), q = (int16_t)(beat.lane[chain] >> 16);
    sum += i * i + q * q;
    count++;
  }
  if (!count) return NAN;
  return 10.0 * std::log10(std::max(sum / (double)count, 1e-3) / 1073741824.0);
}

// lock window [from, to) of the first enable rise, or nullptr
const EnableReception *first_lock(Env &env, int64_t from, int64_t to) {
  for (const auto &rx : env.enables)
    if (rx.t0 >= from && rx.t0 < to) return &rx;
  return nullptr;
}

void expect_closed(Env &env, const std::vector<size_t> &index, bool abort, int64_t t1, const char *what) {
  for (int s = 0; s < 5; s++) {
    StreamMonitor &stream = env.demod.streams[s];
    if (index[s] >= stream.receptions.size()) {
      env.check.error("%s: no reception on %s", what, stream.name.c_str());
      continue;
    }
    const StreamReception &rx = stream.receptions[index[s]];
    if (!rx.closed) {
      env.check.error("%s: %s reception %d not closed", what, stream.name.c_str(), rx.num);
      continue;
    }
    if (rx.abort != abort)
      env.check.error("%s: %s tlast ABORT %d, expected %d", what, stream.name.c_str(), rx.abort, abort);
    if (t1 >= 0) {
      int64_t want = beat_at_or_after(env, t1, stream.spacing);
      if (rx.last_ts != want && !(rx.last_gap && rx.last_ts > want))
        env.check.error("%s: %s tlast at TS %lld, first beat at or after the close %lld is %lld", what,
                        stream.name.c_str(), (long long)rx.last_ts, (long long)t1, (long long)want);
    }
  }
}

std::vector<size_t> reception_marks(Env &env) {
  std::vector<size_t> marks;
  for (auto &stream : env.demod.streams) marks.push_back(stream.receptions.size());
  return marks;
}

bool idle_again(Env &env) { return wait_quiet(env, us(6), us(400)); }

// The commit is made with the front end running, so the swap is taken from LISTEN.
// A commit made before ENABLE is set is covered by its own test.
void bring_up_running(Env &env, const std::function<void()> &writes) {
  bring_up(env);
  if (env.configure(writes)) wait_quiet(env, 2560 + us(5), us(200));
}

double db_field(const std::string &name, const std::string &field, uint32_t word) {
  const Field *entry = reg(name).field(field);
  int32_t value = (int32_t)(field_value(name, field, word) << (32 - entry->width)) >> (32 - entry->width);
  return value / 4.0;
}

std::string state_story(const Env &env, int64_t from, int64_t to) {
  std::string story;
  int last = -1;
  for (const StatusSample &sample : env.trace) {
    if (sample.cycle < from || sample.cycle > to) continue;
    const int state = (int)(sample.value & 15);
    if (state != last && story.size() < 400)
      story += std::to_string((long long)(sample.cycle - from)) + ":" + state_name(state) + " ";
    last = state;
  }
  return story;
}

}  // namespace directed

namespace {

using namespace directed;

// REFERENCE PPDUS
std::shared_ptr<Ppdu> make_ofdm(Env &env, int format, int bw, double dbm, int64_t start, int data_symbols,
                                int color = 0) {
  PpduSpec spec;
  spec.format = format;
  spec.bw = bw;
  spec.power_dbm = dbm;
  spec.data_symbols = data_symbols;
  spec.color = color;
  return std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, start));
}

int strobes_between(Env &env, int64_t from, int64_t to) {
  int count = 0;
  for (const Strobe &strobe : env.strobes) count += strobe.cycle >= from && strobe.cycle <= to;
  return count;
}

// STATUS poll until SWAPPED; returns the first read that saw it, and the last that did not
bool wait_swap(Env &env, int64_t limit, int64_t &clear_at, int64_t &set_at) {
  int64_t deadline = env.now() + limit;
  clear_at = -1;
  while (env.now() < deadline) {
    uint32_t status = env.read("STATUS");
    int64_t sampled = env.now() - 1;
    if (status & 4u) {
      set_at = sampled;
      return true;
    }
    clear_at = sampled;
  }
  return false;
}

// CASE 1: PRIMARY CHANGE COMMITTED MID-PACKET AT 80 MHZ
struct SwapRun {
  int64_t commit_at = -1, clear_at = -1, set_at = -1;
};

std::string swap_run(Env &env, bool commit, int64_t commit_cycle, int64_t stop, SwapRun &run) {
  env.demod.streams[0].keep = true;
  env.demod.streams[3].keep = true;
  env.run_until([&] { return env.now() >= commit_cycle; }, commit_cycle - env.now() + 1);
  run.commit_at = env.now();
  env.write("MODE", directed_mode(2, 1, 3));
  if (commit) {
    env.commit();
    if (!wait_swap(env, stop - env.now(), run.clear_at, run.set_at)) return "no swap after the commit";
  }
  env.run_until([&] { return env.now() >= stop; }, stop - env.now() + 1);
  return "";
}

std::string test_primary_swap(Env &env, Args &args) {
  env.channel.bw = 2;
  bring_up_running(env, [&] { env.write("MODE", directed_mode(2, 1, 0)); });
  const int64_t begin = env.now();
  auto ppdu = make_ofdm(env, FMT_LEGACY, 2, -68, begin + us(2), 20);
  env.transmit(ppdu);
  const int64_t commit_cycle = ppdu->start + us(40);
  const int64_t stop = ppdu->end + us(50);

  // reference reception without the commit, same seed and schedule
  char program[] = "Vgdf_top";
  char *argv[] = {program, nullptr};
  Env reference(args, 1, argv);
  reference.watchdog_cycles = env.watchdog_cycles;
  reference.channel.bw = 2;
  bring_up_running(reference, [&] { reference.write("MODE", directed_mode(2, 1, 0)); });
  if (reference.now() != begin) return fail_if_errors(env, "reference run out of step after bring-up");
  auto copy = std::make_shared<Ppdu>(*ppdu);
  reference.transmit(copy);

  std::vector<size_t> marks = reception_marks(env);
  SwapRun run, ref_run;
  uint32_t detects = 0, rises = 0, saturations = 0;
  std::vector<std::pair<int64_t, int>> busy_changes;
  int last_busy = -1;
  int64_t swap_seen = -1;

  // main run, with the CCA record after the swap
  env.on_cycle = [&](Env &e) {
    int busy = e.dut->cca_primary_busy;
    if (busy != last_busy) busy_changes.push_back({e.now(), busy});
    last_busy = busy;
  };
  std::string reason = swap_run(env, true, commit_cycle, ppdu->end + us(6), run);
  if (!reason.empty()) return fail_if_errors(env, reason);
  swap_seen = run.set_at;
  detects = env.counter(CNT_DETECT);
  rises = env.counter(CNT_RISE);
  saturations = env.counter(CNT_SAT);
  size_t locks = env.enables.size();
  env.run_until([&] { return env.now() >= stop; }, stop - env.now() + 1);
  env.on_cycle = nullptr;
  reason = swap_run(reference, false, commit_cycle, stop, ref_run);
  if (reference.check.count())
    env.check.error("reference run: %llu errors, first: %s", (unsigned long long)reference.check.count(),
                    reference.check.first().c_str());

  // swap against tlast entry
  expect_closed(env, marks, false, ppdu->end, "80 MHz packet");
  int64_t entry = -1;
  for (int s = 0; s < 5; s++) {
    const auto &stream = env.demod.streams[s];
    if (marks[s] < stream.receptions.size())
      entry = std::max(entry, stream.receptions[marks[s]].last_ts + LATENCY);
  }
  note("commit at %lld, PPDU end %lld, last tlast entry %lld, swap between %lld and %lld (%+lld cycles from entry)",
       (long long)run.commit_at, (long long)ppdu->end, (long long)entry, (long long)run.clear_at,
       (long long)run.set_at, (long long)(run.set_at - entry));
  if (run.set_at < entry) env.check.error("swap by cycle %lld, before the last tlast entered its FIFO at %lld",
                                          (long long)run.set_at, (long long)entry);
  if (run.clear_at > entry + 40) env.check.error("swap still pending at %lld, %lld cycles after the last tlast entry",
                                                 (long long)run.clear_at, (long long)(run.clear_at - entry));
  uint32_t active = env.read(reg("MODE").addr + 0x200);
  if (field_value("MODE", "PRIMARY", active) != 3) env.check.error("active PRIMARY %u after the swap", field_value("MODE", "PRIMARY", active));

  // every beat up to tlast matches the reference run
  const int compared[2] = {0, 3};
  for (int s : compared) {
    const auto &stream = env.demod.streams[s];
    if (marks[s] >= stream.receptions.size()) continue;
    int64_t last = stream.receptions[marks[s]].last_ts;
    std::map<int64_t, const Beat *> expected;
    for (const Beat &beat : reference.demod.streams[s].history) {
      int64_t ts = reference.abs_of_ts(beat.ts);
      if (ts >= ppdu->start && ts <= last) expected[ts] = &beat;
    }
    int64_t checked = 0, differ = 0, first_differ = -1;
    for (const Beat &beat : stream.history) {
      int64_t ts = env.abs_of_ts(beat.ts);
      if (ts < ppdu->start || ts > last) continue;
      auto it = expected.find(ts);
      if (it == expected.end()) continue;
      checked++;
      const Beat &want = *it->second;
      bool same = std::equal(beat.lane, beat.lane + 4, want.lane) && beat.start == want.start &&
                  beat.last == want.last && beat.abort == want.abort && beat.ofdm == want.ofdm &&
                  beat.rx_num == want.rx_num;
      if (!same) {
        if (first_differ < 0) first_differ = ts;
        differ++;
      }
    }
    note("%s: %lld beats up to tlast compared with the reference run, %lld differ", stream.name.c_str(),
         (long long)checked, (long long)differ);
    if (checked < (last - ppdu->start) / stream.spacing / 2)
      env.check.error("%s: only %lld beats compared", stream.name.c_str(), (long long)checked);
    if (differ)
      env.check.error("%s: %lld beats up to tlast differ from the run without the commit, first at TS %lld",
                      stream.name.c_str(), (long long)differ, (long long)first_differ);
  }

  // quiet channel under the new primary
  env.channel.primary = 3;
  if (env.counter(CNT_DETECT) != detects || env.counter(CNT_RISE) != rises || env.counter(CNT_SAT) != saturations)
    env.check.error("event after the swap on a quiet channel: DETECT %u->%u RISE %u->%u SAT %u->%u", detects,
                    env.counter(CNT_DETECT), rises, env.counter(CNT_RISE), saturations, env.counter(CNT_SAT));
  if (env.enables.size() != locks) env.check.error("lock after the swap on a quiet channel");
  // busy from the swap, exactly one change to idle once the long window has refilled
  int level_after_swap = 1;
  std::vector<std::pair<int64_t, int>> after;
  for (auto &change : busy_changes) {
    if (change.first <= swap_seen + 4) level_after_swap = change.second;
    else after.push_back(change);
  }
  std::string record;
  for (auto &change : after)
    if (record.size() < 200) record += std::to_string(change.first - swap_seen) + ":" + std::to_string(change.second) + " ";
  note("cca_primary_busy changes after the swap (cycles from the swap:level): %s", record.c_str());
  const int64_t refill = 40 * 32;
  int64_t idle_from = after.empty() || after.back().second != 0 ? -1 : after.back().first;
  double refill_us = idle_from < 0 ? 1e9 : (double)(idle_from - swap_seen) / CYCLES_PER_US;
  figure("cca_busy_after_swap_us", refill_us, "<=", (refill + 128) / 320.0, "us");
  if (level_after_swap != 1) env.check.error("primary CCA not busy after the swap");
  if (after.size() != 1) env.check.error("primary CCA changed %zu times after the swap, expected one change to idle", after.size());
  if (idle_from < 0) env.check.error("primary CCA not idle at the end of the quiet period");
  else if (idle_from - swap_seen > refill + 128)
    env.check.error("primary CCA busy %.2f us after the swap, the long window is %.2f us", refill_us, refill / 320.0);
  return fail_if_errors(env);
}

// CASE 2: LOCK, THEN FAILURE BEFORE RX_START
enum Failure { SIG_NOT_OK, SIG_TIMEOUT, LOSS_BEFORE_SIG };

std::string fail_before_start(Env &env, Failure kind) {
  bring_up(env);
  const char *what[] = {"L-SIG ok = 0", "SIG timeout", "loss before L-SIG"};
  int data_symbols = kind == SIG_TIMEOUT ? 15 : 2;
  auto first = legacy(env, -78, env.now() + us(2), data_symbols, false);
  if (kind == SIG_NOT_OK) first->reports[0].ok = false;
  if (kind == SIG_TIMEOUT) first->reports.clear();
  if (kind == LOSS_BEFORE_SIG) {
    for (auto &chain : first->wave.chain) chain.resize(us(12));
    first->end = first->start + us(12);
    first->reports.clear();
  }
  std::vector<size_t> marks = reception_marks(env);
  size_t packets = env.mac.packets.size();
  uint32_t before[NUM_COUNTERS];
  env.counters(before);
  env.transmit(first);

  // abort decision: the machine leaves OFDM_SIG
  bool locked = wait_state(env, [](int s) { return s == ST_OFDM_SIG; }, us(40));
  if (!locked) return fail_if_errors(env, std::string(what[kind]) + ": first packet never reached OFDM_SIG");
  int64_t lock_at = env.now();
  if (!wait_state(env, [](int s) { return s != ST_OFDM_SIG; }, us(80)))
    return fail_if_errors(env, std::string(what[kind]) + ": machine stays in OFDM_SIG");
  int64_t decided = env.now();
  note("%s: OFDM_SIG from %lld, left to %s by %lld", what[kind], (long long)lock_at, state_name(env.state()),
       (long long)decided);

  // a stronger packet right behind the abort, while the aborted tlast is still in the delay
  auto second = legacy(env, -66, decided + us(0.5), 2, false);
  env.transmit(second);
  env.run_until([&] { return env.now() > second->end + us(12); }, us(200));
  env.reconcile();

  const EnableReception *rx = first_lock(env, first->start - us(1), first->start + us(12));
  if (!rx) env.check.error("%s: first packet not locked", what[kind]);
  int64_t close = -1;
  if (kind == SIG_TIMEOUT && rx) close = rx->t0 + reg("SIG_TIMEOUT").reset_value();
  for (size_t i = packets; i < env.mac.packets.size(); i++)
    if (env.mac.packets[i].start < second->start) env.check.error("%s: rx_start for the failed packet", what[kind]);
  expect_closed(env, marks, true, -1, what[kind]);
  for (int s = 0; s < 5; s++) {
    const StreamMonitor &stream = env.demod.streams[s];
    if (marks[s] + 1 >= stream.receptions.size()) {
      env.check.error("%s: %s has no reception after the aborted one", what[kind], stream.name.c_str());
      continue;
    }
    const StreamReception &aborted = stream.receptions[marks[s]], &next = stream.receptions[marks[s] + 1];
    if (close >= 0 && (aborted.last_ts < close - 2 || aborted.last_ts > close + stream.spacing + 4))
      env.check.error("%s: %s abort tlast at TS %lld, SIG timer expires at %lld", what[kind], stream.name.c_str(),
                      (long long)aborted.last_ts, (long long)close);
    if (next.start_ts <= aborted.last_ts)
      env.check.error("%s: %s START at TS %lld not after the abort tlast at %lld", what[kind], stream.name.c_str(),
                      (long long)next.start_ts, (long long)aborted.last_ts);
    if (next.num != ((aborted.num + 1) & 15))
      env.check.error("%s: %s RX_NUM %d after %d", what[kind], stream.name.c_str(), next.num, aborted.num);
    if (!next.closed || next.abort) env.check.error("%s: %s second reception not closed normally", what[kind], stream.name.c_str());
    if (s == 0)
      note("%s: abort tlast TS %lld (decision seen by %lld), next START TS %lld", what[kind], (long long)aborted.last_ts,
           (long long)decided, (long long)next.start_ts);
  }
  bool second_ok = false;
  for (size_t i = packets; i < env.mac.packets.size(); i++)
    second_ok |= env.mac.packets[i].start >= second->start && env.mac.packets[i].reason == 0;
  if (!second_ok) env.check.error("%s: packet behind the abort not received with a normal rx_end", what[kind]);
  int counter = kind == SIG_NOT_OK ? CNT_SIG_FAIL : kind == SIG_TIMEOUT ? CNT_TIMEOUT : CNT_LOSS;
  uint32_t count = env.counter(counter) - before[counter];
  if (kind != LOSS_BEFORE_SIG && count != 1) env.check.error("%s: %s counted %u times", what[kind], counter_name(counter), count);
  if (kind == LOSS_BEFORE_SIG && count < 1) env.check.error("%s: LOSS not counted", what[kind]);
  return fail_if_errors(env);
}

std::string test_sig_not_ok(Env &env, Args &) { return fail_before_start(env, SIG_NOT_OK); }
std::string test_sig_timeout(Env &env, Args &) { return fail_before_start(env, SIG_TIMEOUT); }
std::string test_loss_before_sig(Env &env, Args &) { return fail_before_start(env, LOSS_BEFORE_SIG); }

// CASE 3: 24 US ACK WITH A LATE L-SIG REPORT
std::string test_late_ack(Env &env, Args &) {
  bring_up(env);
  env.demod.decode_latency = us(2);
  auto ack = legacy(env, -70, env.now() + us(2), 1, false);
  if (ack->end - ack->start != us(24)) return fail_if_errors(env, "ACK is not 24 us long");
  std::vector<size_t> marks = reception_marks(env);
  size_t packets = env.mac.packets.size();
  PacketResult result = receive(env, ack, us(20));
  if (!result.rx) return fail_if_errors(env, "ACK not locked");
  int64_t report = -1;
  for (const Report &sent : env.demod.sent)
    if (sent.kind == FB_LSIG && sent.cycle > ack->start) report = sent.cycle;
  note("ACK %lld..%lld, lock at %lld, L-SIG report at %lld (%.2f us after the end)", (long long)ack->start,
       (long long)ack->end, (long long)result.rx->t0, (long long)report, (report - ack->end) / 320.0);
  if (report < ack->end) env.check.error("L-SIG report at %lld does not come after the PPDU end", (long long)report);
  if (env.mac.packets.size() != packets + 1) return fail_if_errors(env, "no rx_start for the ACK");
  const MacPacket &packet = env.mac.packets.back();
  if (packet.reason != 0) env.check.error("rx_end reason %d, expected 0", packet.reason);
  if (packet.end != packet.start + 1)
    env.check.error("rx_end %lld cycles after rx_start, expected the next cycle", (long long)(packet.end - packet.start));
  expect_closed(env, marks, false, ack->end, "late ACK");
  return fail_if_errors(env);
}

// CASE 4: LOCK TIME AT -10 AND +5 DBM
std::string test_lock_extremes(Env &env, Args &args) {
  const int count = args.packets > 0 ? args.packets : 4;
  bool ok = true;
  for (double dbm : {-10.0, 5.0}) {
    Stats lock;
    for (int i = 0; i < count; i++) {
      // each packet from a fresh reset, so one lock cannot disturb the next
      bring_up(env);
      auto ppdu = legacy(env, dbm, env.now() + us(1) + env.gen.pick(0, 319), 2, true);
      PacketResult result = receive(env, ppdu, us(8));
      note("%+.0f dBm packet %d: lock %.3f us, rx_start %d reason %d", dbm, i, result.lock_us, result.rx_start, result.reason);
      lock.add(result.rx ? result.lock_us : 1e9);
      if (!result.rx_start || result.reason != 0) env.check.error("%+.0f dBm packet %d not received normally", dbm, i);
    }
    char name[64];
    std::snprintf(name, sizeof name, "lock_%+.0fdBm_max_us", dbm);
    std::printf("%+.0f dBm: %zu packets, min %.3f us, mean %.3f us, max %.3f us\n", dbm, lock.size(), lock.min(),
                lock.mean(), lock.max());
    ok &= figure(name, lock.max(), "<=", 4.8, "us");
  }
  if (!ok) env.check.error("lock time beyond 4.8 us");
  return fail_if_errors(env);
}

// CASE 5: DEMODULATOR ENABLES UNDER BACKPRESSURE
std::string test_enable_backpressure(Env &env, Args &) {
  struct Hold { double before_us, after_us; } holds[] = {{0.6, 0.2}, {2.5, 0.5}};
  for (const Hold &hold : holds) {
    bring_up(env);
    auto ppdu = legacy(env, -68, env.now() + us(2), 4, false);
    int64_t offer = ppdu->end + LATENCY;
    for (auto &stream : env.demod.streams) stream.pressure.hold_low = {{offer - us(hold.before_us), offer + us(hold.after_us)}};
    std::vector<size_t> marks = reception_marks(env);
    uint64_t gaps[5];
    for (int s = 0; s < 5; s++) gaps[s] = env.demod.streams[s].gaps;
    std::vector<std::pair<int64_t, int>> level;
    int previous = 0;
    env.on_cycle = [&](Env &e) {
      int value = e.dut->ofdm_en;
      if (value != previous) level.push_back({e.now(), value});
      previous = value;
    };
    env.transmit(ppdu);
    env.run_until([&] { return env.now() > offer + us(8); }, us(200));
    env.on_cycle = nullptr;
    for (auto &stream : env.demod.streams) stream.pressure.hold_low.clear();
    env.reconcile();
    expect_closed(env, marks, false, ppdu->end, "backpressure at the end");

    // the level against the tags, in ADC time plus L
    if (level.size() != 2 || level[0].second != 1) {
      env.check.error("ofdm_en changed %zu times over one packet", level.size());
      continue;
    }
    const StreamMonitor &w160 = env.demod.streams[4];
    if (marks[4] >= w160.receptions.size()) continue;
    int64_t start_ts = w160.receptions[marks[4]].start_ts;
    int64_t rise = level[0].first, fall = level[1].first;
    note("hold %.1f us before the tlast offer: ofdm_en %lld..%lld, START TS %lld, PPDU end %lld", hold.before_us,
         (long long)rise, (long long)(fall - 1), (long long)start_ts, (long long)ppdu->end);
    if (rise - LATENCY > start_ts || rise - LATENCY <= start_ts - w160.spacing)
      env.check.error("ofdm_en rose at %lld, the w160 START beat TS %lld gives %lld..%lld", (long long)rise,
                      (long long)start_ts, (long long)(start_ts - w160.spacing + 1 + LATENCY), (long long)(start_ts + LATENCY));
    if (fall - 1 != ppdu->end + LATENCY)
      env.check.error("ofdm_en last high at %lld, expected PPDU end + L = %lld", (long long)(fall - 1),
                      (long long)(ppdu->end + LATENCY));
    int dropped = 0;
    for (int s = 0; s < 5; s++) dropped += env.demod.streams[s].gaps != gaps[s];
    if (hold.before_us > 1.0 && dropped != 5) env.check.error("long hold dropped beats on %d of 5 streams", dropped);
  }
  return fail_if_errors(env);
}

// CASE 6: RELOCK AT 40, 80 AND 160 MHZ
std::string relock_case(Env &env, int bw, int format, int primary) {
  env.channel.bw = bw;
  env.channel.primary = primary;
  bring_up_running(env, [&] { env.write("MODE", directed_mode(bw, 1, primary)); });
  env.demod.decode_latency = 960;
  const int leg = bw == 1 ? 2 : bw == 2 ? 3 : 4;
  env.demod.streams[leg].keep = true;
  env.demod.streams[leg].history.clear();
  env.demod.streams[0].keep = true;
  auto ppdu = make_ofdm(env, format, bw, -68, env.now() + us(2), 12);

  // The part from the STF on is 4 dB stronger, as with a beamformed HT, VHT or HE portion,
  // so a relock that left theta alone would miss the target by 4 dB.
  const float boost = (float)std::pow(10.0, 4.0 / 20.0);
  for (auto &chain : ppdu->wave.chain)
    for (size_t n = (size_t)(ppdu->stf2 - ppdu->start); n < chain.size(); n++) chain[n] *= boost;
  std::vector<size_t> marks = reception_marks(env);
  uint32_t late = env.counter(CNT_LATE_RELOCK);
  PacketResult result = receive(env, ppdu, us(10));
  if (!result.rx) return fail_if_errors(env, "packet not locked");
  if (!result.rx_start || result.reason != 0) env.check.error("no normal rx_start/rx_end");
  int64_t report = -1;
  for (const Report &sent : env.demod.sent)
    if (sent.cycle > ppdu->start && (sent.kind == FB_HTSIG || sent.kind == FB_VHTSIGA || sent.kind == FB_HESIGA))
      report = sent.cycle;
  note("%s %d MHz: STF %lld, first LTF %lld, relock report at %lld (field end + L + %lld)", format_name(format),
       20 << bw, (long long)ppdu->stf2, (long long)ppdu->ltf2, (long long)report,
       (long long)(report - ppdu->stf2 - LATENCY));
  if (env.counter(CNT_LATE_RELOCK) != late) env.check.error("on-time relock counted as late");

  // RELOCK tag and strobes
  for (int s = 0; s < 5; s++) {
    const StreamMonitor &stream = env.demod.streams[s];
    if (marks[s] >= stream.receptions.size()) {
      env.check.error("%s: no reception", stream.name.c_str());
      continue;
    }
    int64_t want = beat_at_or_after(env, ppdu->ltf2, stream.spacing);
    const StreamReception &rx = stream.receptions[marks[s]];
    if (rx.relock_ts != want)
      env.check.error("%s: RELOCK at TS %lld, first LTF beat is %lld", stream.name.c_str(), (long long)rx.relock_ts,
                      (long long)want);
  }
  int strobes = strobes_between(env, result.rx->t0, result.rx->t1);
  if (strobes) env.check.error("%d RFIC strobes inside the lock window", strobes);

  // RMS of the reported leg before and after relock
  // Before the relock the leg carries the fields from the L-LTF to the last SIG at the gain of the L-STF lock.
  const StreamMonitor &stream = env.demod.streams[leg];
  const double target = db_field("TARGET", "TD", reg("TARGET").reset_value());
  const double limit = 1.5;
  for (int c = 0; c < 4; c++) {
    double before = lane_dbfs(env, stream.history, c, result.rx->t0 + us(6), ppdu->stf2);
    double stf = lane_dbfs(env, stream.history, c, ppdu->stf2 + us(0.5), ppdu->ltf2);
    double after = lane_dbfs(env, stream.history, c, ppdu->ltf2, ppdu->end);
    double p20_after = lane_dbfs(env, env.demod.streams[0].history, c, ppdu->ltf2, ppdu->end);
    std::printf("%s chain %d: RMS before relock %.2f dBFS, boosted STF at the old theta %.2f, after %.2f dBFS "
                "(p20 %.2f), target %.2f\n", stream.name.c_str(), c, before, stf, after, p20_after, target);
    if (!(stf > target + 2.5)) env.check.error("%s chain %d: the 4 dB boost is not seen before the relock", stream.name.c_str(), c);
    char name[80];
    std::snprintf(name, sizeof name, "relock_%s_%dmhz_chain%d_rms_before_error_db", format_name(format), 20 << bw, c);
    if (!figure(name, std::isnan(before) ? 99 : std::fabs(before - target), "<=", limit, "dB"))
      env.check.error("%s chain %d RMS %.2f dBFS before relock, target %.2f", stream.name.c_str(), c, before, target);
    std::snprintf(name, sizeof name, "relock_%s_%dmhz_chain%d_rms_error_db", format_name(format), 20 << bw, c);
    if (!figure(name, std::isnan(after) ? 99 : std::fabs(after - target), "<=", limit, "dB"))
      env.check.error("%s chain %d RMS %.2f dBFS after relock, target %.2f", stream.name.c_str(), c, after, target);
  }
  return fail_if_errors(env);
}

// HT-MF WHOSE HT-SIG REPORT NEVER COMES
// The L-SIG report opens the reception, so the SIG timeout ends it with rx_end
// reason 4 (timeout), an ABORT close on every stream and IGNORE.
std::string test_htsig_timeout(Env &env, Args &) {
  bring_up(env);
  auto ppdu = make_ofdm(env, FMT_HT_MF, 0, -68, env.now() + us(2), 40);
  ppdu->reports.resize(1);
  std::vector<size_t> marks = reception_marks(env);
  uint32_t timeouts = env.counter(CNT_TIMEOUT);
  PacketResult result = receive(env, ppdu, us(20));
  if (!result.rx) return fail_if_errors(env, "HT-MF packet not locked");
  if (!result.rx_start) env.check.error("no rx_start after the L-SIG report");
  if (result.reason != 4) env.check.error("rx_end reason %d, expected 4 (timeout)", result.reason);
  const int64_t timeout_at = result.rx->t0 + reg("SIG_TIMEOUT").reset_value();
  note("HT-SIG timeout: lock %lld, rx_end %lld, lock + SIG_TIMEOUT %lld", (long long)result.rx->t0,
       (long long)result.rx_end, (long long)timeout_at);
  if (env.counter(CNT_TIMEOUT) != timeouts + 1)
    env.check.error("TIMEOUT counted %u times", env.counter(CNT_TIMEOUT) - timeouts);
  expect_closed(env, marks, true, -1, "HT-SIG timeout");
  return fail_if_errors(env);
}

std::string test_relock40(Env &env, Args &) { return relock_case(env, 1, FMT_VHT, 1); }
std::string test_relock80(Env &env, Args &) { return relock_case(env, 2, FMT_HE_SU, 2); }
std::string test_relock160(Env &env, Args &) { return relock_case(env, 3, FMT_VHT, 5); }
std::string test_relock_htmf(Env &env, Args &) { return relock_case(env, 1, FMT_HT_MF, 0); }

// COMMIT BEFORE ENABLE: the swap waits for ENABLE, then the packet is received
std::string test_commit_before_enable(Env &env, Args &) {
  env.channel.bw = 1;
  env.channel.primary = 1;
  uint32_t mode = directed_mode(1, 1, 1);
  bring_up(env, [&] { env.write("MODE", mode); });
  if (env.read(reg("MODE").addr + 0x200) != mode) env.check.error("active MODE not taken from the commit made before ENABLE");
  if (env.counter(CNT_SWAP) != 1) env.check.error("SWAP counted %u times", env.counter(CNT_SWAP));
  PacketResult result = receive(env, legacy(env, -70, env.now() + us(2), 2, false), us(10));
  if (!result.rx || !result.rx_start || result.reason != 0) env.check.error("packet after the swap not received normally");
  return fail_if_errors(env);
}

TestRegistrar c0("dir-commit-before-enable", 1000000, test_commit_before_enable);
TestRegistrar c1("dir-primary-swap", 1500000, test_primary_swap);
TestRegistrar c2a("dir-sig-not-ok", 1500000, test_sig_not_ok);
TestRegistrar c2b("dir-sig-timeout", 1500000, test_sig_timeout);
TestRegistrar c2h("dir-htsig-timeout", 1500000, test_htsig_timeout);
TestRegistrar c2c("dir-loss-before-sig", 1500000, test_loss_before_sig);
TestRegistrar c3("dir-late-ack", 1000000, test_late_ack);
TestRegistrar c4("dir-lock-extremes", 2000000, test_lock_extremes);
TestRegistrar c5("dir-enable-backpressure", 1500000, test_enable_backpressure);
TestRegistrar c6a("dir-relock-40", 1000000, test_relock40);
TestRegistrar c6b("dir-relock-80", 1000000, test_relock80);
TestRegistrar c6c("dir-relock-160", 1000000, test_relock160);
TestRegistrar c6d("dir-relock-htmf", 1000000, test_relock_htmf);

}  // namespace
