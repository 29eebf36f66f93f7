#include <algorithm>
#include <cmath>

#include "directed.h"
#include "tests.h"
#include "test_sweep.h"

namespace {

using namespace directed;

const uint32_t RIFS_EN = 1u << 12, COLOR_EN = 1u << 14, OBSS_EN = 1u << 15;

std::shared_ptr<Ppdu> ofdm_packet(Env &env, int format, int bw, double dbm, int64_t start, int data_symbols,
                                  int color = 0) {
  PpduSpec spec;
  spec.format = format;
  spec.bw = bw;
  spec.power_dbm = dbm;
  spec.data_symbols = data_symbols;
  spec.color = color;
  return std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, start));
}

// every stream: reception after `marks` starts after the tlast of the one before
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

int64_t first_cycle(const std::vector<std::pair<int64_t, int>> &changes, int64_t after, int value) {
  for (auto &change : changes)
    if (change.first > after && change.second == value) return change.first;
  return -1;
}

// RIFS
std::string test_rifs(Env &env, Args &) {
  bring_up_running(env, [&] { env.write("MODE", directed_mode(0, 0, 0, RIFS_EN)); });
  auto first = legacy(env, -72, env.now() + us(2), 3, false);
  auto second = legacy(env, -68, first->end + us(2), 3, false);
  std::vector<size_t> marks = reception_marks(env);
  size_t packets = env.mac.packets.size();
  uint32_t rifs = env.counter(CNT_RIFS), stale_before = env.counter(CNT_STALE);
  env.transmit(first);

  // a late L-SIG report of the first packet during the second
  size_t locks = env.enables.size();
  uint32_t stale = 0;
  Report late;
  late.kind = FB_LSIG;
  late.ok = false;
  late.ppdu_end = first->end;
  late.field_end = first->start + us(20);
  int64_t injected = -1;
  env.on_cycle = [&](Env &e) {
    if (injected < 0 && e.enables.size() >= locks + 2 && e.state() == ST_OFDM_SIG) {
      late.rx_num = (int)((e.status() >> 4) + 15) & 15;
      e.demod.queue(late);
      injected = e.now();
    }
  };
  PacketResult result = receive(env, second, us(12));
  env.on_cycle = nullptr;
  if (injected < 0) env.check.error("second packet never in OFDM_SIG, late report not sent");
  else stale = env.counter(CNT_STALE) - stale_before;
  if (env.mac.packets.size() != packets + 2)
    return fail_if_errors(env, "expected two rx_start, saw " + std::to_string(env.mac.packets.size() - packets));
  const MacPacket &a = env.mac.packets[packets], &b = env.mac.packets[packets + 1];
  if (a.reason != 0 || b.reason != 0) env.check.error("RIFS burst rx_end reasons %d and %d", a.reason, b.reason);
  if (!result.rx) return fail_if_errors(env, "second packet not locked");
  note("first PPDU ends %lld (rx_end %lld), second starts %lld, locked %.3f us after its start", (long long)first->end,
       (long long)a.end, (long long)second->start, result.lock_us);
  figure("rifs_second_lock_us", result.lock_us, "<=", 4.8, "us");
  if (result.lock_us > 4.8) env.check.error("second packet of the RIFS burst locked late");
  if (env.counter(CNT_RIFS) != rifs + 1) env.check.error("RIFS counted %u times", env.counter(CNT_RIFS) - rifs);
  const int wait = (int)field_value("RIFS", "WAIT", reg("RIFS").reset_value());
  int held = 0, init = 0;
  for (const Strobe &strobe : env.strobes) {
    if (strobe.cycle > a.end && strobe.cycle < a.end + wait) held++;
    if (strobe.cycle > a.end && strobe.cycle < result.rx->t0 && strobe.index == 30 && strobe.lna == 3) init++;
  }
  if (held) env.check.error("%d gain strobes inside the RIFS hold", held);
  if (init) env.check.error("coarse step 0 written between the packets of a RIFS burst");
  expect_in_order(env, marks, "RIFS");
  note("late report of reception %d sent at %lld, STALE %u", late.rx_num, (long long)injected, stale);
  if (injected >= 0 && stale != 1) env.check.error("late report of the first packet: STALE %u, expected 1", stale);
  return fail_if_errors(env);
}

// +5 DBM BURST: EVERY COARSE STEP
std::string test_plus5(Env &env, Args &) {
  bring_up(env);
  size_t from = env.strobes.size();
  auto ppdu = legacy(env, 5, env.now() + us(2), 2, false);
  PacketResult result = receive(env, ppdu, us(10));
  int index[4], lna[4];
  for (int s = 0; s < 4; s++) {
    const Register &step = reg("STEP" + std::to_string(s));
    index[s] = (int)field_value(step.name, "INDEX", step.reset_value());
    lna[s] = (int)field_value(step.name, "LNA", step.reset_value());
  }
  std::vector<int> taken;
  std::vector<int64_t> cycles;
  for (size_t i = from; i < env.strobes.size(); i++) {
    const Strobe &strobe = env.strobes[i];
    if (strobe.cycle < ppdu->start || (result.rx && strobe.cycle >= result.rx->t0)) continue;
    for (int s = 1; s < 4; s++)
      if (strobe.index == index[s] && strobe.lna == lna[s]) {
        if (strobe.chain == 0) {
          taken.push_back(s);
          cycles.push_back(strobe.cycle);
        }
      }
  }
  std::string list;
  for (size_t i = 0; i < taken.size(); i++)
    list += std::to_string(taken[i]) + "@" + std::to_string((cycles[i] - ppdu->start) / 320.0).substr(0, 4) + "us ";
  note("+5 dBm: coarse steps on chain 0: %s", list.c_str());
  if (taken != std::vector<int>({1, 2, 3})) env.check.error("coarse steps %s, expected 1 2 3 once each", list.c_str());
  for (int64_t cycle : cycles) {
    int chains = 0;
    for (const Strobe &strobe : env.strobes) chains += strobe.cycle == cycle;
    if (chains != 4) env.check.error("coarse step at %lld written on %d chains", (long long)cycle, chains);
  }
  if (!result.rx) return fail_if_errors(env, "+5 dBm burst not locked");
  figure("lock_+5dBm_us", result.lock_us, "<=", 4.8, "us");
  if (result.lock_us > 4.8) env.check.error("+5 dBm lock %.3f us", result.lock_us);
  if (!result.rx_start || result.reason != 0) env.check.error("no normal rx_start/rx_end");
  return fail_if_errors(env);
}

// 40 MHZ GREENFIELD
std::string test_greenfield40(Env &env, Args &) {
  env.channel.bw = 1;
  env.channel.primary = 1;
  bring_up_running(env, [&] { env.write("MODE", directed_mode(1, 1, 1)); });
  auto ppdu = ofdm_packet(env, FMT_HT_GF, 1, -68, env.now() + us(2), 4);
  std::vector<size_t> marks = reception_marks(env);
  size_t packets = env.mac.packets.size();
  uint32_t ht = env.counter(CNT_HT), legacy_count = env.counter(CNT_LEGACY);
  PacketResult result = receive(env, ppdu, us(12));
  if (!result.rx) return fail_if_errors(env, "greenfield packet not locked");
  if (env.mac.packets.size() != packets + 1) return fail_if_errors(env, "no single rx_start");
  const MacPacket &packet = env.mac.packets.back();
  const Report *accepting = nullptr;
  for (const Report &sent : env.demod.sent)
    if (sent.cycle < packet.start && packet.start - sent.cycle <= 32) accepting = &sent;
  if (!accepting || accepting->kind != FB_HTSIG)
    env.check.error("rx_start not on an HT-SIG report (kind %d)", accepting ? accepting->kind : -1);
  note("HT-GF: HT-SIG ends %lld, rx_start %lld, PPDU end %lld, rx_end %lld reason %d", (long long)ppdu->reports[0].end,
       (long long)packet.start, (long long)ppdu->end, (long long)packet.end, packet.reason);
  if (packet.reason != 0) env.check.error("rx_end reason %d", packet.reason);
  if (packet.end != ppdu->end) env.check.error("rx_end at %lld, PPDU end %lld", (long long)packet.end, (long long)ppdu->end);
  if (env.counter(CNT_HT) != ht + 1 || env.counter(CNT_LEGACY) != legacy_count)
    env.check.error("HT counted %u, LEGACY %u", env.counter(CNT_HT) - ht, env.counter(CNT_LEGACY) - legacy_count);
  expect_closed(env, marks, false, ppdu->end, "HT-GF");
  for (int s = 0; s < 5; s++) {
    const StreamMonitor &stream = env.demod.streams[s];
    if (marks[s] < stream.receptions.size() && stream.receptions[marks[s]].relock_ts >= 0)
      env.check.error("%s: RELOCK in a greenfield reception", stream.name.c_str());
  }
  return fail_if_errors(env);
}

// OTHER-COLOR HE BELOW OBSS-PD, THEN OWN BSS
std::string test_obss(Env &env, Args &) {
  const int own = 5, other = 9;
  bring_up_running(env, [&] {
    env.write("MODE", directed_mode(0, 1, 0, COLOR_EN | OBSS_EN | ((uint32_t)own << 16)));
    env.write("OBSS_PD", (uint32_t)(-62 * 4) & 0xfff);
  });
  auto foreign = ofdm_packet(env, FMT_HE_SU, 0, -75, env.now() + us(2), 30, other);
  std::vector<size_t> marks = reception_marks(env);
  size_t packets = env.mac.packets.size(), locks = env.enables.size();
  uint32_t obss = env.counter(CNT_OBSS);
  std::vector<std::pair<int64_t, int>> busy;
  int previous = -1;
  env.on_cycle = [&](Env &e) {
    if (e.dut->cca_primary_busy != previous) busy.push_back({e.now(), e.dut->cca_primary_busy});
    previous = e.dut->cca_primary_busy;
  };
  env.transmit(foreign);
  env.run_until([&] { return env.now() > foreign->end + us(10); }, us(300));
  env.on_cycle = nullptr;
  env.reconcile();
  if (env.mac.packets.size() != packets + 1) return fail_if_errors(env, "other-color packet: no single rx_start");
  const MacPacket &terminated = env.mac.packets.back();
  int64_t sig_a = -1;
  for (const Report &sent : env.demod.sent)
    if (sent.kind == FB_HESIGA && sent.cycle > foreign->start) sig_a = sent.cycle;
  note("other color: HE-SIG-A report %lld, rx_end %lld reason %d, PPDU end %lld", (long long)sig_a,
       (long long)terminated.end, terminated.reason, (long long)foreign->end);
  if (terminated.reason != 2) env.check.error("rx_end reason %d, expected OBSS-PD (2)", terminated.reason);
  if (sig_a < 0 || terminated.end < sig_a || terminated.end > sig_a + 8)
    env.check.error("early termination at %lld, HE-SIG-A report at %lld", (long long)terminated.end, (long long)sig_a);
  if (env.counter(CNT_OBSS) != obss + 1) env.check.error("OBSS counted %u times", env.counter(CNT_OBSS) - obss);
  if (env.enables.size() != locks + 1) env.check.error("%zu locks on the other-color PPDU", env.enables.size() - locks);
  expect_closed(env, marks, true, -1, "OBSS-PD");
  int64_t idle = first_cycle(busy, terminated.end - 1, 0);
  int64_t again = idle < 0 ? -1 : first_cycle(busy, idle, 1);
  if (idle < 0 || idle > terminated.end + 4)
    env.check.error("primary CCA idle at %lld, rx_end OBSS at %lld", (long long)idle, (long long)terminated.end);
  if (again >= 0 && again < foreign->end)
    env.check.error("primary CCA busy again at %lld while the OBSS PPDU is on air", (long long)again);

  // LISTEN with nothing open is enough here: a quiet LISTEN is not what this case is about
  bool listen = env.run_until([&] {
    bool open = env.mac.open();
    for (auto &stream : env.demod.streams) open |= stream.open();
    return env.state() == ST_LISTEN && !open;
  }, us(300));
  if (!listen) return fail_if_errors(env, "machine not back in LISTEN after the OBSS PPDU");
  auto mine = ofdm_packet(env, FMT_HE_SU, 0, -72, env.now() + us(2), 3, own);
  marks = reception_marks(env);
  PacketResult result = receive(env, mine, us(12));
  if (!result.rx) return fail_if_errors(env, "own-BSS packet not locked");
  if (!result.rx_start || result.reason != 0) env.check.error("own-BSS packet: no normal rx_start/rx_end");
  expect_closed(env, marks, false, mine->end, "own BSS");
  for (int s = 0; s < 5; s++) {
    const StreamMonitor &stream = env.demod.streams[s];
    if (marks[s] < stream.receptions.size() &&
        stream.receptions[marks[s]].relock_ts != beat_at_or_after(env, mine->ltf2, stream.spacing))
      env.check.error("%s: own-BSS RELOCK at TS %lld, first HE-LTF %lld", stream.name.c_str(),
                      (long long)stream.receptions[marks[s]].relock_ts, (long long)mine->ltf2);
  }
  return fail_if_errors(env);
}

// POWER WANDERING AROUND -62 DBM
std::string test_wander(Env &env, Args &) {
  bring_up(env);
  std::vector<double> level;
  std::uniform_real_distribution<double> step(-0.5, 0.5);
  // 2 dB from the idle threshold, several times the spread of a 4 us estimate
  double x = -61.0;
  for (int t = 0; t < 8; t++) level.push_back(-60.5);
  for (int t = 0; t < 150; t++) {
    x = std::min(-61.0, std::max(-63.0, x + step(env.gen.rng())));
    level.push_back(x);
  }
  const size_t quiet = level.size();
  x = -68;
  for (int t = 0; t < 70; t++) {
    x = std::min(-67.0, std::max(-69.0, x + step(env.gen.rng())));
    level.push_back(x);
  }
  double high = -1e9, low = 1e9;
  for (size_t t = 0; t < quiet; t++) high = std::max(high, level[t]), low = std::min(low, level[t]);
  note("wander: %zu us between %.2f and %.2f dBm, then %zu us between -69 and -67 dBm", quiet, low, high,
       level.size() - quiet);
  int64_t start = env.now() + us(2);
  env.transmit(env.gen.wander(env.channel, 0, level, start));
  const int64_t drop = start + us((double)quiet);
  std::vector<std::pair<int64_t, int>> changes;
  int previous = env.dut->cca_primary_busy;
  int pd = 0;
  env.run_until([&] {
    int busy = env.dut->cca_primary_busy;
    if (busy != previous) changes.push_back({env.now(), busy});
    previous = busy;
    pd |= (env.status() >> 12) & 1;
    return env.now() > start + us((double)level.size()) + us(2);
  }, us(400));
  int up = 0, down_early = 0, down_late = 0, up_late = 0;
  for (auto &change : changes) {
    bool early = change.first < drop + us(1);
    if (change.second == 1 && early) up++;
    if (change.second == 0 && early && up) down_early++;
    if (change.second == 0 && !early) down_late++;
    if (change.second == 1 && !early) up_late++;
  }
  // each change with the envelope mean over the 4 us before it
  for (auto &change : changes) {
    double t = (double)(change.first - start) / CYCLES_PER_US, sum = 0;
    int n = 0;
    for (int u = std::max(0, (int)t - 4); u < std::min((int)level.size(), (int)t); u++, n++) sum += dbm_to_mw(level[u]);
    note("cca_primary_busy %d at %.2f us, envelope mean over the 4 us before %.2f dBm", change.second, t,
         n ? 10 * std::log10(sum / n) : -300.0);
  }
  note("cca_primary_busy changes: %d to busy and %d to idle while wandering around -62 dBm, %d to idle and %d to busy "
       "after the drop, PD seen %d", up, down_early, down_late, up_late, pd);
  figure("cca_chatter_around_-62dBm", down_early + std::max(0, up - 1), "==", 0, "changes");
  if (up != 1 || down_early) env.check.error("primary CCA chatter: %d busy and %d idle transitions around -62 dBm", up, down_early);
  if (down_late != 1 || up_late) env.check.error("after the drop to -68 dBm: %d idle and %d busy transitions", down_late, up_late);
  if (pd) env.check.error("PD busy on a signal without a preamble");
  return fail_if_errors(env);
}

// STRONG PACKET ON THE SECONDARY 20 ONLY
std::string test_secondary_only(Env &env, Args &) {
  env.channel.bw = 1;
  bring_up_running(env, [&] { env.write("MODE", directed_mode(1, 1, 0)); });
  PpduSpec spec;
  spec.power_dbm = -50;
  spec.data_symbols = 30;
  spec.subchannel = 1;
  auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, env.now() + us(2)));
  size_t from = env.trace.size(), locks = env.enables.size();
  uint32_t detects = env.counter(CNT_DETECT), rises = env.counter(CNT_RISE);
  env.transmit(ppdu);
  int64_t sec20 = 0, bitmap = 0, primary = 0, samples = 0;
  env.run_until([&] { return env.now() > ppdu->start + us(40); }, us(60));
  double ed[2], p20 = db_field("P20_POWER", "P20_DBM", env.read("P20_POWER"));
  for (int k = 0; k < 2; k++) ed[k] = db_field("ED_POWER0", "ED_DBM", env.read(reg("ED_POWER0").addr + 4 * k));
  note("40 us into the packet: ED_POWER0 %.2f dBm, ED_POWER1 %.2f dBm, P20_POWER %.2f dBm, state %s", ed[0], ed[1], p20,
       state_name(env.state()));
  env.run_until([&] {
    if (env.now() < ppdu->end) {
      samples++;
      sec20 += env.dut->cca_sec20_busy;
      bitmap += (env.dut->cca_ed_bitmap >> 1) & 1;
      primary += env.dut->cca_primary_busy;
    }
    return env.now() > ppdu->end + us(10);
  }, us(400));
  int pd = 0, last_state = -1;
  std::string states;
  for (size_t i = from; i < env.trace.size(); i++) {
    pd |= (env.trace[i].value >> 12) & 1;
    int state = env.trace[i].value & 15;
    if (state != last_state && states.size() < 400)
      states += std::to_string((env.trace[i].cycle - ppdu->start) / 320.0).substr(0, 5) + "us:" + state_name(state) + " ";
    last_state = state;
  }
  note("states from the packet start: %s", states.c_str());
  note("secondary-only -50 dBm: DETECT +%u RISE +%u locks %zu PD %d; busy fraction over the packet: sec20 %.3f "
       "ED bit 1 %.3f primary %.3f", env.counter(CNT_DETECT) - detects, env.counter(CNT_RISE) - rises,
       env.enables.size() - locks, pd, (double)sec20 / samples, (double)bitmap / samples, (double)primary / samples);
  if (env.enables.size() != locks) env.check.error("lock on a secondary-only packet");
  if (env.counter(CNT_DETECT) != detects || env.counter(CNT_RISE) != rises)
    env.check.error("primary detect or rise on a secondary-only packet");
  if (pd) env.check.error("PD busy on the primary");
  if (sec20 != samples || bitmap != samples) env.check.error("secondary 20 ED not busy over the whole packet");
  return fail_if_errors(env);
}

// CCA ED REACTION WITHIN ONE LONG WINDOW
std::string test_ed_reaction(Env &env, Args &) {
  bring_up(env);
  const double threshold = db_field("CCA_ED", "ED_THRESH", reg("CCA_ED").reset_value());
  const double hysteresis = field_value("CCA_ED", "HYST", reg("CCA_ED").reset_value()) / 4.0;
  const double window_us = field_value("WINDOW", "LONG_WIN", reg("WINDOW").reset_value()) * 0.1;
  struct Step { double dbm; int want; const char *name; } steps[] = {
      {threshold + 1, 1, "ed_busy_step_to_threshold+1dB_us"},
      {threshold - hysteresis - 1, 0, "ed_idle_step_to_idle_threshold-1dB_us"},
      {-40, 1, "ed_busy_step_to_-40dBm_us"},
      {-300, 0, "ed_idle_fall_-40dBm_to_noise_us"},
  };
  const int64_t hold = us(30);
  int64_t at = env.now() + us(2);
  bool ok = true;
  for (const Step &step : steps) {
    if (step.dbm > -200) env.transmit(env.gen.wander(env.channel, 0, std::vector<double>(30, step.dbm), at));
    env.run_until([&] { return env.now() >= at; }, hold + us(2));
    int64_t seen = -1;
    env.run_until([&] {
      if (seen < 0 && (env.dut->cca_ed_bitmap & 1) == step.want) seen = env.now();
      return seen >= 0 || env.now() > at + us(window_us) + us(6);
    }, hold + us(2));
    double reaction = seen < 0 ? 1e9 : (double)(seen - at) / CYCLES_PER_US;
    int strobes = 0;
    for (const Strobe &strobe : env.strobes) strobes += strobe.chain == 0 && strobe.cycle >= at && strobe.cycle < at + us(window_us);
    note("step to %.1f dBm: ED %s after %.3f us, %d gain writes in the window after the step", step.dbm,
         step.want ? "busy" : "idle", reaction, strobes);
    ok &= figure(step.name, reaction, "<=", window_us, "us");
    at += hold;
  }
  env.run_until([&] { return env.now() >= at; }, hold + us(2));
  if (!ok) env.check.error("ED reaction beyond one long window (%.1f us)", window_us);
  return fail_if_errors(env);
}

// LATE RELOCK REPORT
std::string test_late_relock(Env &env, Args &) {
  bring_up(env);
  env.demod.decode_latency = 960 + us(1);
  auto ppdu = ofdm_packet(env, FMT_VHT, 0, -68, env.now() + us(2), 6);
  std::vector<size_t> marks = reception_marks(env);
  uint32_t late = env.counter(CNT_LATE_RELOCK);
  PacketResult result = receive(env, ppdu, us(10));
  if (!result.rx) return fail_if_errors(env, "packet not locked");
  int64_t report = -1;
  for (const Report &sent : env.demod.sent)
    if (sent.kind == FB_VHTSIGA && sent.cycle > ppdu->start) report = sent.cycle;
  const int64_t limit = ppdu->stf2 + LATENCY + 960;
  note("VHT-SIG-A ends %lld, report at %lld, on-time limit %lld (%lld cycles late)", (long long)ppdu->stf2,
       (long long)report, (long long)limit, (long long)(report - limit));
  if (report <= limit) env.check.error("report is not late");
  if (env.counter(CNT_LATE_RELOCK) != late + 1)
    env.check.error("LATE_RELOCK counted %u times", env.counter(CNT_LATE_RELOCK) - late);
  if (!result.rx_start || result.reason != 0) env.check.error("no normal rx_start/rx_end after a late relock");
  for (int s = 0; s < 5; s++) {
    const StreamMonitor &stream = env.demod.streams[s];
    if (marks[s] >= stream.receptions.size()) continue;
    int64_t tag = stream.receptions[marks[s]].relock_ts;
    if (s == 0) note("p20 RELOCK at TS %lld, report - L = %lld", (long long)tag, (long long)(report - LATENCY));
    if (tag < report - LATENCY || tag > report - LATENCY + 19 + 64 + stream.spacing)
      env.check.error("%s: late RELOCK at TS %lld, report at %lld gives the next beat after %lld", stream.name.c_str(),
                      (long long)tag, (long long)report, (long long)(report - LATENCY));
  }
  if (result.rx) {
    int strobes = 0;
    for (const Strobe &strobe : env.strobes) strobes += strobe.cycle >= result.rx->t0 && strobe.cycle <= result.rx->t1;
    if (strobes) env.check.error("%d strobes inside the lock window", strobes);
  }
  return fail_if_errors(env);
}

// STALE FEEDBACK REPORTS
std::string test_stale(Env &env, Args &) {
  bring_up(env);
  uint32_t stale = env.counter(CNT_STALE), fail = env.counter(CNT_SIG_FAIL);
  size_t packets = env.mac.packets.size();

  // outside a reception
  Report outside;
  outside.rx_num = ((env.status() >> 4) + 1) & 15;
  outside.kind = FB_LSIG;
  outside.ok = true;
  outside.ppdu_end = env.now() + us(30);
  outside.field_end = env.now();
  env.demod.queue(outside);
  env.run(us(2));
  uint32_t after_outside = env.counter(CNT_STALE);
  if (after_outside != stale + 1) env.check.error("report outside a reception: STALE +%u", after_outside - stale);
  if (env.mac.packets.size() != packets || env.state() != ST_LISTEN) env.check.error("report outside a reception acted");

  // wrong reception number, inside OFDM_SIG before the real L-SIG
  auto ppdu = legacy(env, -68, env.now() + us(2), 3, false);
  env.transmit(ppdu);
  if (!wait_state(env, [](int s) { return s == ST_OFDM_SIG; }, us(30))) return fail_if_errors(env, "packet not locked");
  env.run(us(1));
  int current = (env.status() >> 4) & 15;
  Report wrong;
  wrong.rx_num = (current + 15) & 15;
  wrong.kind = FB_LSIG;
  wrong.ok = false;
  wrong.ppdu_end = ppdu->end;
  wrong.field_end = ppdu->start + us(20);
  env.demod.queue(wrong);
  env.run(us(1));
  uint32_t after_wrong = env.counter(CNT_STALE);
  if (after_wrong != after_outside + 1) env.check.error("report with RX_NUM %d during reception %d: STALE +%u",
                                                       wrong.rx_num, current, after_wrong - after_outside);
  if (env.state() != ST_OFDM_SIG) env.check.error("wrong-number report moved the machine to %s", state_name(env.state()));
  env.run_until([&] { return env.now() > ppdu->end + us(10); }, us(200));
  if (env.counter(CNT_SIG_FAIL) != fail) env.check.error("stale ok = 0 report counted as SIG_FAIL");
  if (env.mac.packets.size() != packets + 1 || env.mac.packets.back().reason != 0)
    env.check.error("packet after a stale report not received normally");
  if (env.counter(CNT_STALE) != after_wrong) env.check.error("STALE counted the normal reports");
  return fail_if_errors(env);
}

// INPUT RANGE ENDS: WEAK PACKET
// A legacy packet near or below DET_THRESH is taken only where the spec's event rules hold on the
// primary short-window reading, so every update of the model's reading in LISTEN is judged against
// them: absolute detect at or above DET_THRESH, relative rise at or above RISE_THRESH over the
// reading 4 us earlier, each on a full window. LISTEN must be left on the update after the first
// reading that meets a rule, and not before.
std::string test_range_weak(Env &env, Args &args) {
  const double dbm = args.number("dbm", -90);
  bring_up(env);
  if (!env.scoreboard || !env.scoreboard->ready()) return fail_if_errors(env, "the test needs the reference model");
  const int detect_q = (int)std::lround(4 * db_field("DETECT", "DET_THRESH", reg("DETECT").reset_value()));
  const int rise_q = (int)std::lround(4 * db_field("DETECT", "RISE_THRESH", reg("DETECT").reset_value()));
  const double ed_threshold = db_field("CCA_ED", "ED_THRESH", reg("CCA_ED").reset_value());
  auto ppdu = legacy(env, dbm, env.now() + us(2), 20, true);
  uint32_t before[NUM_COUNTERS];
  env.counters(before);
  const size_t locks = env.enables.size(), strobes = env.strobes.size(), packets = env.mac.packets.size();
  const size_t cca_from = env.mac.cca.size(), trace_from = env.trace.size();
  std::vector<size_t> marks = reception_marks(env);

  // READINGS IN LISTEN, FROM THE PACKET START TO THE FIRST EXIT
  int64_t last_update = -1, left_at = -1, first_detect = -1, first_rise = -1;
  int updates = 0, highest = -8192, largest_rise = -8192;
  PacketResult result = receive(env, ppdu, us(10), [&] {
    const gdf::TopModel &model = env.scoreboard->model();
    if (env.now() < ppdu->start || left_at >= 0) return;
    if (model.state() != (uint32_t)ST_LISTEN) {
      left_at = env.now();
      return;
    }
    const gdf::PwrShort &power = model.short_power();
    if (power.update_cycle == last_update) return;
    last_update = power.update_cycle;
    if (!power.short_full) return;
    updates++;
    highest = std::max(highest, power.p20_dbm);
    largest_rise = std::max(largest_rise, power.p20_dbm - power.p20_old_dbm);
    if (power.p20_dbm >= detect_q && first_detect < 0) first_detect = env.now();
    if (power.p20_dbm - power.p20_old_dbm >= rise_q && first_rise < 0) first_rise = env.now();
  });
  uint32_t after[NUM_COUNTERS];
  env.counters(after);
  const uint32_t detects = after[CNT_DETECT] - before[CNT_DETECT], rises = after[CNT_RISE] - before[CNT_RISE];
  int pd = 0;
  for (size_t i = trace_from; i < env.trace.size(); i++) pd |= (env.trace[i].value >> 12) & 1;
  int ed_busy = cca_at(env, ppdu->start).bitmap & 1;
  for (size_t i = cca_from; i < env.mac.cca.size(); i++) ed_busy |= env.mac.cca[i].bitmap & 1;
  const bool detect_first = first_detect >= 0 && (first_rise < 0 || first_detect <= first_rise);
  const int64_t event = detect_first ? first_detect : first_rise;
  auto from_start = [&](int64_t cycle) { return cycle < 0 ? -1.0 : (double)(cycle - ppdu->start) / CYCLES_PER_US; };

  note("%.0f dBm legacy packet, noise %.1f dBm per 20 MHz: %d full-window updates in LISTEN from the packet start, "
       "highest reading %.2f dBm (DET_THRESH %.2f), largest rise %.2f dB (RISE_THRESH %.2f)", dbm,
       noise_dbm_20mhz(env), updates, highest / 4.0, detect_q / 4.0, largest_rise / 4.0, rise_q / 4.0);
  note("rule met by detect at %.3f us, by rise at %.3f us (-1 for never); LISTEN left at %.3f us; DETECT +%u RISE +%u "
       "over the run; lock %s (%.3f us), rx_start %d reason %d, %zu strobes, PD %d", from_start(first_detect),
       from_start(first_rise), from_start(left_at), detects, rises, result.rx ? "yes" : "no", result.lock_us,
       result.rx_start, result.reason, env.strobes.size() - strobes, pd);
  if (result.rx) {
    char name[64];
    std::snprintf(name, sizeof name, "lock_%+.0fdBm_us (below the lock range)", dbm);
    figure(name, result.lock_us, "<=", 6.4, "us");
  }

  // EVENTS AGAINST THE RULE
  if (event < 0) {
    if (left_at >= 0) env.check.error("left LISTEN at %.3f us with no reading that meets a rule", from_start(left_at));
    if (detects || rises) env.check.error("DETECT +%u RISE +%u with no reading that meets a rule", detects, rises);
    if (env.enables.size() != locks) env.check.error("lock without an event");
    if (env.strobes.size() != strobes) env.check.error("gain write without an event");
    if (env.mac.packets.size() != packets) env.check.error("rx_start without an event");
    if (pd) env.check.error("PD busy without an event");
  } else {
    if (left_at < 0 || left_at < event || left_at > event + 16)
      env.check.error("the rule is met at %.3f us, LISTEN left at %.3f us", from_start(event), from_start(left_at));
    if (detect_first && !detects) env.check.error("DETECT not counted");
    if (!detect_first && !rises) env.check.error("RISE not counted");
  }
  if (result.rx) {
    if (!result.rx_start || result.reason != 0) env.check.error("locked, but no normal rx_start/rx_end");
    expect_closed(env, marks, false, ppdu->end, "weak packet");
  }

  // ED far below its threshold
  if (dbm > ed_threshold - 20) return fail_if_errors(env, "level too close to ED_THRESH for this check");
  if (ed_busy) env.check.error("ED bit of the primary busy on a %.0f dBm packet", dbm);
  return fail_if_errors(env);
}

// INPUT RANGE ENDS: +10 DBM
// Above the range a packet takes every coarse step and locks within the strong-signal bound,
// min(6.3 us + k x max(0, SETTLE - 64) / 320 MHz, 6.4 us) for k strobe cycles before the lock.
std::string test_range_strong(Env &env, Args &args) {
  const double dbm = args.number("dbm", 10);
  const int count = args.packets > 0 ? args.packets : 4;
  int index[4], lna[4];
  for (int s = 0; s < 4; s++) {
    const Register &step = reg("STEP" + std::to_string(s));
    index[s] = (int)field_value(step.name, "INDEX", step.reset_value());
    lna[s] = (int)field_value(step.name, "LNA", step.reset_value());
  }
  const int settle = (int)field_value("RFIC", "SETTLE", reg("RFIC").reset_value());
  Stats lock;
  double tightest = 6.4;
  for (int i = 0; i < count; i++) {
    bring_up(env);
    const size_t from = env.strobes.size();
    const uint32_t step3 = env.counter(CNT_SAT_STEP3);
    auto ppdu = legacy(env, dbm, env.now() + us(1) + env.gen.pick(0, 319), 2, true);
    std::vector<size_t> marks = reception_marks(env);
    PacketResult result = receive(env, ppdu, us(10));
    std::vector<int> taken;
    std::string list;
    int cycles_written = 0;
    int64_t previous = -1;
    for (size_t k = from; k < env.strobes.size(); k++) {
      const Strobe &strobe = env.strobes[k];
      if (strobe.cycle < ppdu->start || (result.rx && strobe.cycle >= result.rx->t0)) continue;
      if (strobe.cycle != previous) cycles_written++;
      previous = strobe.cycle;
      if (strobe.chain != 0) continue;
      for (int s = 1; s < 4; s++)
        if (strobe.index == index[s] && strobe.lna == lna[s]) {
          taken.push_back(s);
          list += std::to_string(s) + "@" + std::to_string((strobe.cycle - ppdu->start) / 320.0).substr(0, 4) + "us ";
          int chains = 0;
          for (const Strobe &other : env.strobes) chains += other.cycle == strobe.cycle;
          if (chains != 4) env.check.error("%+.0f dBm packet %d: coarse step %d written on %d chains", dbm, i, s, chains);
        }
    }
    const double bound = std::min(6.3 + cycles_written * std::max(0, settle - 64) / 320.0, 6.4);
    note("%+.0f dBm packet %d: coarse steps on chain 0 %s, %d strobe cycles before the lock, lock %.3f us (bound "
         "%.2f us), SAT_STEP3 +%u, rx_start %d reason %d", dbm, i, list.c_str(), cycles_written, result.lock_us, bound,
         env.counter(CNT_SAT_STEP3) - step3, result.rx_start, result.reason);
    if (taken != std::vector<int>({1, 2, 3}))
      env.check.error("%+.0f dBm packet %d: coarse steps %s, expected 1 2 3 once each", dbm, i, list.c_str());
    if (!result.rx) {
      env.check.error("%+.0f dBm packet %d not locked", dbm, i);
      lock.add(1e9);
      continue;
    }
    lock.add(result.lock_us);
    tightest = std::min(tightest, bound);
    if (result.lock_us > bound) env.check.error("%+.0f dBm packet %d: lock %.3f us, bound %.2f us", dbm, i, result.lock_us, bound);
    if (!result.rx_start || result.reason != 0) env.check.error("%+.0f dBm packet %d not received normally", dbm, i);
    expect_closed(env, marks, false, ppdu->end, "strong packet");
  }
  std::printf("%+.0f dBm: %zu packets, min %.3f us, mean %.3f us, max %.3f us\n", dbm, lock.size(), lock.min(),
              lock.mean(), lock.max());
  figure("lock_+10dBm_max_us", lock.max(), "<=", tightest, "us");
  return fail_if_errors(env);
}

// SECONDARY ED ACROSS A COARSE STEP ON THE PRIMARY
// A steady OFDM-like signal on subchannel 1 of a 40 MHz channel, 5 dB above ED_THRESH and
// S20_THRESH, while primary packets take coarse steps 1 and 1-2. The thresholds are lowered to
// -75 dBm so that the secondary alone does not clip at coarse step 0, whose gain is aimed at -70 dBm.
// With --plan=0 (for higher thresholds, where the secondary takes steps of its own) each packet
// need only take some coarse step.
std::string test_secondary_ed_step(Env &env, Args &args) {
  const double threshold = args.number("thresh", -75);
  const bool plan_steps = args.number("plan", 1) != 0;
  const double secondary_dbm = threshold + 5;
  env.channel.bw = 1;
  env.channel.primary = 0;
  const uint32_t thresh_q = (uint32_t)(int)std::lround(threshold * 4) & 0xfffu;
  bring_up_running(env, [&] {
    env.write("MODE", directed_mode(1, 1, 0));
    env.write("CCA_ED", field_insert("CCA_ED", "ED_THRESH", reg("CCA_ED").reset_value(), thresh_q));
    env.write("CCA_SEC", field_insert("CCA_SEC", "S20_THRESH", reg("CCA_SEC").reset_value(), thresh_q));
  });
  const double window_us = field_value("WINDOW", "LONG_WIN", reg("WINDOW").reset_value()) * 0.1;
  int index[4], lna[4];
  for (int s = 0; s < 4; s++) {
    const Register &step = reg("STEP" + std::to_string(s));
    index[s] = (int)field_value(step.name, "INDEX", step.reset_value());
    lna[s] = (int)field_value(step.name, "LNA", step.reset_value());
  }

  const int64_t start = env.now() + us(2);
  const int length_us = 220;
  env.transmit(env.gen.wander(env.channel, 1, std::vector<double>(length_us, secondary_dbm), start));
  const int64_t from = start + us(2 * window_us + 2);
  const int64_t to = start + us(length_us);
  env.run_until([&] { return env.now() >= from; }, us(40));
  const CcaWord settled = cca_at(env, from);
  const double ed1 = db_field("ED_POWER1", "ED_DBM", env.read("ED_POWER1"));
  note("secondary %.1f dBm on subchannel 1: ED_POWER1 %.2f dBm, CCA %s before the primary packets", secondary_dbm,
       ed1, cca_text(settled).c_str());
  if (!((settled.bitmap >> 1) & 1) || !settled.sec20)
    env.check.error("secondary %.1f dBm not busy after two long windows (%s)", secondary_dbm, cca_text(settled).c_str());

  // PRIMARY PACKETS: ONE COARSE STEP, THEN TWO
  struct Packet { double dbm; std::vector<int> steps; } plan[] = {{-45, {1}}, {-20, {1, 2}}};
  int64_t at = env.now() + us(4);
  for (const Packet &entry : plan) {
    const size_t strobes = env.strobes.size();
    auto ppdu = legacy(env, entry.dbm, at, 8, false);
    PacketResult result = receive(env, ppdu, us(10));
    std::vector<int> taken;
    std::string list;
    for (size_t k = strobes; k < env.strobes.size(); k++) {
      const Strobe &strobe = env.strobes[k];
      if (strobe.chain != 0 || strobe.cycle < ppdu->start || strobe.cycle >= ppdu->end) continue;
      for (int s = 1; s < 4; s++)
        if (strobe.index == index[s] && strobe.lna == lna[s]) {
          taken.push_back(s);
          list += std::to_string(s) + "@" + std::to_string((strobe.cycle - ppdu->start) / 320.0).substr(0, 4) + "us ";
        }
    }
    note("primary %.0f dBm: coarse steps on chain 0 %s, lock %s (%.3f us), rx_start %d reason %d", entry.dbm,
         list.c_str(), result.rx ? "yes" : "no", result.lock_us, result.rx_start, result.reason);
    if (plan_steps &&
        (taken.size() < entry.steps.size() || !std::equal(entry.steps.begin(), entry.steps.end(), taken.begin())))
      env.check.error("primary %.0f dBm: coarse steps %s, expected to begin with the steps of the plan", entry.dbm,
                      list.c_str());
    if (taken.empty()) env.check.error("primary %.0f dBm: no coarse step", entry.dbm);
    at = env.now() + us(10);
    if (at + us(40) > to) env.check.error("primary packets run past the secondary signal");
  }
  env.run_until([&] { return env.now() >= to + us(1); }, us(400));

  // ED BIT 1 AND SECONDARY 20 OVER THE WHOLE SPAN
  int changes = 0;
  std::string list;
  CcaWord previous = settled;
  for (const CcaEvent &event : env.mac.cca) {
    if (event.cycle <= from || event.cycle >= to) continue;
    const int bit = (event.bitmap >> 1) & 1;
    if (bit != ((previous.bitmap >> 1) & 1) || event.sec20 != previous.sec20) {
      changes++;
      if (list.size() < 300) {
        char text[64];
        std::snprintf(text, sizeof text, "%.2fus:ed1=%d,sec20=%d ", (double)(event.cycle - start) / CYCLES_PER_US, bit,
                      event.sec20);
        list += text;
      }
    }
    previous.bitmap = event.bitmap;
    previous.sec20 = event.sec20;
  }
  note("ED bit 1 and cca_sec20_busy changes from %.1f to %d us after the secondary start: %d %s", (double)(from - start) / CYCLES_PER_US,
       length_us, changes, list.c_str());
  figure("secondary_ed_changes_across_coarse_steps", changes, "==", 0, "changes");
  if (changes) env.check.error("ED bit 1 or cca_sec20_busy changed %d times under a steady secondary", changes);
  return fail_if_errors(env);
}

TestRegistrar r1("dir-rifs", 1000000, test_rifs);
TestRegistrar r2("dir-plus5", 1000000, test_plus5);
TestRegistrar r3("dir-greenfield40", 1000000, test_greenfield40);
TestRegistrar r4("dir-obss", 1500000, test_obss);
TestRegistrar r5("dir-wander", 1500000, test_wander);
TestRegistrar r6("dir-secondary-only", 1000000, test_secondary_only);
TestRegistrar r7("dir-ed-reaction", 1000000, test_ed_reaction);
TestRegistrar r8("dir-late-relock", 1000000, test_late_relock);
TestRegistrar r9("dir-stale-report", 1000000, test_stale);
TestRegistrar r10("dir-range-weak", 1000000, test_range_weak);
TestRegistrar r11("dir-range-strong", 2000000, test_range_strong);
TestRegistrar r12("dir-secondary-ed-step", 1500000, test_secondary_ed_step);

}  // namespace
