#include <algorithm>
#include <array>
#include <climits>
#include <cmath>
#include <cstdio>
#include <initializer_list>
#include <map>
#include <string>
#include <tuple>
#include <vector>

#include "directed.h"
#include "tests.h"

namespace {

using namespace directed;

const uint32_t MODE_DSSS_EN = 1u << 11, RIFS_EN = 1u << 12, TRACK_EN = 1u << 13, COLOR_EN = 1u << 14,
               OBSS_EN = 1u << 15;

// COUNTER AUDIT
// Counters the specification fixes for a case: packet types, every exit and the swap. A case names
// its increments, every other counter of the list must not move, and event counters get a range
// where the case needs one. RX_START and RX_ABORT are also held against the MAC pulses.
const int kFixed[] = {CNT_LEGACY,  CNT_HT,          CNT_VHT,       CNT_HE,       CNT_DSSS,     CNT_DSSS_5G,
                      CNT_WATCHDOG, CNT_SIG_FAIL,   CNT_TIMEOUT,   CNT_OBSS,     CNT_STALE,    CNT_LATE_RELOCK,
                      CNT_SAT_STEP3, CNT_RX_START,  CNT_RX_ABORT,  CNT_RIFS,     CNT_REFUSED,  CNT_SWAP,
                      CNT_LOCK_DEFER, CNT_LOCK_LATE};

struct Audit {
  std::array<uint32_t, NUM_COUNTERS> before{};
  size_t packets = 0;
  std::map<int, int> exact;
  std::map<int, std::pair<int, int>> range;
  std::vector<int> open;  // fixed counters left to the model in this case
};

void audit_start(Env &env, Audit &audit) {
  uint32_t values[NUM_COUNTERS];
  env.counters(values);
  std::copy(values, values + NUM_COUNTERS, audit.before.begin());
  audit.packets = env.mac.packets.size();
}

std::array<uint32_t, NUM_COUNTERS> audit_check(Env &env, const Audit &audit, const char *what) {
  uint32_t after[NUM_COUNTERS];
  env.counters(after);
  std::array<uint32_t, NUM_COUNTERS> delta{};
  std::string moved;
  for (int i = 0; i < NUM_COUNTERS; i++) {
    delta[i] = after[i] - audit.before[i];
    if (delta[i] && (i < CNT_OVF0 || i >= CNT_REFUSED)) moved += std::string(counter_name(i)) + "+" + std::to_string(delta[i]) + " ";
  }
  note("%s: counters %s", what, moved.c_str());
  for (int i : kFixed) {
    if (std::find(audit.open.begin(), audit.open.end(), i) != audit.open.end()) continue;
    auto it = audit.exact.find(i);
    const uint32_t want = it == audit.exact.end() ? 0 : (uint32_t)it->second;
    if (delta[i] != want) env.check.error("%s: %s +%u, expected +%u", what, counter_name(i), delta[i], want);
  }
  for (auto &entry : audit.range)
    if ((int)delta[entry.first] < entry.second.first || (int)delta[entry.first] > entry.second.second)
      env.check.error("%s: %s +%u, expected %d to %d", what, counter_name(entry.first), delta[entry.first],
                      entry.second.first, entry.second.second);
  uint32_t starts = 0, aborts = 0;
  for (size_t i = audit.packets; i < env.mac.packets.size(); i++) {
    starts++;
    aborts += env.mac.packets[i].end >= 0 && env.mac.packets[i].reason != 0;
  }
  if (delta[CNT_RX_START] != starts) env.check.error("%s: RX_START +%u, %u rx_start pulses", what, delta[CNT_RX_START], starts);
  if (delta[CNT_RX_ABORT] != aborts) env.check.error("%s: RX_ABORT +%u, %u abnormal rx_end", what, delta[CNT_RX_ABORT], aborts);
  return delta;
}

// REPORT INJECTION
// A report is on the feedback port in exactly cycle `at`. drive_fb runs ahead of the test hook in a
// cycle, so the report is queued in the cycle before.
struct Injection {
  int64_t at = -1;
  Report report;
};

void inject(Env &env, std::vector<Injection> *plan) {
  env.on_cycle = [plan](Env &e) {
    for (const Injection &item : *plan)
      if (item.at >= 0 && e.now() == item.at - 1) e.demod.queue(item.report);
  };
}

bool sent_at(const Env &env, int kind, int64_t at) {
  for (const Report &sent : env.demod.sent)
    if (sent.kind == kind && sent.cycle == at) return true;
  return false;
}

int current_rx_num(const Env &env) { return (int)((env.status() >> 4) & 15); }

Report report_for(const Env &env, const Ppdu &ppdu, int kind, int64_t field_end) {
  Report report;
  report.rx_num = current_rx_num(env);
  report.kind = kind;
  report.ok = true;
  report.format = ppdu.spec.format;
  report.bw = ppdu.spec.bw;
  report.color = ppdu.spec.color;
  report.ppdu_end = ppdu.end;
  report.field_end = field_end;
  return report;
}

std::shared_ptr<Ppdu> make_ppdu(Env &env, int format, int bw, double dbm, int64_t start, int data_symbols,
                                int color = 0) {
  PpduSpec spec;
  spec.format = format;
  spec.bw = bw;
  spec.power_dbm = dbm;
  spec.data_symbols = data_symbols;
  spec.color = color;
  if (format == FMT_DSSS) return std::make_shared<Ppdu>(env.gen.dsss(spec, env.channel, start));
  return std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, start));
}

bool wait_lock(Env &env, size_t locks, int64_t limit) {
  return env.run_until([&] { return env.enables.size() > locks; }, limit);
}

bool state_seen(const Env &env, int64_t from, int64_t to, int state) {
  for (const StatusSample &sample : env.trace)
    if (sample.cycle >= from && sample.cycle < to && (int)(sample.value & 15) == state) return true;
  return false;
}

// Every stream: the reception after `marks` starts after the tlast of the one at `marks`.
void expect_in_order(Env &env, const std::vector<size_t> &marks, const char *what) {
  for (int s = 0; s < 5; s++) {
    const StreamMonitor &stream = env.demod.streams[s];
    if (marks[s] + 1 >= stream.receptions.size()) {
      env.check.error("%s: %s has fewer than two receptions", what, stream.name.c_str());
      continue;
    }
    const StreamReception &a = stream.receptions[marks[s]], &b = stream.receptions[marks[s] + 1];
    if (!a.closed || b.start_ts <= a.last_ts)
      env.check.error("%s: %s START at TS %lld, previous tlast at %lld", what, stream.name.c_str(),
                      (long long)b.start_ts, (long long)a.last_ts);
    if (b.num != ((a.num + 1) & 15)) env.check.error("%s: %s RX_NUM %d after %d", what, stream.name.c_str(), b.num, a.num);
  }
}

// A second block on the same seed, run to completion beside the test's own.
std::string side_run(Args &args, int64_t watchdog, const std::function<void(Env &)> &body) {
  char program[] = "Vgdf_top";
  char *argv[] = {program, nullptr};
  Env side(args, 1, argv);
  side.watchdog_cycles = watchdog;
  body(side);
  side.final_checks(true);
  side.reconcile();
  if (!side.check.count()) return "";
  return std::to_string(side.check.count()) + " errors, first: " + side.check.first();
}

// FEEDBACK AGAINST AN EXIT IN THE SAME CYCLE
// An L-SIG report in the decision cycle of the SIG timeout (lock + SIG_TO) or of the fall of
// ENABLE loses to the exit and counts STALE. The same report one cycle earlier is accepted, so
// rx_start comes in the exit cycle and the exit then ends the PPDU it opened.
std::string test_fb_exit_order(Env &env, Args &) {
  const int sig_to = reset_field("SIG_TIMEOUT", "SIG_TO");
  for (int disable = 0; disable < 2; disable++) {
    for (int early = 0; early < 2; early++) {
      char what[96];
      std::snprintf(what, sizeof what, "%s, L-SIG %s", disable ? "ENABLE falls" : "SIG timeout",
                    early ? "one cycle before the exit" : "in the exit cycle");
      bring_up(env);
      auto ppdu = legacy(env, -70, env.now() + us(2), 15, false);
      ppdu->reports.clear();
      const std::vector<size_t> marks = reception_marks(env);
      Audit audit;
      audit_start(env, audit);
      const size_t locks = env.enables.size();
      env.transmit(ppdu);
      if (!wait_lock(env, locks, us(40))) {
        env.check.error("%s: packet not locked", what);
        continue;
      }
      const int64_t t0 = env.enables.back().t0;
      std::vector<Injection> plan(1);
      plan[0].report = report_for(env, *ppdu, FB_LSIG, ppdu->start + us(20));
      inject(env, &plan);
      int64_t exit = -1;
      if (!disable) {
        exit = t0 + sig_to;
        plan[0].at = exit - early;
        env.run_until([&] { return env.now() > ppdu->end + us(12); }, us(200));
      } else {
        env.run(us(1));
        env.polling = false;
        env.run(4);
        for (auto &stream : env.demod.streams) {
          stream.allow_jump = true;
          stream.jump_until = INT64_MAX;
        }
        // with the poll off the write takes setup in this cycle and access in the next
        exit = env.now() + 2;
        plan[0].at = exit - early;
        ApbTransfer off;
        off.addr = reg("CTRL").addr;
        off.write = true;
        off.data = 0;
        const int64_t access = env.issue(off)->access_cycle;
        if (access + 1 != exit) env.check.error("%s: ENABLE write completed in %lld, planned %lld", what, (long long)access, (long long)(exit - 1));
        env.run_until([&] { return env.now() > ppdu->end + us(2); }, us(200));
        env.polling = true;
        env.enable(true);
        env.run(us(8));
      }
      env.on_cycle = nullptr;
      env.reconcile();
      if (!sent_at(env, FB_LSIG, plan[0].at)) env.check.error("%s: report not on the port in cycle %lld", what, (long long)plan[0].at);

      const MacPacket *packet = env.mac.packets.size() > audit.packets ? &env.mac.packets[audit.packets] : nullptr;
      note("%s: lock %lld, exit decision %lld, report %lld, rx_start %lld rx_end %lld reason %d", what, (long long)t0,
           (long long)exit, (long long)plan[0].at, packet ? (long long)packet->start : -1LL,
           packet ? (long long)packet->end : -1LL, packet ? packet->reason : -1);
      Audit &want = audit;
      if (early) {
        if (!packet || packet->start != exit) env.check.error("%s: rx_start not in the exit cycle %lld", what, (long long)exit);
        want.exact[CNT_LEGACY] = 1;
        want.exact[CNT_RX_START] = 1;
        if (disable) {
          if (packet && (packet->end != exit + 1 || packet->reason != 5))
            env.check.error("%s: rx_end %lld reason %d, expected %lld reason 5", what, (long long)packet->end, packet->reason,
                            (long long)(exit + 1));
          want.exact[CNT_RX_ABORT] = 1;
          expect_closed(env, marks, true, exit, what);
        } else {
          if (packet && packet->reason != 0) env.check.error("%s: rx_end reason %d, expected a normal end", what, packet->reason);
          expect_closed(env, marks, false, ppdu->end, what);
        }
      } else {
        if (packet) env.check.error("%s: rx_start at %lld from a report that lost to the exit", what, (long long)packet->start);
        want.exact[CNT_STALE] = 1;
        if (!disable) want.exact[CNT_TIMEOUT] = 1;
        expect_closed(env, marks, true, exit, what);
      }
      audit_check(env, want, what);
    }
  }
  return fail_if_errors(env);
}

// REPORT MEETING THE RECEPTION'S OWN EVENTS
// Normal end: a VHT PPDU cut at E, whose L-SIG reports the end E. The end is decided in E - 1 and
// rx_end pulses in E. A VHT-SIG-A report in the decision cycle loses to the normal end (STALE, no VHT
// count), as one after it does, while one two cycles before E is accepted (VHT counted). Lock: an
// L-SIG with the new reception number in the cycle before the lock t0 is stale, in t0 and t0 + 1 it
// is accepted. Either way one L-SIG of the two sent is taken and the other counts STALE. t0 comes
// from a first block on the same seed, since the lock cannot be told in advance.
void meet_end_case(Env &env, int offset) {
  char what[64];
  std::snprintf(what, sizeof what, "VHT-SIG-A at the reported end %+d", offset);
  bring_up(env);
  auto ppdu = make_ppdu(env, FMT_VHT, 0, -68, env.now() + us(2), 6);
  const int64_t end = ppdu->start + us(34);
  for (auto &chain : ppdu->wave.chain) chain.resize((size_t)(end - ppdu->start));
  ppdu->end = end;
  ppdu->reports.clear();
  const std::vector<size_t> marks = reception_marks(env);
  Audit audit;
  audit_start(env, audit);
  const size_t locks = env.enables.size();
  env.transmit(ppdu);
  if (!wait_lock(env, locks, us(20))) {
    env.check.error("%s: packet not locked", what);
    return;
  }
  std::vector<Injection> plan(2);
  plan[0].report = report_for(env, *ppdu, FB_LSIG, ppdu->start + us(20));
  plan[0].at = ppdu->start + us(20) + LATENCY + 640;
  plan[1].report = report_for(env, *ppdu, FB_VHTSIGA, ppdu->stf2);
  plan[1].at = end + offset;
  inject(env, &plan);
  env.run_until([&] { return env.now() > end + us(12); }, us(60));
  env.on_cycle = nullptr;
  env.reconcile();
  for (const Injection &item : plan)
    if (!sent_at(env, item.report.kind, item.at)) env.check.error("%s: report kind %d not sent in %lld", what, item.report.kind, (long long)item.at);
  const MacPacket *packet = env.mac.packets.size() == audit.packets + 1 ? &env.mac.packets.back() : nullptr;
  note("%s: E %lld, VHT-SIG-A %lld, rx_start %lld, rx_end %lld reason %d", what, (long long)end, (long long)plan[1].at,
       packet ? (long long)packet->start : -1LL, packet ? (long long)packet->end : -1LL, packet ? packet->reason : -1);
  if (!packet || packet->end != end || packet->reason != 0) env.check.error("%s: no single normal rx_end at E", what);
  expect_closed(env, marks, false, end, what);
  audit.exact[CNT_RX_START] = 1;
  if (offset < -1) {
    audit.exact[CNT_VHT] = 1;
    audit.open = {CNT_LATE_RELOCK};
  } else {
    audit.exact[CNT_STALE] = 1;
  }
  audit_check(env, audit, what);
}

struct MeetLock {
  int64_t t0 = -1;
  int64_t rx_start = -1;
};

// offset: the L-SIG cycle against t0, or none for the first block
void meet_lock_case(Env &env, int64_t t0, int offset, MeetLock &seen) {
  char what[64];
  std::snprintf(what, sizeof what, t0 < 0 ? "lock cycle probe" : "L-SIG at the lock %+d", offset);
  bring_up(env);
  auto ppdu = legacy(env, -70, env.now() + us(2), 4, false);
  const std::vector<size_t> marks = reception_marks(env);
  Audit audit;
  audit_start(env, audit);
  const size_t locks = env.enables.size();
  std::vector<Injection> plan;
  if (t0 >= 0) {
    Injection item;
    item.report = report_for(env, *ppdu, FB_LSIG, ppdu->start + us(20));
    item.report.rx_num = (current_rx_num(env) + 1) & 15;
    item.at = t0 + offset;
    plan.push_back(item);
  }
  inject(env, &plan);
  env.transmit(ppdu);
  env.run_until([&] { return env.now() > ppdu->end + us(12); }, us(100));
  env.on_cycle = nullptr;
  env.reconcile();
  if (env.enables.size() > locks) seen.t0 = env.enables[locks].t0;
  const MacPacket *packet = env.mac.packets.size() == audit.packets + 1 ? &env.mac.packets.back() : nullptr;
  if (packet) seen.rx_start = packet->start;
  note("%s: lock %lld, rx_start %lld, rx_end %lld reason %d", what, (long long)seen.t0, (long long)seen.rx_start,
       packet ? (long long)packet->end : -1LL, packet ? packet->reason : -1);
  if (!packet || packet->reason != 0) env.check.error("%s: no single normal reception", what);
  expect_closed(env, marks, false, ppdu->end, what);
  audit.exact = {{CNT_LEGACY, 1}, {CNT_RX_START, 1}};
  if (t0 < 0) {
    audit_check(env, audit, what);
    return;
  }
  if (!sent_at(env, FB_LSIG, plan[0].at)) env.check.error("%s: report not sent in %lld", what, (long long)plan[0].at);
  if (seen.t0 != t0) env.check.error("%s: lock at %lld, the first block locked at %lld", what, (long long)seen.t0, (long long)t0);
  audit.exact[CNT_STALE] = 1;
  const bool early_taken = packet && packet->start == plan[0].at + 1;
  if (offset < 0 && early_taken) env.check.error("%s: report before the lock accepted", what);
  if (offset >= 0 && !early_taken) env.check.error("%s: report in or after the lock cycle not accepted", what);
  note("%s: the report in %lld was %s", what, (long long)plan[0].at, early_taken ? "accepted" : "dropped");
  audit_check(env, audit, what);
}

std::string test_fb_meet_end(Env &env, Args &) {
  for (int offset = -2; offset <= 1; offset++) meet_end_case(env, offset);
  return fail_if_errors(env);
}

std::string test_fb_meet_lock(Env &env, Args &args) {
  MeetLock probe;
  std::string side = side_run(args, env.watchdog_cycles, [&](Env &e) { meet_lock_case(e, -1, 0, probe); });
  if (!side.empty()) env.check.error("first block: %s", side.c_str());
  if (probe.t0 < 0) return fail_if_errors(env, "first block did not lock");
  for (int offset : {-1, 0}) {
    MeetLock seen;
    side = side_run(args, env.watchdog_cycles, [&](Env &e) { meet_lock_case(e, probe.t0, offset, seen); });
    if (!side.empty()) env.check.error("block with the report at the lock %+d: %s", offset, side.c_str());
  }
  // this block, fresh like the others, takes the report one cycle after the lock
  MeetLock seen;
  meet_lock_case(env, probe.t0, 1, seen);
  return fail_if_errors(env);
}

// REPORT MEETING A LOSS EXIT
// An HT-MF PPDU cut 30 us in, in its HT-STF, after its L-SIG was accepted, so the loss ends it in
// OFDM_SIG with rx_end LOSS. A first run on the seed finds the decision cycle D of that exit, the
// cycle before its rx_end. An HT-SIG report in D loses to the exit and counts STALE, one in D - 1
// acts (no STALE), and the reception ends with rx_end LOSS either way.
struct MeetLoss {
  int64_t decision = -1;
  int64_t rx_end = -1;
};

void meet_loss_case(Env &env, int64_t decision, int offset, MeetLoss &seen) {
  char what[64];
  std::snprintf(what, sizeof what, decision < 0 ? "loss exit probe" : "HT-SIG at the loss exit %+d", offset);
  bring_up(env);
  auto ppdu = make_ppdu(env, FMT_HT_MF, 0, -70, env.now() + us(2), 20);
  const int64_t cut = ppdu->start + us(30);
  for (auto &chain : ppdu->wave.chain) chain.resize((size_t)(cut - ppdu->start));
  ppdu->reports.resize(1);
  const std::vector<size_t> marks = reception_marks(env);
  Audit audit;
  audit_start(env, audit);
  std::vector<Injection> plan;
  if (decision >= 0) {
    Injection item;
    item.report = report_for(env, *ppdu, FB_HTSIG, ppdu->stf2);
    item.report.rx_num = (current_rx_num(env) + 1) & 15;
    item.at = decision + offset;
    plan.push_back(item);
  }
  inject(env, &plan);
  env.transmit(ppdu);
  env.run_until([&] { return env.now() > cut + us(12); }, us(100));
  env.on_cycle = nullptr;
  env.reconcile();
  const MacPacket *packet = env.mac.packets.size() == audit.packets + 1 ? &env.mac.packets.back() : nullptr;
  // the exit is decided in the cycle before its rx_end (state machine notes, Timing conventions)
  if (packet) {
    seen.rx_end = packet->end;
    seen.decision = packet->end - 1;
  }
  note("%s: cut %lld, exit decision %lld, rx_end %lld reason %d", what, (long long)cut, (long long)seen.decision,
       packet ? (long long)packet->end : -1LL, packet ? packet->reason : -1);
  if (!packet || packet->reason != 1) env.check.error("%s: no single rx_end with reason LOSS", what);
  expect_closed(env, marks, true, -1, what);
  audit.exact = {{CNT_HT, 1}, {CNT_RX_START, 1}, {CNT_RX_ABORT, 1}};
  audit.range[CNT_LOSS] = {1, 1000};
  if (decision >= 0) {
    if (!sent_at(env, FB_HTSIG, plan[0].at)) env.check.error("%s: report not sent in %lld", what, (long long)plan[0].at);
    if (seen.decision != decision)
      env.check.error("%s: exit decided in %lld, the first run in %lld", what, (long long)seen.decision, (long long)decision);
    if (offset == 0) audit.exact[CNT_STALE] = 1;
    else audit.open = {CNT_LATE_RELOCK};
  }
  audit_check(env, audit, what);
}

std::string test_fb_meet_loss(Env &env, Args &args) {
  MeetLoss probe;
  std::string side = side_run(args, env.watchdog_cycles, [&](Env &e) { meet_loss_case(e, -1, 0, probe); });
  if (!side.empty()) env.check.error("first run: %s", side.c_str());
  if (probe.decision < 0) return fail_if_errors(env, "first run: no loss exit found");
  side = side_run(args, env.watchdog_cycles, [&](Env &e) {
    MeetLoss seen;
    meet_loss_case(e, probe.decision, -1, seen);
  });
  if (!side.empty()) env.check.error("run with the report one cycle before the exit: %s", side.c_str());
  MeetLoss seen;
  meet_loss_case(env, probe.decision, 0, seen);
  return fail_if_errors(env);
}

// DURATION THAT ENDS THE RECEPTION
// A 24 us ACK whose L-SIG report comes from 2 cycles before to 2 cycles after its end e. rx_start
// follows the report by one cycle and rx_end falls at max(e, rx_start + 1); tlast closes every
// stream on the first beat at or after e, with no ABORT.
std::string test_fb_end(Env &env, Args &) {
  for (int offset = -2; offset <= 2; offset++) {
    char what[64];
    std::snprintf(what, sizeof what, "L-SIG report at PPDU end %+d", offset);
    bring_up(env);
    auto ack = legacy(env, -70, env.now() + us(2), 1, false);
    ack->reports.clear();
    const std::vector<size_t> marks = reception_marks(env);
    Audit audit;
    audit_start(env, audit);
    const size_t locks = env.enables.size();
    env.transmit(ack);
    if (!wait_lock(env, locks, us(20))) {
      env.check.error("%s: ACK not locked", what);
      continue;
    }
    std::vector<Injection> plan(1);
    plan[0].report = report_for(env, *ack, FB_LSIG, ack->start + us(20));
    plan[0].at = ack->end + offset;
    inject(env, &plan);
    env.run_until([&] { return env.now() > ack->end + us(12); }, us(60));
    env.on_cycle = nullptr;
    env.reconcile();
    if (!sent_at(env, FB_LSIG, plan[0].at)) env.check.error("%s: report not on the port in cycle %lld", what, (long long)plan[0].at);
    if (env.mac.packets.size() != audit.packets + 1) {
      env.check.error("%s: %zu rx_start pulses", what, env.mac.packets.size() - audit.packets);
    } else {
      const MacPacket &packet = env.mac.packets.back();
      const int64_t end = std::max(ack->end, plan[0].at + 2);
      note("%s: report %lld, rx_start %lld, rx_end %lld reason %d, PPDU end %lld", what, (long long)plan[0].at,
           (long long)packet.start, (long long)packet.end, packet.reason, (long long)ack->end);
      if (packet.start != plan[0].at + 1) env.check.error("%s: rx_start %lld, report %lld", what, (long long)packet.start, (long long)plan[0].at);
      if (packet.end != end || packet.reason != 0)
        env.check.error("%s: rx_end %lld reason %d, expected %lld reason 0", what, (long long)packet.end, packet.reason,
                        (long long)end);
    }
    expect_closed(env, marks, false, ack->end, what);
    audit.exact[CNT_LEGACY] = 1;
    audit.exact[CNT_RX_START] = 1;
    audit_check(env, audit, what);
  }
  return fail_if_errors(env);
}

// RELOCK AT THE EDGE OF ITS LIMITS
// VHT-SIG-A reported in exactly cycle field_end + L + 960, the last on-time cycle, with HIST_WAIT
// at its reset value and at 64 (lowest of its range): RELOCK on the first LTF beat of every stream,
// no LATE_RELOCK. With HIST_WAIT 0 the history read cannot complete within one cycle, so the relock
// is dropped: no RELOCK tag, THETA kept, LATE_RELOCK once, and the reception still ends normally.
std::string test_relock_edge(Env &env, Args &) {
  const int waits[] = {-1, 64, 0};
  for (int hist_wait : waits) {
    char what[64];
    std::snprintf(what, sizeof what, "relock at +960, HIST_WAIT %d",
                  hist_wait < 0 ? reset_field("LOCK_TIME", "HIST_WAIT") : hist_wait);
    if (hist_wait < 0) {
      bring_up(env);
    } else {
      bring_up_running(env, [&] {
        env.write("LOCK_TIME", field_insert("LOCK_TIME", "HIST_WAIT", reg("LOCK_TIME").reset_value(), (uint32_t)hist_wait));
      });
    }
    const bool dropped = hist_wait >= 0 && hist_wait < 59;
    auto ppdu = make_ppdu(env, FMT_VHT, 0, -68, env.now() + us(2), 6);
    ppdu->reports.resize(1);
    const std::vector<size_t> marks = reception_marks(env);
    Audit audit;
    audit_start(env, audit);
    const size_t locks = env.enables.size();
    env.transmit(ppdu);
    if (!wait_lock(env, locks, us(20))) {
      env.check.error("%s: packet not locked", what);
      continue;
    }
    std::vector<Injection> plan(1);
    plan[0].report = report_for(env, *ppdu, FB_VHTSIGA, ppdu->stf2);
    plan[0].at = ppdu->stf2 + LATENCY + 960;
    inject(env, &plan);
    env.run_until([&] { return env.now() >= plan[0].at - 200; }, us(60));
    uint32_t theta_before[4];
    for (int c = 0; c < 4; c++) theta_before[c] = field_value("CHAIN_GAIN0", "THETA", env.read(reg("CHAIN_GAIN0").addr + 4 * c));
    env.run_until([&] { return env.now() >= plan[0].at + 400; }, us(4));
    int theta_moved = 0;
    for (int c = 0; c < 4; c++)
      theta_moved += field_value("CHAIN_GAIN0", "THETA", env.read(reg("CHAIN_GAIN0").addr + 4 * c)) != theta_before[c];
    env.on_cycle = nullptr;
    env.run_until([&] { return env.now() > ppdu->end + us(10); }, us(100));
    env.reconcile();
    if (!sent_at(env, FB_VHTSIGA, plan[0].at)) env.check.error("%s: report not on the port in cycle %lld", what, (long long)plan[0].at);
    for (int s = 0; s < 5; s++) {
      const StreamMonitor &stream = env.demod.streams[s];
      if (marks[s] >= stream.receptions.size()) continue;
      const int64_t tag = stream.receptions[marks[s]].relock_ts;
      const int64_t want = dropped ? -1 : beat_at_or_after(env, ppdu->ltf2, stream.spacing);
      if (tag != want)
        env.check.error("%s: %s RELOCK at TS %lld, expected %lld (first LTF %lld)", what, stream.name.c_str(), (long long)tag,
                        (long long)want, (long long)ppdu->ltf2);
    }
    note("%s: THETA changed on %d chains across the report", what, theta_moved);
    if (dropped && theta_moved) env.check.error("%s: THETA changed on %d chains after a dropped relock", what, theta_moved);
    if (env.mac.packets.size() != audit.packets + 1 || env.mac.packets.back().reason != 0)
      env.check.error("%s: no single normal reception", what);
    expect_closed(env, marks, false, ppdu->end, what);
    audit.exact[CNT_VHT] = 1;
    audit.exact[CNT_RX_START] = 1;
    if (dropped) audit.exact[CNT_LATE_RELOCK] = 1;
    audit_check(env, audit, what);
  }
  return fail_if_errors(env);
}

// OBSS-PD AT ITS THRESHOLD
// The power compared is the primary short-window power stored at the lock. A first block on the
// seed reads it from the model (OBSS_THRESH at its lowest, so nothing terminates), a second runs
// with OBSS_THRESH one step above it and must terminate, and this block runs with OBSS_THRESH equal
// to it, which is not below, and must receive the PPDU. Then an other-color PPDU above the
// threshold, one below it with OBSS_EN clear, and an own-color one below it are received.
struct ObssSeen {
  int64_t t0 = -1;
  int stored = INT_MIN;
};

void obss_case(Env &env, uint32_t mode, int thresh_q, double dbm, int color, bool terminate, const char *what,
               ObssSeen *seen) {
  bring_up_running(env, [&] {
    env.write("MODE", mode);
    env.write("OBSS_PD", (uint32_t)thresh_q & 0xfffu);
  });
  auto ppdu = make_ppdu(env, FMT_HE_SU, 0, dbm, env.now() + us(2), 3, color);
  const std::vector<size_t> marks = reception_marks(env);
  Audit audit;
  audit_start(env, audit);
  const size_t locks = env.enables.size();
  env.transmit(ppdu);
  if (!wait_lock(env, locks, us(20))) {
    env.check.error("%s: packet not locked", what);
    return;
  }
  if (seen && env.scoreboard && env.scoreboard->ready()) {
    seen->t0 = env.enables.back().t0;
    seen->stored = env.scoreboard->model().fsm().stored_p20();
  }
  env.run_until([&] { return env.now() > ppdu->end + us(10); }, us(100));
  env.reconcile();
  int64_t sig_a = -1;
  for (const Report &sent : env.demod.sent)
    if (sent.kind == FB_HESIGA && sent.cycle > ppdu->start) sig_a = sent.cycle;
  const MacPacket *packet = env.mac.packets.size() == audit.packets + 1 ? &env.mac.packets.back() : nullptr;
  note("%s: OBSS_THRESH %.2f dBm, stored power %.2f dBm, HE-SIG-A report %lld, rx_end %lld reason %d", what,
       thresh_q / 4.0, seen ? seen->stored / 4.0 : NAN, (long long)sig_a, packet ? (long long)packet->end : -1LL,
       packet ? packet->reason : -1);
  if (!packet) {
    env.check.error("%s: no single rx_start", what);
  } else if (terminate) {
    if (packet->reason != 2 || sig_a < 0 || packet->end < sig_a || packet->end > sig_a + 8)
      env.check.error("%s: rx_end %lld reason %d, expected OBSS-PD within 8 cycles of the report at %lld", what,
                      (long long)packet->end, packet->reason, (long long)sig_a);
  } else if (packet->reason != 0) {
    env.check.error("%s: rx_end reason %d, expected a normal end", what, packet->reason);
  }
  expect_closed(env, marks, terminate, terminate ? -1 : ppdu->end, what);
  if (!terminate)
    for (int s = 0; s < 5; s++) {
      const StreamMonitor &stream = env.demod.streams[s];
      if (marks[s] < stream.receptions.size() &&
          stream.receptions[marks[s]].relock_ts != beat_at_or_after(env, ppdu->ltf2, stream.spacing))
        env.check.error("%s: %s RELOCK at TS %lld, first HE-LTF %lld", what, stream.name.c_str(),
                        (long long)stream.receptions[marks[s]].relock_ts, (long long)ppdu->ltf2);
    }
  audit.exact[CNT_HE] = 1;
  audit.exact[CNT_RX_START] = 1;
  if (terminate) {
    audit.exact[CNT_OBSS] = 1;
    audit.exact[CNT_RX_ABORT] = 1;
  }
  audit_check(env, audit, what);
}

std::string test_obss_edge(Env &env, Args &args) {
  if (!env.scoreboard || !env.scoreboard->ready()) return "the test needs the reference model";
  const int own = 5, other = 9;
  const uint32_t mode = directed_mode(0, 1, 0, COLOR_EN | OBSS_EN | ((uint32_t)own << 16));
  const double dbm = -74;
  ObssSeen probe, above, equal;
  std::string side = side_run(args, env.watchdog_cycles, [&](Env &e) {
    obss_case(e, mode, -2048, dbm, other, false, "other color, OBSS_THRESH lowest", &probe);
  });
  if (!side.empty()) env.check.error("block with OBSS_THRESH lowest: %s", side.c_str());
  if (probe.stored == INT_MIN) return fail_if_errors(env, "stored lock power not read");
  side = side_run(args, env.watchdog_cycles, [&](Env &e) {
    obss_case(e, mode, probe.stored + 1, dbm, other, true, "other color, OBSS_THRESH 0.25 dB above the power", &above);
  });
  if (!side.empty()) env.check.error("block with OBSS_THRESH above the power: %s", side.c_str());
  obss_case(env, mode, probe.stored, dbm, other, false, "other color, OBSS_THRESH at the power", &equal);
  if (above.t0 != probe.t0 || equal.t0 != probe.t0 || above.stored != probe.stored || equal.stored != probe.stored)
    env.check.error("blocks out of step: locks %lld %lld %lld, stored %d %d %d", (long long)probe.t0, (long long)above.t0,
                    (long long)equal.t0, probe.stored, above.stored, equal.stored);

  const int thresh = (int)std::lround(-62 * 4);
  obss_case(env, mode, (int)std::lround(-82 * 4), -72, other, false, "other color above OBSS_THRESH", nullptr);
  obss_case(env, mode & ~OBSS_EN, thresh, -75, other, false, "other color below OBSS_THRESH, OBSS_EN clear", nullptr);
  obss_case(env, mode, thresh, -75, own, false, "own color below OBSS_THRESH", nullptr);
  return fail_if_errors(env);
}

// RIFS MATCH
// RIFS_EN set: a second legacy PPDU 2 us after the first ends, 6 dB weaker or stronger, is taken
// straight to FINE: RIFS after the first end, no gain write inside WAIT, no INIT before its lock,
// RIFS once and both received in order. 13 dB weaker or 14 dB stronger lies outside RANGE (10 dB):
// no RIFS count, and INIT no earlier than WAIT after the first end. RIFS_EN clear: INIT at the
// first end. The window cases set RIFS_WIN at 0 (acts as 1) with a WAIT that ends inside the second
// L-STF, which must match, and at 31 with WAIT 0, whose updates end before the second PPDU reaches
// the leg, so nothing may match.
struct RifsCase {
  double first, second;
  bool enabled;
  int wait, window;  // -1 for the reset value
  bool match;
  const char *what;
};

void rifs_case(Env &env, const RifsCase &c) {
  bring_up_running(env, [&] {
    env.write("MODE", directed_mode(0, 0, 0, c.enabled ? RIFS_EN : 0));
    if (c.wait >= 0) env.write("RIFS", field_insert("RIFS", "WAIT", reg("RIFS").reset_value(), (uint32_t)c.wait));
    if (c.window >= 0)
      env.write("SAMPLES", field_insert("SAMPLES", "RIFS_WIN", reg("SAMPLES").reset_value(), (uint32_t)c.window));
  });
  const int wait = c.wait >= 0 ? c.wait : reset_field("RIFS", "WAIT");
  auto first = legacy(env, c.first, env.now() + us(2), 3, false);
  auto second = legacy(env, c.second, first->end + us(2), 3, false);
  const std::vector<size_t> marks = reception_marks(env);
  Audit audit;
  audit_start(env, audit);
  const size_t strobes = env.strobes.size();
  // the model's reading at each RIFS match, against the power stored at the lock
  std::string matches;
  uint32_t model_state = ST_INIT;
  env.on_cycle = [&](Env &e) {
    if (!e.scoreboard || !e.scoreboard->ready()) return;
    const gdf::TopModel &model = e.scoreboard->model();
    if (model_state == ST_RIFS && model.state() == ST_FINE && matches.size() < 200) {
      char text[96];
      std::snprintf(text, sizeof text, "%lld: %.2f dBm against %.2f; ", (long long)e.now(),
                    model.short_power().p20_dbm / 4.0, model.fsm().stored_p20() / 4.0);
      matches += text;
    }
    model_state = model.state();
  };
  env.transmit(first);
  env.transmit(second);
  env.run_until([&] { return env.now() > second->end + us(12); }, us(200));
  env.on_cycle = nullptr;
  env.reconcile();
  if (!matches.empty()) note("%s: RIFS matched at %s", c.what, matches.c_str());
  if (env.mac.packets.size() <= audit.packets) {
    env.check.error("%s: first PPDU not received", c.what);
    return;
  }
  const MacPacket &a = env.mac.packets[audit.packets];
  if (a.reason != 0) env.check.error("%s: first PPDU rx_end reason %d", c.what, a.reason);
  const EnableReception *rx = lock_in(env, second->start - us(1), second->end, false);
  // the first state after the end, and the first INIT or SETTLE after it
  int after_end = -1;
  int64_t init_at = -1;
  for (const StatusSample &sample : env.trace) {
    if (sample.cycle < a.end) continue;
    const int state = (int)(sample.value & 15);
    if (after_end < 0) after_end = state;
    if (state == ST_INIT || state == ST_SETTLE) {
      init_at = sample.cycle;
      break;
    }
  }
  int in_hold = 0;
  for (size_t i = strobes; i < env.strobes.size(); i++)
    in_hold += env.strobes[i].cycle > a.end && env.strobes[i].cycle < a.end + wait;
  note("%s: first rx_end %lld, state after it %s, INIT or SETTLE from %lld, second lock %lld (%.3f us after its start)",
       c.what, (long long)a.end, after_end >= 0 ? state_name(after_end) : "-", (long long)init_at,
       rx ? (long long)rx->t0 : -1LL, rx ? (rx->t0 - second->start) / 320.0 : -1.0);
  if (c.enabled && in_hold) env.check.error("%s: %d gain writes inside the RIFS hold", c.what, in_hold);
  if (c.match) {
    if (!rx) env.check.error("%s: second PPDU not locked", c.what);
    if (after_end != ST_RIFS) env.check.error("%s: state after the first end %s, expected RIFS", c.what, after_end >= 0 ? state_name(after_end) : "-");
    if (rx && init_at >= 0 && init_at < rx->t0)
      env.check.error("%s: INIT or SETTLE at %lld, before the RIFS lock at %lld", c.what, (long long)init_at, (long long)rx->t0);
    if (env.mac.packets.size() != audit.packets + 2 || env.mac.packets.back().reason != 0)
      env.check.error("%s: second PPDU not received normally", c.what);
    else
      expect_in_order(env, marks, c.what);
    audit.exact[CNT_RIFS] = 1;
    audit.exact[CNT_LEGACY] = 2;
    audit.exact[CNT_RX_START] = 2;
  } else {
    if (c.enabled && after_end != ST_RIFS)
      env.check.error("%s: state after the first end %s, expected RIFS", c.what, after_end >= 0 ? state_name(after_end) : "-");
    if (!c.enabled && after_end != ST_INIT && after_end != ST_SETTLE)
      env.check.error("%s: state after the first end %s with RIFS off, expected INIT", c.what, after_end >= 0 ? state_name(after_end) : "-");
    if (init_at < 0) env.check.error("%s: no INIT after the first end", c.what);
    else if (c.enabled && init_at < a.end + wait)
      env.check.error("%s: INIT %lld cycles after rx_end, inside the RIFS hold of %d", c.what, (long long)(init_at - a.end), wait);
    // the second PPDU is then taken by the rules of LISTEN, which the model judges
    audit.open = {CNT_LEGACY, CNT_RX_START, CNT_RX_ABORT, CNT_SIG_FAIL, CNT_TIMEOUT, CNT_WATCHDOG, CNT_LOCK_LATE,
                  CNT_STALE};
  }
  std::array<uint32_t, NUM_COUNTERS> delta = audit_check(env, audit, c.what);
  if (!c.match && delta[CNT_LEGACY] != delta[CNT_RX_START])
    env.check.error("%s: LEGACY +%u against RX_START +%u on legacy PPDUs", c.what, delta[CNT_LEGACY], delta[CNT_RX_START]);
}

const RifsCase kRifsCases[] = {
    {-70, -76, true, -1, -1, true, "RIFS 6 dB weaker"},
    {-76, -70, true, -1, -1, true, "RIFS 6 dB stronger"},
    {-66, -79, true, -1, -1, false, "RIFS 13 dB weaker"},
    {-80, -66, true, -1, -1, false, "RIFS 14 dB stronger"},
    {-72, -68, true, 1200, 0, true, "RIFS_WIN 0 after a WAIT of 1200"},
    {-72, -68, false, -1, -1, false, "RIFS_EN clear"},
    {-72, -68, true, 0, 31, false, "RIFS_WIN 31 after a WAIT of 0"},
};

std::string run_rifs(Env &env, std::initializer_list<int> picks) {
  for (int pick : picks) rifs_case(env, kRifsCases[pick]);
  return fail_if_errors(env);
}

std::string test_rifs_range(Env &env, Args &) { return run_rifs(env, {0, 1, 2}); }
std::string test_rifs_strong(Env &env, Args &) { return run_rifs(env, {3}); }
std::string test_rifs_window(Env &env, Args &) { return run_rifs(env, {4, 5}); }
std::string test_rifs_tail(Env &env, Args &) { return run_rifs(env, {6}); }

// SWAP WAITS FOR IDLE
// PRIMARY 0 to 1 at 40 MHz committed in RX_HOLD of the first PPDU of a RIFS pair: RIFS is neither
// LISTEN nor IGNORE, so the swap waits for the tlast of the second reception to enter every FIFO.
// Committed in OFDM_SIG of a PPDU whose L-SIG fails: the swap is taken in IGNORE once the abort
// tlast has entered every FIFO, while the PPDU is still on the air, and the rest of it, now on a
// secondary 25 dB above the new primary, gives no DETECT, RISE or lock.
bool poll_swap(Env &env, int64_t limit, int64_t &clear_at, int64_t &set_at) {
  const int64_t deadline = env.now() + limit;
  clear_at = -1;
  while (env.now() < deadline) {
    const uint32_t status = env.read("STATUS");
    if (status & 4u) {
      set_at = env.now() - 1;
      return true;
    }
    clear_at = env.now() - 1;
  }
  return false;
}

int64_t last_entry(const Env &env, const std::vector<size_t> &marks, size_t offset) {
  int64_t entry = -1;
  for (int s = 0; s < 5; s++) {
    const StreamMonitor &stream = env.demod.streams[s];
    if (marks[s] + offset < stream.receptions.size() && stream.receptions[marks[s] + offset].closed)
      entry = std::max(entry, stream.receptions[marks[s] + offset].last_ts + LATENCY);
  }
  return entry;
}

std::string test_swap_wait(Env &env, Args &) {
  // RIFS PAIR
  {
    const char *what = "commit in a RIFS pair";
    env.channel.bw = 1;
    env.channel.primary = 0;
    bring_up_running(env, [&] { env.write("MODE", directed_mode(1, 1, 0, RIFS_EN)); });
    auto first = legacy(env, -72, env.now() + us(2), 3, false);
    auto second = legacy(env, -68, first->end + us(2), 3, false);
    const std::vector<size_t> marks = reception_marks(env);
    Audit audit;
    audit_start(env, audit);
    env.transmit(first);
    env.transmit(second);
    if (!wait_state(env, [](int s) { return s == ST_RX_HOLD; }, us(40))) return fail_if_errors(env, "RX_HOLD not reached");
    env.write("MODE", directed_mode(1, 1, 1, RIFS_EN));
    env.commit();
    int64_t clear_at = -1, set_at = -1;
    if (!poll_swap(env, second->end + us(20) - env.now(), clear_at, set_at)) env.check.error("%s: no swap", what);
    env.run_until([&] { return env.now() > second->end + us(12); }, us(100));
    env.reconcile();
    const int64_t entry = last_entry(env, marks, 1);
    note("%s: second PPDU end %lld, its last tlast entry %lld, swap between %lld and %lld", what, (long long)second->end,
         (long long)entry, (long long)clear_at, (long long)set_at);
    if (entry < 0) env.check.error("%s: second reception not closed on every stream", what);
    else if (set_at < entry || clear_at > entry + 40)
      env.check.error("%s: swap between %lld and %lld, tlast of the second reception entered by %lld", what,
                      (long long)clear_at, (long long)set_at, (long long)entry);
    if (env.mac.packets.size() != audit.packets + 2) env.check.error("%s: %zu rx_start", what, env.mac.packets.size() - audit.packets);
    for (size_t i = audit.packets; i < env.mac.packets.size(); i++)
      if (env.mac.packets[i].reason != 0) env.check.error("%s: rx_end reason %d", what, env.mac.packets[i].reason);
    if (field_value("MODE", "PRIMARY", env.read(reg("MODE").addr + 0x200)) != 1) env.check.error("%s: active PRIMARY not 1", what);
    audit.exact = {{CNT_RIFS, 1}, {CNT_LEGACY, 2}, {CNT_RX_START, 2}, {CNT_SWAP, 1}};
    audit_check(env, audit, what);
  }

  // SIG FAILURE, SWAP IN IGNORE
  {
    const char *what = "commit in OFDM_SIG of a failing L-SIG";
    env.channel.bw = 1;
    env.channel.primary = 0;
    bring_up_running(env, [&] { env.write("MODE", directed_mode(1, 1, 0)); });
    auto ppdu = legacy(env, -70, env.now() + us(2), 25, false);
    ppdu->reports[0].ok = false;
    const std::vector<size_t> marks = reception_marks(env);
    Audit audit;
    audit_start(env, audit);
    env.transmit(ppdu);
    if (!wait_state(env, [](int s) { return s == ST_OFDM_SIG; }, us(40))) return fail_if_errors(env, "OFDM_SIG not reached");
    env.write("MODE", directed_mode(1, 1, 1));
    env.commit();
    int64_t clear_at = -1, set_at = -1;
    if (!poll_swap(env, ppdu->end - env.now(), clear_at, set_at)) env.check.error("%s: no swap while the PPDU is on air", what);
    env.reconcile();
    const int64_t entry = last_entry(env, marks, 0);
    const size_t locks = env.enables.size();
    const uint32_t detects = env.counter(CNT_DETECT), rises = env.counter(CNT_RISE);
    env.run_until([&] { return env.now() > ppdu->end + us(10); }, us(200));
    env.reconcile();
    note("%s: abort tlast entered by %lld, swap between %lld and %lld, PPDU end %lld", what, (long long)entry,
         (long long)clear_at, (long long)set_at, (long long)ppdu->end);
    if (entry < 0) env.check.error("%s: aborted reception not closed on every stream", what);
    else if (set_at < entry || clear_at > entry + 40)
      env.check.error("%s: swap between %lld and %lld, abort tlast entered by %lld", what, (long long)clear_at,
                      (long long)set_at, (long long)entry);
    expect_closed(env, marks, true, -1, what);
    if (env.enables.size() != locks || env.counter(CNT_DETECT) != detects || env.counter(CNT_RISE) != rises)
      env.check.error("%s: after the swap %zu locks, DETECT +%u, RISE +%u from the PPDU on the new secondary", what,
                      env.enables.size() - locks, env.counter(CNT_DETECT) - detects, env.counter(CNT_RISE) - rises);
    audit.exact = {{CNT_SIG_FAIL, 1}, {CNT_SWAP, 1}};
    audit_check(env, audit, what);
  }
  return fail_if_errors(env);
}

// COMMIT AGAINST THE SWAP CYCLE
// A commit made in RX_HOLD of a -70 dBm PPDU swaps in cycle S, once the tlast has entered every FIFO.
// A first run on the seed takes S from the model. A second COMMIT whose access phase falls in S - 1
// meets a pending request and gives no second swap; one in S is checked and made pending by the
// swap cycle itself, and one in S + 1 is a new request, so both of these give a second swap once the
// machine is back in LISTEN (meeting cases of the register map).
void commit_case(Env &env, int64_t swap, int offset, int64_t &seen_swap) {
  char what[64];
  std::snprintf(what, sizeof what, swap < 0 ? "swap cycle probe" : "COMMIT at the swap cycle %+d", offset);
  bring_up(env);
  auto ppdu = legacy(env, -70, env.now() + us(2), 20, false);
  Audit audit;
  audit_start(env, audit);
  env.transmit(ppdu);
  if (!wait_state(env, [](int s) { return s == ST_RX_HOLD; }, us(40))) {
    env.check.error("%s: RX_HOLD not reached", what);
    return;
  }
  env.write("LOSS", field_insert("LOSS", "LOSS_HOLD", reg("LOSS").reset_value(), 1281));
  env.commit();
  env.polling = false;
  if (swap >= 0) {
    env.run_until([&] { return env.now() >= swap + offset - 1; }, us(200));
    ApbTransfer again;
    again.addr = reg("CTRL").addr;
    again.write = true;
    again.data = 3;
    const int64_t access = env.issue(again)->access_cycle;
    if (access != swap + offset) env.check.error("%s: COMMIT access in %lld, planned %lld", what, (long long)access, (long long)(swap + offset));
  }
  env.run_until([&] { return env.now() > ppdu->end + us(30); }, us(200));
  env.polling = true;
  if (!wait_quiet(env, us(2), us(60))) env.check.error("%s: not back in LISTEN", what);
  const gdf::TopModel *model = env.scoreboard && env.scoreboard->ready() ? &env.scoreboard->model() : nullptr;
  const uint32_t status = env.read("STATUS");
  note("%s: first swap %lld, last swap %lld, STATUS 0x%x", what, (long long)seen_swap,
       model ? (long long)(env.ts0() + model->last_swap()) : -1LL, status);
  if (status & 1u) env.check.error("%s: a request still pending in LISTEN", what);
  if (field_value("LOSS", "LOSS_HOLD", env.read(reg("LOSS").addr + 0x200)) != 1281) env.check.error("%s: active LOSS not swapped in", what);
  audit.exact = {{CNT_LEGACY, 1}, {CNT_RX_START, 1}, {CNT_SWAP, swap >= 0 && offset >= 0 ? 2 : 1}};
  audit_check(env, audit, what);
}

std::string test_commit_swap(Env &env, Args &args) {
  if (!env.scoreboard || !env.scoreboard->ready()) return "the test needs the reference model";
  int64_t swap = -1;
  std::string side = side_run(args, env.watchdog_cycles, [&](Env &e) {
    int64_t unused = -1;
    commit_case(e, -1, 0, unused);
    if (e.scoreboard && e.scoreboard->ready() && e.scoreboard->model().last_swap() >= 0)
      swap = e.ts0() + e.scoreboard->model().last_swap();
  });
  if (!side.empty()) env.check.error("first run: %s", side.c_str());
  if (swap < 0) return fail_if_errors(env, "first run: no swap");
  for (int offset : {-1, 0}) {
    side = side_run(args, env.watchdog_cycles, [&](Env &e) { commit_case(e, swap, offset, swap); });
    if (!side.empty()) env.check.error("run with COMMIT at the swap %+d: %s", offset, side.c_str());
  }
  commit_case(env, swap, 1, swap);
  return fail_if_errors(env);
}

// DSSS REPORTS IN 2.4 AND 5 GHZ
// In 2.4 GHz an SFD or a header reported not found ends the DSSS reception before rx_start with an
// abort tlast. In 5 GHz, and in 2.4 GHz with MODE.DSSS_EN clear, a DSSS PPDU is not received: no
// lock, IGNORE, DSSS_5G once in 5 GHz only, and SFD and header reports are stale.
void dsss_case(Env &env, int band, bool dsss_on, int failing, const char *what) {
  env.channel.bw = 0;
  env.channel.primary = 0;
  uint32_t mode = directed_mode(0, band, 0);
  if (!dsss_on) mode &= ~MODE_DSSS_EN;
  if (mode == reg("MODE").reset_value()) bring_up(env);
  else bring_up_running(env, [&] { env.write("MODE", mode); });
  auto ppdu = make_ppdu(env, FMT_DSSS, 0, -70, env.now() + us(2), 1);
  const bool received = band == 0 && dsss_on;
  std::vector<Injection> plan;
  if (received) {
    ppdu->reports[failing].ok = false;
  } else {
    for (const FieldReport &field : ppdu->reports) {
      Injection item;
      item.at = field.end + LATENCY + 640;
      item.report.kind = field.kind;
      item.report.ok = true;
      item.report.format = FMT_DSSS;
      item.report.ppdu_end = ppdu->end;
      item.report.field_end = field.end;
      plan.push_back(item);
    }
    ppdu->reports.clear();
  }
  const std::vector<size_t> marks = reception_marks(env);
  Audit audit;
  audit_start(env, audit);
  const size_t locks = env.enables.size();
  const int64_t from = env.now();
  // the number a reception would take
  for (Injection &item : plan) item.report.rx_num = (current_rx_num(env) + 1) & 15;
  inject(env, &plan);
  env.transmit(ppdu);
  env.run_until([&] { return env.now() > ppdu->end + us(10); }, us(400));
  env.on_cycle = nullptr;
  env.reconcile();
  for (const Injection &item : plan)
    if (!sent_at(env, item.report.kind, item.at)) env.check.error("%s: report kind %d not sent in %lld", what, item.report.kind, (long long)item.at);
  const size_t new_locks = env.enables.size() - locks;
  note("%s: %zu locks, %zu rx_start, IGNORE seen %d", what, new_locks, env.mac.packets.size() - audit.packets,
       state_seen(env, from, env.now(), ST_IGNORE));
  if (env.mac.packets.size() != audit.packets) env.check.error("%s: rx_start", what);
  if (!state_seen(env, from, env.now(), ST_IGNORE)) env.check.error("%s: no IGNORE", what);
  if (received) {
    if (new_locks != 1 || !env.enables.back().dsss) env.check.error("%s: %zu locks, expected one DSSS lock", what, new_locks);
    expect_closed(env, marks, true, -1, what);
    // the counter of a failed SFD or header report is the model's reading
    audit.open = {CNT_SIG_FAIL};
  } else {
    if (new_locks) env.check.error("%s: %zu locks on a DSSS PPDU that must not be received", what, new_locks);
    audit.exact[CNT_STALE] = (int)plan.size();
    if (band == 1) audit.exact[CNT_DSSS_5G] = 1;
  }
  audit_check(env, audit, what);
}

std::string test_dsss_fail(Env &env, Args &) {
  dsss_case(env, 0, true, 1, "2.4 GHz, header not found");
  dsss_case(env, 0, true, 0, "2.4 GHz, SFD not found");
  return fail_if_errors(env);
}

std::string test_dsss_off(Env &env, Args &) {
  dsss_case(env, 1, true, -1, "5 GHz DSSS with SFD and header reports");
  dsss_case(env, 0, false, -1, "2.4 GHz with DSSS_EN clear, SFD and header reports");
  return fail_if_errors(env);
}

// GAIN INSIDE THE LOCK WINDOW
// A -72 dBm VHT PPDU with two 10 us bursts at 0 dBm on the primary, one in OFDM_SIG and one in
// RX_HOLD. The analog gain must not change from the lock to the close (no strobe, CHAIN_GAIN INDEX
// and LNA read back constant), and with TRACK_EN clear THETA changes only at the relock, once,
// between the VHT-SIG-A report and HIST_WAIT + 1 cycles plus the read after it. The saturation the
// bursts cause is still counted. With TRACK_EN set only the analog rule applies.
std::string test_lock_window(Env &env, Args &) {
  for (int track = 0; track < 2; track++) {
    const char *what = track ? "bursts in the lock window, TRACK_EN set" : "bursts in the lock window";
    if (track) bring_up_running(env, [&] { env.write("MODE", directed_mode(0, 0, 0, TRACK_EN)); });
    else bring_up(env);
    auto ppdu = make_ppdu(env, FMT_VHT, 0, -72, env.now() + us(2), 30);
    const std::vector<size_t> marks = reception_marks(env);
    Audit audit;
    audit_start(env, audit);
    const size_t locks = env.enables.size(), strobes = env.strobes.size();
    env.transmit(ppdu);
    if (!wait_lock(env, locks, us(20))) {
      env.check.error("%s: packet not locked", what);
      continue;
    }
    const int64_t t0 = env.enables.back().t0;
    Interferer burst;
    burst.kind = Interferer::MODULATED;
    burst.freq_hz = 0;
    burst.power_dbm = 0;
    burst.rate_hz = 20e6;
    const int64_t burst1 = env.now() + us(1), burst2 = ppdu->ltf2 + us(20);
    env.transmit(env.gen.interferer(burst, burst1, us(10)));
    env.transmit(env.gen.interferer(burst, burst2, us(10)));

    // CHAIN_GAIN read back through the window
    struct Reading {
      int64_t cycle;
      uint32_t word[4];
    };
    std::vector<Reading> readings;
    while (env.now() < ppdu->end - us(1)) {
      Reading reading;
      for (int c = 0; c < 4; c++) reading.word[c] = env.read(reg("CHAIN_GAIN0").addr + 4 * c);
      reading.cycle = env.now() - 1;
      readings.push_back(reading);
      env.run(96);
    }
    env.run_until([&] { return env.now() > ppdu->end + us(10); }, us(100));
    env.reconcile();
    int64_t report = -1;
    for (const Report &sent : env.demod.sent)
      if (sent.kind == FB_VHTSIGA && sent.cycle > ppdu->start) report = sent.cycle;
    const int64_t settle_by = report + reset_field("LOCK_TIME", "HIST_WAIT") + 1 + 16;
    int analog = 0, theta_before = 0, theta_inside = 0, theta_after = 0;
    for (size_t i = 1; i < readings.size(); i++)
      for (int c = 0; c < 4; c++) {
        const uint32_t was = readings[i - 1].word[c], now = readings[i].word[c];
        if (field_value("CHAIN_GAIN0", "INDEX", was) != field_value("CHAIN_GAIN0", "INDEX", now) ||
            field_value("CHAIN_GAIN0", "LNA", was) != field_value("CHAIN_GAIN0", "LNA", now))
          analog++;
        if (field_value("CHAIN_GAIN0", "THETA", was) == field_value("CHAIN_GAIN0", "THETA", now)) continue;
        if (readings[i].cycle < report) theta_before++;
        else if (readings[i - 1].cycle <= settle_by) theta_inside++;
        else theta_after++;
      }
    int inside = 0;
    const EnableReception &rx = env.enables[locks];
    for (size_t i = strobes; i < env.strobes.size(); i++)
      inside += env.strobes[i].cycle >= rx.t0 && (rx.t1 < 0 || env.strobes[i].cycle <= rx.t1);
    note("%s: lock %lld to %lld, bursts at %lld and %lld, %zu CHAIN_GAIN reads, analog changes %d, THETA changes "
         "%d before the report (%lld), %d at the relock, %d after, strobes in the window %d",
         what, (long long)t0, (long long)rx.t1, (long long)burst1, (long long)burst2, readings.size(), analog,
         theta_before, (long long)report, theta_inside, theta_after, inside);
    if (analog || inside) env.check.error("%s: analog gain moved inside the lock window", what);
    if (!track && (theta_before || theta_after || theta_inside > 4))
      env.check.error("%s: THETA changed outside the relock", what);
    if (env.mac.packets.size() != audit.packets + 1 || env.mac.packets.back().reason != 0)
      env.check.error("%s: no single normal reception", what);
    expect_closed(env, marks, false, ppdu->end, what);
    audit.exact = {{CNT_VHT, 1}, {CNT_RX_START, 1}};
    audit.range[CNT_SAT] = {1, 1000};
    audit_check(env, audit, what);
  }
  return fail_if_errors(env);
}

// LOSS BOUND AT THE WINDOW LIMITS
// IGNORE after a failed L-SIG on a -50 dBm PPDU, and RX_HOLD of a -72 dBm PPDU cut 40 us in, with
// SHORT_WIN at 4 and 32 and LOSS_HOLD at 0, 3000 and 65535. With the last sample in cycle e the
// state is INIT no later than e + LOSS_HOLD + 16 x SHORT_WIN + 223 (one cycle more from RX_HOLD,
// state machine notes, Loss bound), and not before e + LOSS_HOLD, and INIT writes coarse step 0.
std::string test_loss_bound(Env &env, Args &) {
  struct Case {
    int window, hold;
    bool hold_state;
  } cases[] = {{4, 0, false}, {32, 0, false}, {16, 65535, false}, {4, 0, true}, {32, 3000, true}};
  for (const Case &c : cases) {
    char what[80];
    std::snprintf(what, sizeof what, "%s, SHORT_WIN %d, LOSS_HOLD %d", c.hold_state ? "loss in RX_HOLD" : "loss in IGNORE",
                  c.window, c.hold);
    bring_up_running(env, [&] {
      env.write("WINDOW", field_insert("WINDOW", "SHORT_WIN", reg("WINDOW").reset_value(), (uint32_t)c.window));
      env.write("LOSS", field_insert("LOSS", "LOSS_HOLD", reg("LOSS").reset_value(), (uint32_t)c.hold));
    });
    std::shared_ptr<Ppdu> ppdu;
    if (c.hold_state) {
      ppdu = legacy(env, -72, env.now() + us(2), 100, false);
      for (auto &chain : ppdu->wave.chain) chain.resize(us(40));
    } else {
      ppdu = legacy(env, -50, env.now() + us(2), 10, false);
      ppdu->reports[0].ok = false;
    }
    const int64_t e = c.hold_state ? ppdu->start + us(40) - 1 : ppdu->end - 1;
    const int64_t bound = e + c.hold + 16 * c.window + 223 + (c.hold_state ? 1 : 0);
    const std::vector<size_t> marks = reception_marks(env);
    Audit audit;
    audit_start(env, audit);
    const size_t strobes = env.strobes.size();
    const int watched = c.hold_state ? ST_RX_HOLD : ST_IGNORE;
    env.transmit(ppdu);
    if (!wait_state(env, [&](int s) { return s == watched; }, us(60))) {
      env.check.error("%s: %s not reached", what, state_name(watched));
      continue;
    }
    // the poll records every change of state, two cycles apart
    env.run_until([&] { return env.now() > bound + us(20) || (env.now() > e && env.state() != watched); },
                  bound + us(40) - env.now());
    env.run(us(4));
    env.reconcile();
    int64_t left = -1, last_in = -1;
    int next = -1;
    for (const StatusSample &sample : env.trace) {
      if (sample.cycle < e - us(1)) continue;
      if ((int)(sample.value & 15) == watched) {
        last_in = sample.cycle;
      } else {
        left = sample.cycle;
        next = (int)(sample.value & 15);
        break;
      }
    }
    bool step0 = false;
    for (size_t i = strobes; i < env.strobes.size(); i++)
      step0 |= env.strobes[i].cycle >= last_in && env.strobes[i].index == reset_field("STEP0", "INDEX") &&
               env.strobes[i].lna == reset_field("STEP0", "LNA");
    note("%s: last sample %lld, %s last seen %lld, left for %s by %lld (%+lld against the bound %lld)", what, (long long)e,
         state_name(watched), (long long)last_in, next >= 0 ? state_name(next) : "-", (long long)left,
         (long long)(left - bound), (long long)bound);
    if (left < 0 || left - 1 > bound) env.check.error("%s: %s held past the bound %lld", what, state_name(watched), (long long)bound);
    if (left >= 0 && left <= e + c.hold) env.check.error("%s: %s left before e + LOSS_HOLD", what, state_name(watched));
    if (next != ST_INIT && next != ST_SETTLE) env.check.error("%s: left for %s, expected INIT", what, next >= 0 ? state_name(next) : "-");
    if (!step0) env.check.error("%s: no coarse step 0 write after the loss", what);
    if (c.hold_state) {
      if (env.mac.packets.size() != audit.packets + 1 || env.mac.packets.back().reason != 1)
        env.check.error("%s: no single rx_end with reason LOSS", what);
      expect_closed(env, marks, true, -1, what);
      audit.exact = {{CNT_LEGACY, 1}, {CNT_RX_START, 1}, {CNT_RX_ABORT, 1}};
    } else {
      audit.exact = {{CNT_SIG_FAIL, 1}};
    }
    audit.range[CNT_LOSS] = {1, 1000};
    audit_check(env, audit, what);
  }
  return fail_if_errors(env);
}

// 40 MHZ GREENFIELD IN 2.4 GHZ
// HT-GF 40 MHz on primary 1 of a 2.4 GHz channel: HT-SIG not found ends the reception before
// rx_start with an abort tlast on every stream, s20 included; an HT-SIG found gives rx_start, HT
// once and no LEGACY, rx_end at the reported end and no RELOCK; a 24 us PPDU whose HT-SIG report
// comes after its end gives rx_end in the cycle after rx_start.
std::string test_gf40_24(Env &env, Args &) {
  env.channel.bw = 1;
  env.channel.primary = 1;
  bring_up_running(env, [&] { env.write("MODE", directed_mode(1, 0, 1)); });
  struct Case {
    bool ok;
    int symbols;
    int latency;
    const char *what;
  } cases[] = {{false, 8, 640, "HT-GF 40 MHz, HT-SIG not found"},
               {true, 8, 640, "HT-GF 40 MHz"},
               {true, 0, (int)us(2), "HT-GF 40 MHz of 24 us, late HT-SIG"}};
  for (const Case &c : cases) {
    wait_quiet(env, us(6), us(200));
    env.demod.decode_latency = c.latency;
    auto ppdu = make_ppdu(env, FMT_HT_GF, 1, -68, env.now() + us(2), c.symbols);
    ppdu->reports[0].ok = c.ok;
    const std::vector<size_t> marks = reception_marks(env);
    Audit audit;
    audit_start(env, audit);
    PacketResult result = receive(env, ppdu, us(12));
    env.demod.decode_latency = 640;
    if (!result.rx) {
      env.check.error("%s: not locked", c.what);
      continue;
    }
    note("%s: lock %.3f us, rx_start %d, rx_end %lld reason %d, PPDU end %lld", c.what, result.lock_us, result.rx_start,
         (long long)result.rx_end, result.reason, (long long)ppdu->end);
    if (!c.ok) {
      if (result.rx_start) env.check.error("%s: rx_start", c.what);
      expect_closed(env, marks, true, -1, c.what);
      audit.exact = {{CNT_SIG_FAIL, 1}};
    } else {
      if (env.mac.packets.size() != audit.packets + 1 || result.reason != 0) {
        env.check.error("%s: no single normal reception", c.what);
      } else {
        const MacPacket &packet = env.mac.packets.back();
        if (packet.end != std::max(ppdu->end, packet.start + 1))
          env.check.error("%s: rx_end %lld, rx_start %lld, PPDU end %lld", c.what, (long long)packet.end,
                          (long long)packet.start, (long long)ppdu->end);
        if (c.symbols == 0 && packet.start <= ppdu->end) env.check.error("%s: HT-SIG report not after the end", c.what);
      }
      // A close that reaches the event queue after L - 2 cycles past its time is applied at its
      // arrival + 1 - (L - 2) (stream notes, Reception events), the first beat not yet tagged.
      int64_t close = ppdu->end;
      if (env.mac.packets.size() == audit.packets + 1)
        close = std::max(close, env.mac.packets.back().end + 1 - (LATENCY - 2));
      expect_closed(env, marks, false, close, c.what);
      for (int s = 0; s < 5; s++) {
        const StreamMonitor &stream = env.demod.streams[s];
        if (marks[s] < stream.receptions.size() && stream.receptions[marks[s]].relock_ts >= 0)
          env.check.error("%s: %s RELOCK in a greenfield reception", c.what, stream.name.c_str());
      }
      audit.exact = {{CNT_HT, 1}, {CNT_RX_START, 1}};
    }
    audit_check(env, audit, c.what);
  }
  return fail_if_errors(env);
}

// STRONG BURSTS, COUNTED
// A +5 dBm legacy burst takes coarse steps 1, 2 and 3, each once and on every chain in one cycle, and
// is received: LEGACY and RX_START once, SAT at least once, SAT_STEP3 never, since step 3 aims at
// +5 dBm. A +25 dBm burst takes the same steps and still saturates at step 3: SAT_STEP3 counted once
// or twice, and the machine back in LISTEN after it.
std::string test_strong_counts(Env &env, Args &) {
  int index[4], lna[4];
  for (int s = 0; s < 4; s++) {
    index[s] = reset_field("STEP" + std::to_string(s), "INDEX");
    lna[s] = reset_field("STEP" + std::to_string(s), "LNA");
  }
  for (double dbm : {5.0, 25.0}) {
    char what[48];
    std::snprintf(what, sizeof what, "%+.0f dBm burst", dbm);
    bring_up(env);
    auto ppdu = legacy(env, dbm, env.now() + us(2), 10, false);
    const std::vector<size_t> marks = reception_marks(env);
    Audit audit;
    audit_start(env, audit);
    const size_t strobes = env.strobes.size();
    PacketResult result = receive(env, ppdu, us(12));
    std::vector<int> taken;
    for (size_t i = strobes; i < env.strobes.size(); i++) {
      const Strobe &strobe = env.strobes[i];
      if (strobe.chain != 0 || strobe.cycle < ppdu->start || (result.rx && strobe.cycle >= result.rx->t0)) continue;
      for (int s = 1; s < 4; s++)
        if (strobe.index == index[s] && strobe.lna == lna[s]) {
          taken.push_back(s);
          int chains = 0;
          for (size_t k = strobes; k < env.strobes.size(); k++) chains += env.strobes[k].cycle == strobe.cycle;
          if (chains != 4) env.check.error("%s: coarse step %d written on %d chains", what, s, chains);
        }
      if (taken.size() > 3) break;
    }
    std::string list;
    for (int s : taken) list += std::to_string(s) + " ";
    note("%s: coarse steps %s, lock %s (%.3f us), rx_start %d reason %d", what, list.c_str(), result.rx ? "yes" : "no",
         result.lock_us, result.rx_start, result.reason);
    if (taken.size() < 3 || !std::equal(taken.begin(), taken.begin() + 3, std::vector<int>({1, 2, 3}).begin()))
      env.check.error("%s: coarse steps %s, expected 1 2 3", what, list.c_str());
    audit.range[CNT_SAT] = {1, 1000};
    if (dbm < 10) {
      if (!result.rx || !result.rx_start || result.reason != 0) env.check.error("%s: not received normally", what);
      else expect_closed(env, marks, false, ppdu->end, what);
      audit.exact = {{CNT_LEGACY, 1}, {CNT_RX_START, 1}};
    } else {
      if (!wait_listen(env, us(200))) env.check.error("%s: not back in LISTEN", what);
      audit.range[CNT_SAT_STEP3] = {1, 2};
      // what follows step 3 at this level is the model's reading
      audit.open = {CNT_SAT_STEP3, CNT_LEGACY, CNT_RX_START, CNT_RX_ABORT, CNT_SIG_FAIL, CNT_WATCHDOG, CNT_LOCK_LATE,
                    CNT_STALE, CNT_TIMEOUT};
    }
    audit_check(env, audit, what);
  }
  return fail_if_errors(env);
}

// EVERY OFDM FORMAT, COUNTED ONCE
// One PPDU of each format at -68 dBm in 5 GHz: the counter of its type once (LEGACY for legacy,
// HT for HT-MF and HT-GF, VHT, HE for the three HE formats), RX_START once and no other fixed
// counter; RELOCK on the first LTF beat of every stream for the formats with a relock STF and
// none for legacy and HT-GF; rx_end at the reported end and tlast on the first beat at or after it.
std::string test_formats(Env &env, Args &) {
  struct Case {
    int format, counter;
    bool relock;
  } cases[] = {{FMT_LEGACY, CNT_LEGACY, false}, {FMT_HT_MF, CNT_HT, true},    {FMT_HT_GF, CNT_HT, false},
               {FMT_VHT, CNT_VHT, true},        {FMT_HE_SU, CNT_HE, true},    {FMT_HE_ER_SU, CNT_HE, true},
               {FMT_HE_MU, CNT_HE, true}};
  bring_up_running(env, [&] { env.write("MODE", directed_mode(0, 1, 0)); });
  for (const Case &c : cases) {
    const char *what = format_name(c.format);
    wait_quiet(env, us(6), us(200));
    auto ppdu = make_ppdu(env, c.format, 0, -68, env.now() + us(2), 4);
    const std::vector<size_t> marks = reception_marks(env);
    Audit audit;
    audit_start(env, audit);
    PacketResult result = receive(env, ppdu, us(10));
    if (!result.rx) {
      env.check.error("%s: not locked", what);
      continue;
    }
    if (env.mac.packets.size() != audit.packets + 1 || result.reason != 0 || result.rx_end != ppdu->end)
      env.check.error("%s: rx_end %lld reason %d, PPDU end %lld", what, (long long)result.rx_end, result.reason,
                      (long long)ppdu->end);
    expect_closed(env, marks, false, ppdu->end, what);
    for (int s = 0; s < 5; s++) {
      const StreamMonitor &stream = env.demod.streams[s];
      if (marks[s] >= stream.receptions.size()) continue;
      const int64_t want = c.relock ? beat_at_or_after(env, ppdu->ltf2, stream.spacing) : -1;
      if (stream.receptions[marks[s]].relock_ts != want)
        env.check.error("%s: %s RELOCK at TS %lld, expected %lld", what, stream.name.c_str(),
                        (long long)stream.receptions[marks[s]].relock_ts, (long long)want);
    }
    audit.exact = {{c.counter, 1}, {CNT_RX_START, 1}};
    audit_check(env, audit, what);
  }
  return fail_if_errors(env);
}

// ED RULE AT ITS THRESHOLDS
// An OFDM-like signal wandering across ED_THRESH and ED_THRESH - HYST in 0.5 dB steps. On every
// long-window block of the model's power the specification gives the state: busy at or above
// ED_THRESH, idle below ED_THRESH - HYST, else unchanged. The design's ED bit one block later must
// agree, and readings exactly at ED_THRESH and at ED_THRESH - HYST must both occur. Cases: the reset
// values; HYST 0 with LONG_WIN 8; HYST 255 with LONG_WIN 63, where the state stays busy in noise.
struct EdRule {
  static constexpr int kLag = 6;  // cycles from the model's block to the ED bit, with margin
  int threshold = 0, hysteresis = 0;
  int64_t last_block = -1, check_at = -1;
  int state = 0;
  bool decided = false;
  uint64_t compared = 0, skipped = 0, mismatches = 0, at_threshold = 0, at_idle_edge = 0;
  struct Block {
    int64_t cycle;
    int dbm;
    bool full, emptied, counted, stepped;
  };
  std::vector<Block> recent;

  void cycle(Env &env) {
    if (check_at >= 0 && env.now() == check_at) {
      check_at = -1;
      compared++;
      if ((int)(env.dut->cca_ed_bitmap & 1) != state && ++mismatches <= 5) {
        env.check.error("ED bit 0 is %d in cycle %lld where the rule on the model power gives %d",
                        (int)(env.dut->cca_ed_bitmap & 1), (long long)env.now(), state);
        for (const Block &block : recent)
          note("  block %lld: ED_DBM %.2f full %d emptied %d counted %d stepped %d", (long long)block.cycle,
               block.dbm / 4.0, block.full, block.emptied, block.counted, block.stepped);
      }
    }
    const gdf::PwrLong &power = env.scoreboard->model().long_power();
    if (power.block_cycle == last_block) return;
    last_block = power.block_cycle;
    // a block that follows the last one within the lag leaves the earlier one unchecked
    if (check_at >= 0) skipped++;
    check_at = -1;
    recent.push_back({power.block_cycle, power.ed_dbm[0], power.long_full, power.emptied, power.counted, power.stepped});
    if (recent.size() > 4) recent.erase(recent.begin());
    if (!power.long_full) {
      decided = false;
      return;
    }
    const int dbm = power.ed_dbm[0];
    at_threshold += dbm == threshold;
    at_idle_edge += dbm == threshold - hysteresis;
    if (dbm >= threshold) state = 1, decided = true;
    else if (dbm < threshold - hysteresis) state = 0, decided = true;
    if (decided) check_at = env.now() + kLag;
  }
};

std::string test_ed_rule(Env &env, Args &) {
  if (!env.scoreboard || !env.scoreboard->ready()) return "the test needs the reference model";
  struct Case {
    int hyst_q, long_win;
    const char *what;
  } cases[] = {{-1, -1, "ED rule at reset"}, {0, 8, "ED rule, HYST 0, LONG_WIN 8"}, {255, 63, "ED rule, HYST 255, LONG_WIN 63"}};
  const int threshold = (int)std::lround(4 * db_field("CCA_ED", "ED_THRESH", reg("CCA_ED").reset_value()));
  for (const Case &c : cases) {
    bring_up_running(env, [&] {
      if (c.hyst_q >= 0) env.write("CCA_ED", field_insert("CCA_ED", "HYST", reg("CCA_ED").reset_value(), (uint32_t)c.hyst_q));
      if (c.long_win >= 0)
        env.write("WINDOW", field_insert("WINDOW", "LONG_WIN", reg("WINDOW").reset_value(), (uint32_t)c.long_win));
    });
    const int hyst = c.hyst_q >= 0 ? c.hyst_q : reset_field("CCA_ED", "HYST");
    EdRule rule;
    rule.threshold = threshold;
    rule.hysteresis = hyst;
    // the walk spans both edges of the reset hysteresis, 0.5 dB a microsecond
    std::vector<double> level;
    const double low = threshold / 4.0 - 4.5, high = threshold / 4.0 + 1.5;
    double x = high;
    std::uniform_int_distribution<int> coin(0, 1);
    for (int t = 0; t < 240; t++) {
      x = std::min(high, std::max(low, x + (coin(env.gen.rng()) ? 0.5 : -0.5)));
      level.push_back(x);
    }
    const int64_t start = env.now() + us(2), end = start + us((double)level.size());
    env.transmit(env.gen.wander(env.channel, 0, level, start));
    env.on_cycle = [&](Env &e) { rule.cycle(e); };
    env.run_until([&] { return env.now() > end + us(30); }, us(400));
    env.on_cycle = nullptr;
    const int bit_after = env.dut->cca_ed_bitmap & 1;
    note("%s: %llu blocks compared (%llu followed too soon), %llu mismatches, %llu readings at ED_THRESH, %llu at ED_THRESH - HYST, ED bit %d "
         "30 us after the signal",
         c.what, (unsigned long long)rule.compared, (unsigned long long)rule.skipped, (unsigned long long)rule.mismatches,
         (unsigned long long)rule.at_threshold, (unsigned long long)rule.at_idle_edge, bit_after);
    if (rule.compared < 100) env.check.error("%s: %llu blocks compared", c.what, (unsigned long long)rule.compared);
    if (!rule.at_threshold) env.check.error("%s: no reading at ED_THRESH", c.what);
    if (hyst < 64 && !rule.at_idle_edge) env.check.error("%s: no reading at ED_THRESH - HYST", c.what);
    if (hyst == 255 && bit_after != 1) env.check.error("%s: ED idle in noise with HYST at its largest", c.what);
    if (hyst < 64 && bit_after != 0) env.check.error("%s: ED busy in noise", c.what);
  }
  return fail_if_errors(env);
}

// ENABLE FALLING AT THE LOCK
// A -70 dBm PPDU, legacy cut 9 us in or DSSS cut 20 us in, with CTRL.ENABLE falling in d = t0 - 1,
// t0 or t0 + 1 of its lock t0. First blocks on the seed find t0 for packet starts one
// cycle apart, over one p20 beat for each kind, until t0 has fallen on a beat of every stream. After
// the drain ENABLE is set again and a legacy PPDU is received. On every stream each START must be
// followed by the tlast of its reception before the next START, or the reception is lost whole and
// RX_NUM passes over it. Where the rules of the output streams can all hold, START sits on the first
// beat at or after t0 and an abort tlast on the first beat at or after max(d, t0 + 1). No beat after
// the first at or after d is delivered before ENABLE rises, and no lock is taken with ENABLE low.
struct EnableLock {
  int64_t t0 = -1;  // TS of the lock, -1 when the first PPDU did not lock
  bool corner[5] = {};
  bool broken[5] = {};
  std::string seen[5];
};

const char *kStreamNames[5] = {"p20", "s20", "p40", "p80", "w160"};
const int kSpacings[5] = {16, 16, 8, 4, 2};

std::string stream_outcome(const Env &env, const StreamMonitor &stream, size_t mark, size_t lost_mark, int number) {
  for (size_t i = mark; i < stream.receptions.size(); i++) {
    const StreamReception &rx = stream.receptions[i];
    if (rx.num != number) continue;
    char text[96];
    if (rx.closed)
      std::snprintf(text, sizeof text, "START %lld tlast %lld%s", (long long)(rx.start_ts - env.ts0()),
                    (long long)(rx.last_ts - env.ts0()), rx.abort ? " ABORT" : "");
    else
      std::snprintf(text, sizeof text, "START %lld, no tlast", (long long)(rx.start_ts - env.ts0()));
    return text;
  }
  for (size_t i = lost_mark; i < stream.lost.size(); i++)
    if (stream.lost[i].num == number) return "lost whole";
  return "no START, not passed over";
}

void enable_lock_case(Env &env, bool dsss, int shift, int64_t t0, int offset, EnableLock &seen) {
  char what[80];
  const char *kind = dsss ? "DSSS" : "OFDM";
  if (t0 < 0) std::snprintf(what, sizeof what, "%s start %+d, lock probe", kind, shift);
  else std::snprintf(what, sizeof what, "%s start %+d, ENABLE falls at t0 %+d", kind, shift, offset);
  bring_up(env);
  const int64_t start = env.now() + us(2) + shift;
  auto first = dsss ? make_ppdu(env, FMT_DSSS, 0, -70, start, 1) : legacy(env, -70, start, 1, false);
  first->end = first->start + (dsss ? us(20) : us(9));
  for (auto &chain : first->wave.chain) chain.resize((size_t)(first->end - first->start));
  first->reports.clear();

  const std::vector<size_t> marks = reception_marks(env);
  size_t lost_marks[5];
  for (int s = 0; s < 5; s++) {
    lost_marks[s] = env.demod.streams[s].lost.size();
    env.demod.streams[s].keep = true;
    env.demod.streams[s].history.clear();
  }
  Audit audit;
  audit_start(env, audit);
  const size_t locks = env.enables.size();
  const int number = (current_rx_num(env) + 1) & 15;
  env.transmit(first);
  // no status poll from here, so the probe and the placed fall see the same bus
  env.polling = false;

  if (t0 < 0) {
    if (!wait_lock(env, locks, us(20))) {
      env.check.error("%s: first PPDU not locked", what);
    } else {
      seen.t0 = env.enables[locks].t0 - env.ts0();
      note("%s: lock at TS %lld, %.2f us after the start, TS modulo 16 %lld", what, (long long)seen.t0,
           (double)(seen.t0 + env.ts0() - first->start) / CYCLES_PER_US, (long long)(seen.t0 % 16));
    }
    env.polling = true;
    env.run(64);
    for (auto &stream : env.demod.streams) {
      stream.keep = false;
      stream.history.clear();
    }
    return;
  }

  // FALL, the write takes setup in d - 2 and access in d - 1
  const int64_t fall = env.ts0() + t0 + offset;
  env.run_until([&] { return env.now() >= fall - 2; }, us(40));
  if (env.now() != fall - 2) {
    env.check.error("%s: cycle %lld passed before the write to CTRL", what, (long long)(fall - 2));
    return;
  }
  for (auto &stream : env.demod.streams) {
    stream.allow_jump = true;
    stream.jump_until = INT64_MAX;
  }
  ApbTransfer off;
  off.addr = reg("CTRL").addr;
  off.write = true;
  off.data = 0;
  const int64_t access = env.issue(off)->access_cycle;
  if (access + 1 != fall) env.check.error("%s: ENABLE write access in %lld, planned %lld", what, (long long)access, (long long)(fall - 1));

  // every beat up to the first at or after d has left the delay and the FIFOs
  env.run_until([&] { return env.now() >= std::max(fall + LATENCY + 64, first->end + 64); }, us(40));
  env.reconcile();
  const bool locked = env.enables.size() > locks;
  EnableReception lock;
  if (locked) lock = env.enables[locks];
  const int64_t lock_ts = locked ? lock.t0 - env.ts0() : -1;
  const int64_t d = t0 + offset;
  note("%s: probe lock TS %lld, fall TS %lld, lock TS %lld, enable close TS %lld, %llu divergences from the model", what,
       (long long)t0, (long long)d, (long long)lock_ts, locked && lock.t1 >= 0 ? (long long)(lock.t1 - env.ts0()) : -1LL,
       env.scoreboard ? (unsigned long long)env.scoreboard->divergences() : 0ULL);
  if (offset < 0 && locked) env.check.error("%s: locked at TS %lld with ENABLE low from TS %lld", what, (long long)lock_ts, (long long)d);
  if (offset > 0 && !locked) env.check.error("%s: no lock, ENABLE fell after the probe's lock", what);
  if (locked && lock_ts != t0) env.check.error("%s: lock at TS %lld, the probe locked at %lld", what, (long long)lock_ts, (long long)t0);
  if (env.enables.size() > locks + 1) env.check.error("%s: %zu locks with ENABLE low", what, env.enables.size() - locks);
  if (env.mac.packets.size() != audit.packets) env.check.error("%s: rx_start from the first PPDU", what);

  // FIRST RECEPTION ON EVERY STREAM
  const int64_t close_ts = std::max(d, t0 + 1);
  for (int s = 0; s < 5; s++) {
    StreamMonitor &stream = env.demod.streams[s];
    const int spacing = stream.spacing;
    const int64_t start_beat = beat_at_or_after(env, env.ts0() + t0, spacing) - env.ts0();
    const int64_t close_beat = beat_at_or_after(env, env.ts0() + close_ts, spacing) - env.ts0();
    const int64_t last_admitted = beat_at_or_after(env, env.ts0() + d, spacing) - env.ts0();
    seen.seen[s] = locked ? stream_outcome(env, stream, marks[s], lost_marks[s], number) : "no lock";
    seen.corner[s] = locked && start_beat != close_beat && close_beat > last_admitted;
    note("%s: %s t0 %s beat, %s%s", what, stream.name.c_str(), t0 % spacing ? "off a" : "on a", seen.seen[s].c_str(),
         seen.corner[s] ? " (the close beat lies after the last admitted beat)" : "");

    if (stream.open()) {
      seen.broken[s] = true;
      env.check.error("%s: %s reception %d from START TS %lld has no tlast, and no later beat is admitted before ENABLE",
                      what, stream.name.c_str(), stream.receptions.back().num,
                      (long long)(stream.receptions.back().start_ts - env.ts0()));
    }
    if (locked && seen.seen[s] == "no START, not passed over")
      env.check.error("%s: %s reception %d neither started nor passed over by RX_NUM", what, stream.name.c_str(), number);
    if (locked && start_beat == close_beat && seen.seen[s] != "lost whole")
      env.check.error("%s: %s %s, lock and close both in the beat at TS %lld", what, stream.name.c_str(),
                      seen.seen[s].c_str(), (long long)start_beat);
    if (locked && start_beat != close_beat) {
      const StreamReception *rx = marks[s] < stream.receptions.size() ? &stream.receptions[marks[s]] : nullptr;
      if (!rx || rx->num != number || rx->start_ts - env.ts0() != start_beat || !rx->closed ||
          rx->last_ts - env.ts0() != close_beat || !rx->abort)
        env.check.error("%s: %s %s, expected START %lld and an abort tlast %lld", what, stream.name.c_str(),
                        seen.seen[s].c_str(), (long long)start_beat, (long long)close_beat);
    }

    // after the first beat at or after the fall, only a beat whose window holds the close
    bool delivered = false;
    for (const Beat &beat : stream.history) {
      const int64_t ts = env.abs_of_ts(beat.ts) - env.ts0();
      if (ts == last_admitted) delivered = true;
      if (ts > last_admitted && !(seen.corner[s] && ts == close_beat && beat.last))
        env.check.error("%s: %s beat TS %lld delivered after the fall at TS %lld", what, stream.name.c_str(), (long long)ts,
                        (long long)d);
    }
    if (!delivered)
      env.check.error("%s: %s beat TS %lld, the first at or after the fall, not delivered", what, stream.name.c_str(),
                      (long long)last_admitted);
    stream.keep = false;
    stream.history.clear();
  }

  // ENABLE AGAIN AND A SECOND PPDU
  env.polling = true;
  env.enable(true);
  if (!wait_quiet(env, 2560 + us(5), us(200))) env.check.error("%s: not back in LISTEN after ENABLE", what);
  auto second = legacy(env, -70, env.now() + us(2), 1, false);
  const std::vector<size_t> second_marks = reception_marks(env);
  PacketResult result = receive(env, second, us(8));
  env.reconcile();
  for (int s = 0; s < 5; s++) {
    const StreamMonitor &stream = env.demod.streams[s];
    for (size_t i = marks[s]; i + 1 < stream.receptions.size(); i++)
      if (!stream.receptions[i].closed || stream.receptions[i].last_ts > stream.receptions[i + 1].start_ts)
        env.check.error("%s: %s START at TS %lld before the tlast of reception %d", what, stream.name.c_str(),
                        (long long)(stream.receptions[i + 1].start_ts - env.ts0()), stream.receptions[i].num);
  }
  if (!result.rx || !result.rx_start || result.reason != 0 || env.mac.packets.size() != audit.packets + 1)
    env.check.error("%s: second PPDU not received normally", what);
  else expect_closed(env, second_marks, false, second->end, what);
  audit.exact = {{CNT_LEGACY, 1}, {CNT_RX_START, 1}};
  audit_check(env, audit, what);
}

std::string test_enable_lock(Env &env, Args &args) {
  // LOCK PROBES
  // Start shifts over one p20 beat for each lock kind, until t0 has been on a beat of every stream.
  struct Place {
    bool dsss;
    int shift;
    int64_t t0;
  };
  std::vector<Place> places;
  bool covered[5] = {};
  for (bool dsss : {false, true}) {
    for (int shift = 0; shift < 16; shift++) {
      EnableLock probe;
      std::string side = side_run(args, env.watchdog_cycles, [&](Env &e) { enable_lock_case(e, dsss, shift, -1, 0, probe); });
      if (!side.empty()) env.check.error("%s lock probe, start %+d: %s", dsss ? "DSSS" : "OFDM", shift, side.c_str());
      if (probe.t0 < 0) continue;
      bool fresh = shift == 0;
      for (int s = 0; s < 5; s++)
        if (probe.t0 % kSpacings[s] == 0 && !covered[s]) {
          covered[s] = true;
          fresh = true;
          note("%s start %+d: t0 TS %lld on a %s beat", dsss ? "DSSS" : "OFDM", shift, (long long)probe.t0, kStreamNames[s]);
        }
      if (fresh) places.push_back({dsss, shift, probe.t0});
      if (std::all_of(covered, covered + 5, [](bool c) { return c; })) break;
    }
  }
  // Where no lock lands on a beat the corner cannot arise on that stream, and the falls there still
  // check the tags. With none at all the test would not reach its case, so that fails.
  std::string missing;
  for (int s = 0; s < 5; s++)
    if (!covered[s]) missing += std::string(" ") + kStreamNames[s];
  if (!missing.empty()) note("no lock probe put t0 on a beat of:%s", missing.c_str());
  if (std::none_of(covered, covered + 5, [](bool c) { return c; })) env.check.error("no lock probe put t0 on a beat");
  if (places.empty()) return fail_if_errors(env, "no lock probe locked");

  // PLACED FALLS, the last in this block
  struct Run {
    Place place;
    int offset;
  };
  std::vector<Run> runs;
  for (const Place &place : places)
    for (int offset : {-1, 0, 1}) runs.push_back({place, offset});
  // A fall in the lock cycle with t0 on a beat runs last: if it leaves a reception open, the stream
  // assertions stop the simulation at the first beat after ENABLE is set again.
  std::stable_partition(runs.begin(), runs.end(),
                        [](const Run &run) { return run.offset != 0 || run.place.t0 % 2 != 0; });
  std::string broken;
  for (size_t i = 0; i < runs.size(); i++) {
    const Run &run = runs[i];
    EnableLock seen;
    auto body = [&](Env &e) { enable_lock_case(e, run.place.dsss, run.place.shift, run.place.t0, run.offset, seen); };
    if (i + 1 < runs.size()) {
      std::string side = side_run(args, env.watchdog_cycles, body);
      if (!side.empty())
        env.check.error("%s start %+d, fall at t0 %+d: %s", run.place.dsss ? "DSSS" : "OFDM", run.place.shift, run.offset,
                        side.c_str());
    } else {
      body(env);
    }
    for (int s = 0; s < 5; s++)
      if (seen.broken[s])
        broken += std::string(" ") + (run.place.dsss ? "DSSS " : "OFDM ") + kStreamNames[s] + " t0" +
                  (run.offset < 0 ? "-1" : run.offset ? "+1" : "+0");
  }
  if (!broken.empty()) note("START without the tlast of its reception:%s", broken.c_str());
  return fail_if_errors(env);
}

TestRegistrar p1("probe-fb-exit-order", 1500000, test_fb_exit_order);
TestRegistrar p2("probe-fb-end", 1000000, test_fb_end);
TestRegistrar p2b("probe-fb-meet-end", 1000000, test_fb_meet_end);
TestRegistrar p2c("probe-fb-meet-lock", 1000000, test_fb_meet_lock);
TestRegistrar p2d("probe-fb-meet-loss", 1000000, test_fb_meet_loss);
TestRegistrar p3("probe-relock-edge", 1000000, test_relock_edge);
TestRegistrar p4("probe-obss-edge", 1500000, test_obss_edge);
TestRegistrar p5("probe-rifs-range", 1000000, test_rifs_range);
TestRegistrar p6("probe-rifs-window", 1000000, test_rifs_window);
TestRegistrar p6b("probe-rifs-strong", 1000000, test_rifs_strong);
TestRegistrar p6c("probe-rifs-tail", 1000000, test_rifs_tail);
TestRegistrar p7("probe-swap-wait", 1000000, test_swap_wait);
TestRegistrar p7b("probe-commit-swap", 1000000, test_commit_swap);
TestRegistrar p8("probe-dsss-fail", 1500000, test_dsss_fail);
TestRegistrar p9("probe-dsss-off", 1500000, test_dsss_off);
TestRegistrar p10("probe-lock-window", 1500000, test_lock_window);
TestRegistrar p11("probe-loss-bound", 1500000, test_loss_bound);
TestRegistrar p12("probe-gf40-24", 1000000, test_gf40_24);
TestRegistrar p13("probe-ed-rule", 1500000, test_ed_rule);
TestRegistrar p14("probe-formats", 1000000, test_formats);
TestRegistrar p15("probe-strong-counts", 1000000, test_strong_counts);
TestRegistrar p16("probe-enable-lock", 1000000, test_enable_lock);

}  // namespace
