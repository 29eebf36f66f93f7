#include <algorithm>
#include <cmath>

#include "tests.h"

namespace {

uint32_t mode_word(int bw, int band, int primary, int extra = 0) {
  uint32_t mode = reg("MODE").reset_value();
  mode = field_insert("MODE", "BW", mode, bw);
  mode = field_insert("MODE", "BAND", mode, band);
  mode = field_insert("MODE", "PRIMARY", mode, primary);
  return mode | (uint32_t)extra;
}

// every stream closed its last reception, with ABORT as expected
void expect_close(Env &env, bool abort, const char *what) {
  env.reconcile();
  for (auto &stream : env.demod.streams) {
    if (stream.receptions.empty()) {
      env.check.error("%s: no reception on %s", what, stream.name.c_str());
      continue;
    }
    const auto &rx = stream.receptions.back();
    if (!rx.closed) env.check.error("%s: %s reception not closed", what, stream.name.c_str());
    else if (rx.abort != abort) env.check.error("%s: %s tlast ABORT %d, expected %d", what, stream.name.c_str(), rx.abort, abort);
  }
}

bool state_seen(Env &env, size_t from, int state, int64_t *at = nullptr) {
  for (size_t i = from; i < env.trace.size(); i++)
    if ((int)(env.trace[i].value & 15) == state) {
      if (at) *at = env.trace[i].cycle;
      return true;
    }
  return false;
}

// first cycle at or after `from` where the machine is out of every reception state
int64_t idle_after(Env &env, int64_t from) {
  for (const auto &sample : env.trace) {
    if (sample.cycle < from) continue;
    int s = sample.value & 15;
    if (s == ST_INIT || s == ST_SETTLE || s == ST_LISTEN || s == ST_IGNORE) return sample.cycle;
  }
  return -1;
}

// +5 dBm: step 0 to step 3 in order, then lock
std::string test_plus5(Env &env, Args &) {
  bring_up(env);
  size_t strobes = env.strobes.size();
  PacketResult result = receive(env, legacy(env, 5, env.now() + us(2), 2), us(10));
  std::vector<int> steps;
  const int index[4] = {30, 15, 0, 0}, lna[4] = {3, 2, 1, 0};
  for (size_t i = strobes; i < env.strobes.size(); i++) {
    const Strobe &s = env.strobes[i];
    if (s.chain != 0 || s.cycle > result.ppdu->start + us(6)) continue;
    for (int k = 1; k < 4; k++)
      if (s.index == index[k] && s.lna == lna[k]) steps.push_back(k);
  }
  std::string taken;
  for (int k : steps) taken += std::to_string(k) + " ";
  if (steps != std::vector<int>({1, 2, 3})) env.check.error("coarse steps taken before 6 us were %s, expected 1 2 3", taken.c_str());
  if (!result.rx) return fail_if_errors(env, "+5 dBm burst not locked");
  figure("lock_+5dBm_us (outside the acceptance range)", result.lock_us, "<=", 4.8, "us");
  if (!result.rx_start || result.reason != 0) env.check.error("no normal rx_start/rx_end");
  return fail_if_errors(env);
}

// Saturation held at step 3: counted, and the machine moves on
std::string test_step3(Env &env, Args &) {
  bring_up(env);
  // +10 dBm reads -10 dBFS at step 3 and hardly clips, so the burst is raised to hold saturation there
  auto ppdu = legacy(env, 25, env.now() + us(2), 10);
  PacketResult result = receive(env, ppdu, us(40));
  uint32_t count = env.counter(CNT_SAT_STEP3);
  if (count < 1) env.check.error("SAT_STEP3 not counted");
  if (count > 2) env.check.error("SAT_STEP3 counted %u times for one burst", count);
  if (!wait_listen(env, us(200))) env.check.error("machine stuck after the +25 dBm burst (state %s)", state_name(env.state()));
  return fail_if_errors(env);
}

// L-SIG not found on a long PPDU: SIG_FAIL once, IGNORE until the PPDU ends
std::string test_sig_not_found(Env &env, Args &) {
  bring_up(env);
  auto ppdu = legacy(env, -72, env.now() + us(2), 100);
  ppdu->reports[0].ok = false;
  size_t from = env.trace.size();
  size_t locks = env.enables.size();
  PacketResult result = receive(env, ppdu, us(20));
  if (!result.rx) return fail_if_errors(env, "packet not locked");
  if (result.rx_start) env.check.error("rx_start after a failed L-SIG");
  if (env.counter(CNT_SIG_FAIL) != 1) env.check.error("SIG_FAIL counted %u times", env.counter(CNT_SIG_FAIL));
  if (env.enables.size() - locks != 1) env.check.error("%zu locks on one PPDU", env.enables.size() - locks);
  int64_t at = -1;
  if (!state_seen(env, from, ST_IGNORE, &at)) env.check.error("no IGNORE after SIG failure");
  int64_t back = idle_after(env, ppdu->end);
  for (size_t i = from; i < env.trace.size(); i++) {
    const auto &s = env.trace[i];
    if (at >= 0 && s.cycle > at && s.cycle < ppdu->end && (s.value & 15) != ST_IGNORE) {
      env.check.error("left IGNORE to %s at %.1f us while the PPDU was on air", state_name(s.value & 15),
                      (double)(s.cycle - ppdu->start) / CYCLES_PER_US);
      break;
    }
  }
  (void)back;
  expect_close(env, true, "SIG not found");
  return fail_if_errors(env);
}

std::shared_ptr<Ppdu> dsss_packet(Env &env, double dbm, int bytes) {
  PpduSpec spec;
  spec.format = FMT_DSSS;
  spec.power_dbm = dbm;
  spec.data_symbols = bytes;
  return std::make_shared<Ppdu>(env.gen.dsss(spec, env.channel, env.now() + us(2)));
}

// SFD or header report never arrives: TIMEOUT and IGNORE, no rx_start
std::string dsss_timeout(Env &env, bool sfd_seen) {
  bring_up(env);
  auto ppdu = dsss_packet(env, -72, 8);
  if (sfd_seen) ppdu->reports.resize(1);
  else ppdu->reports.clear();
  size_t from = env.trace.size();
  PacketResult result = receive(env, ppdu, us(200));
  if (!result.rx) return fail_if_errors(env, "DSSS packet not locked");
  if (result.rx_start) env.check.error("rx_start without a header report");
  if (env.counter(CNT_TIMEOUT) != 1) env.check.error("TIMEOUT counted %u times", env.counter(CNT_TIMEOUT));
  if (!state_seen(env, from, ST_IGNORE)) env.check.error("no IGNORE after the timeout");
  if (sfd_seen && !state_seen(env, from, ST_DSSS_HDR)) env.check.error("DSSS_HDR never entered after the SFD report");
  expect_close(env, true, "DSSS timeout");
  return fail_if_errors(env);
}
std::string test_sfd_timeout(Env &env, Args &) { return dsss_timeout(env, false); }
std::string test_hdr_timeout(Env &env, Args &) { return dsss_timeout(env, true); }

// Loss before rx_start: the PPDU stops inside L-LTF, no report
std::string test_loss_before(Env &env, Args &) {
  bring_up(env);
  auto ppdu = legacy(env, -72, env.now() + us(2), 2, false);
  for (auto &chain : ppdu->wave.chain) chain.resize(us(12));
  ppdu->end = ppdu->start + us(12);
  ppdu->reports.clear();
  PacketResult result = receive(env, ppdu, us(40));
  if (!result.rx) return fail_if_errors(env, "packet not locked");
  if (result.rx_start) env.check.error("rx_start or rx_end on a packet lost before its L-SIG");
  // hold-off from the lock plus loss detection: window, latency and hold time
  int64_t bound = result.rx->t0 + 6400 + 1216 + 1280 + 3 + 192 + 256 + 32 + 1280 + 64;
  int64_t idle = idle_after(env, ppdu->end);
  note("lost packet: lock at %lld, idle state from %lld, bound %lld", (long long)result.rx->t0, (long long)idle, (long long)bound);
  if (idle < 0 || idle > bound) env.check.error("not back to INIT or IGNORE within the loss bound");
  if (env.counter(CNT_LOSS) < 1) env.check.error("LOSS not counted");
  expect_close(env, true, "loss before rx_start");
  return fail_if_errors(env);
}

// Loss after rx_start: the PPDU stops 40 us in while L-SIG promised 420 us
std::string test_loss_after(Env &env, Args &) {
  bring_up(env);
  auto ppdu = legacy(env, -72, env.now() + us(2), 100, false);
  for (auto &chain : ppdu->wave.chain) chain.resize(us(40));
  int64_t gone = ppdu->start + us(40);
  PacketResult result = receive(env, ppdu, us(10) - (ppdu->end - gone) + us(20));
  (void)result;
  env.run_until([&] { return !env.mac.open() && env.now() > gone + us(20); }, us(60));
  result = PacketResult();
  result.rx = lock_in(env, ppdu->start - us(1), gone, false);
  if (!result.rx) return fail_if_errors(env, "packet not locked");
  if (env.mac.packets.empty() || env.mac.packets.back().reason != 1)
    env.check.error("rx_end reason %d, expected LOSS (1)", env.mac.packets.empty() ? -1 : env.mac.packets.back().reason);
  int64_t bound = gone + 192 + 256 + 32 + 1280 + 3 + 2 + 64;
  int64_t idle = idle_after(env, gone);
  note("signal gone at %lld, idle state from %lld, bound %lld", (long long)gone, (long long)idle, (long long)bound);
  if (idle < 0 || idle > bound) env.check.error("not back to INIT or IGNORE within the loss bound");
  expect_close(env, true, "loss after rx_start");
  return fail_if_errors(env);
}

// ENABLE = 0 in RX_HOLD
std::string test_disable_hold(Env &env, Args &) {
  bring_up(env);
  auto ppdu = legacy(env, -72, env.now() + us(2), 60, false);
  env.transmit(ppdu);
  if (!wait_state(env, [](int s) { return s == ST_RX_HOLD; }, us(60))) return fail_if_errors(env, "RX_HOLD not reached");
  env.run(us(3));
  size_t strobes = env.strobes.size();
  ApbTransfer off;
  off.addr = reg("CTRL").addr;
  off.write = true;
  off.data = 0;
  for (auto &stream : env.demod.streams) {
    stream.allow_jump = true;
    stream.jump_until = -1;
  }
  int64_t d = env.issue(off)->access_cycle + 1;
  env.run(us(12));
  if (env.mac.packets.empty() || env.mac.packets.back().reason != 5)
    env.check.error("rx_end reason %d, expected DISABLE (5)", env.mac.packets.empty() ? -1 : env.mac.packets.back().reason);
  expect_close(env, true, "disable in RX_HOLD");
  for (auto &stream : env.demod.streams) {
    const auto &rx = stream.receptions.back();
    if (rx.closed && (rx.last_ts < d - 1 || rx.last_ts >= d + stream.spacing))
      env.check.error("%s: disable tlast at TS %lld, ENABLE fell at %lld", stream.name.c_str(), (long long)rx.last_ts, (long long)d);
  }
  if (env.strobes.size() != strobes) env.check.error("gain strobe while ENABLE = 0");
  uint32_t status = env.read("RX_STATUS");
  if ((status & 15) != ST_INIT) env.check.error("state %s with ENABLE = 0, expected INIT", state_name(status & 15));
  if (status & (1u << 12)) env.check.error("PD busy still set with ENABLE = 0");
  env.run_until([&] { return env.now() > ppdu->end + us(5); }, us(400));
  env.enable(true);
  env.run(us(2));
  bool init_write = false;
  for (size_t i = strobes; i < env.strobes.size(); i++) init_write |= env.strobes[i].index == 30 && env.strobes[i].lna == 3;
  if (!init_write) env.check.error("no step 0 write after ENABLE was set again");
  return fail_if_errors(env);
}

// Strong packet on the secondary 20 of a 40 MHz channel only
std::string test_secondary_only(Env &env, Args &) {
  env.channel.bw = 1;
  bring_up(env, [&] { env.write("MODE", mode_word(1, 1, 0)); });
  PpduSpec spec;
  spec.power_dbm = -40;
  spec.data_symbols = 30;
  spec.subchannel = 1;
  auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, env.now() + us(2)));
  size_t from = env.trace.size();
  uint32_t detects = env.counter(CNT_DETECT);
  env.transmit(ppdu);
  bool sec_busy = false;
  env.run_until([&] {
    if (env.now() > ppdu->start + us(8) && env.now() < ppdu->end && env.dut->cca_sec20_busy && (env.dut->cca_ed_bitmap & 2)) sec_busy = true;
    return env.now() > ppdu->end + us(10);
  }, us(400));
  if (lock_in(env, ppdu->start - us(1), ppdu->end + us(5), false) || lock_in(env, ppdu->start - us(1), ppdu->end + us(5), true))
    env.check.error("lock on a secondary-only packet");
  if (env.counter(CNT_DETECT) != detects) env.check.error("primary detect on a secondary-only packet");
  for (size_t i = from; i < env.trace.size(); i++)
    if (env.trace[i].value & (1u << 12)) {
      env.check.error("PD-CCA busy on the primary");
      break;
    }
  if (!sec_busy) env.check.error("secondary 20 ED never busy during the packet");
  return fail_if_errors(env);
}

// primary ED bit against the step time at the ADC
int64_t ed_reaction(Env &env, int64_t step, int want, int64_t limit) {
  int64_t seen = -1;
  env.run_until([&] {
    if (seen < 0 && (int)(env.dut->cca_ed_bitmap & 1) == want) seen = env.now();
    return seen >= 0 || env.now() > step + limit;
  }, limit + us(2));
  return seen < 0 ? -1 : seen - step;
}

std::string test_ed_steps(Env &env, Args &) {
  bring_up(env);
  const int64_t window = us(4);
  struct Step { double dbm; int want; const char *what; } steps[] = {
      {-61, 1, "noise to -61 dBm (1 dB past busy)"},
      {-66, 0, "-61 to -66 dBm (1 dB past idle)"},
      {-40, 1, "-66 to -40 dBm"},
      {-200, 0, "-40 dBm to noise"},
  };
  int64_t at = env.now() + us(2);
  bool ok = true;
  for (const Step &s : steps) {
    if (s.dbm > -150) env.transmit(env.gen.wander(env.channel, 0, std::vector<double>(30, s.dbm), at));
    env.run_until([&] { return env.now() >= at; }, us(40));
    int64_t reaction = ed_reaction(env, at, s.want, window + us(4));
    note("%s: ED %s after %.2f us", s.what, s.want ? "busy" : "idle", reaction / 320.0);
    ok &= figure(s.what, reaction < 0 ? 1e9 : reaction / 320.0, "<=", 4.0, "us");
    if (reaction < 0 || reaction > window) env.check.error("ED reaction to %s beyond one long window", s.what);
    at += us(30);
  }
  return fail_if_errors(env);
}

// Power wandering +-1 dB around -62 dBm: ED takes busy once and stays there
std::string test_wander(Env &env, Args &) {
  bring_up(env);
  std::vector<double> level;
  for (int t = 0; t < 300; t++) level.push_back(-62 + std::sin(t * 2 * M_PI / 23.0));
  int64_t start = env.now() + us(2);
  env.transmit(env.gen.wander(env.channel, 0, level, start));
  int changes = 0, last = env.dut->cca_ed_bitmap & 1;
  env.run_until([&] {
    int bit = env.dut->cca_ed_bitmap & 1;
    if (env.now() > start + us(8) && bit != last) changes++;
    last = bit;
    return env.now() > start + us(295);
  }, us(400));
  figure("ed_changes_while_wandering", changes, "<=", 0, "");
  if (changes) env.check.error("primary ED changed %d times while the power wandered 1 dB around -62 dBm", changes);
  return fail_if_errors(env);
}

// RIFS: a second packet 2 us after the first, within 10 dB
std::string test_rifs(Env &env, Args &) {
  bring_up(env, [&] { env.write("MODE", mode_word(0, 0, 0, 1 << 12)); });
  auto first = legacy(env, -74, env.now() + us(2), 3, false);
  auto second = legacy(env, -70, first->end + us(2), 3, false);
  env.transmit(first);
  PacketResult result = receive(env, second, us(12));
  if (env.mac.packets.size() < 2) return fail_if_errors(env, "fewer than two rx_start");
  const auto &a = env.mac.packets[env.mac.packets.size() - 2], &b = env.mac.packets.back();
  if (a.reason != 0 || b.reason != 0) env.check.error("RIFS burst rx_end reasons %d and %d", a.reason, b.reason);
  if (!result.rx) env.check.error("second packet not locked");
  if (env.counter(CNT_RIFS) != 1) env.check.error("RIFS counted %u times", env.counter(CNT_RIFS));
  return fail_if_errors(env);
}

// 40 MHz greenfield
std::string test_gf40(Env &env, Args &) {
  env.channel.bw = 1;
  bring_up(env, [&] { env.write("MODE", mode_word(1, 1, 0)); });
  PpduSpec spec;
  spec.format = FMT_HT_GF;
  spec.bw = 1;
  spec.power_dbm = -72;
  spec.data_symbols = 3;
  PacketResult result = receive(env, std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, env.now() + us(2))), us(12));
  if (!result.rx) return fail_if_errors(env, "greenfield packet not locked");
  if (!result.rx_start || result.reason != 0) env.check.error("no normal rx_start/rx_end");
  if (env.counter(CNT_HT) != 1) env.check.error("HT counted %u times", env.counter(CNT_HT));
  return fail_if_errors(env);
}

// Other-color HE below OBSS-PD, then an own-BSS HE packet
std::string test_obss(Env &env, Args &) {
  bring_up(env, [&] {
    env.write("MODE", mode_word(0, 1, 0, (1 << 14) | (1 << 15) | (5 << 16)));
  });
  PpduSpec spec;
  spec.format = FMT_HE_SU;
  spec.power_dbm = -84;
  spec.data_symbols = 40;
  spec.color = 9;
  PacketResult other = receive(env, std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, env.now() + us(2))), us(10));
  if (!other.rx) env.check.error("other-color packet not locked");
  if (env.counter(CNT_OBSS) != 1) env.check.error("OBSS counted %u times", env.counter(CNT_OBSS));
  if (env.mac.packets.empty() || env.mac.packets.back().reason != 2) env.check.error("no rx_end with reason OBSS-PD");
  wait_quiet(env, us(6), us(200));
  spec.power_dbm = -72;
  spec.color = 5;
  spec.data_symbols = 3;
  PacketResult own = receive(env, std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, env.now() + us(2))), us(12));
  if (!own.rx) env.check.error("own-BSS packet not locked");
  if (!own.rx_start || own.reason != 0) env.check.error("own-BSS packet without normal rx_start/rx_end");
  for (auto &stream : env.demod.streams) {
    const auto &rx = stream.receptions.back();
    if (own.rx && rx.relock_ts != own.ppdu->ltf2 && !(rx.relock_ts > own.ppdu->ltf2 && rx.relock_ts < own.ppdu->ltf2 + stream.spacing))
      env.check.error("%s: RELOCK at TS %lld, first HE-LTF sample at %lld", stream.name.c_str(), (long long)rx.relock_ts,
                      (long long)own.ppdu->ltf2);
  }
  return fail_if_errors(env);
}

// Primary change requested mid-packet at 80 MHz
std::string test_primary_change(Env &env, Args &) {
  env.channel.bw = 2;
  bring_up(env, [&] { env.write("MODE", mode_word(2, 1, 0)); });
  auto ppdu = legacy(env, -72, env.now() + us(2), 20, false);
  env.transmit(ppdu);
  if (!wait_state(env, [](int s) { return s == ST_RX_HOLD; }, us(60))) return fail_if_errors(env, "RX_HOLD not reached");
  env.write("MODE", mode_word(2, 1, 3));
  env.commit();
  int64_t swap = -1;
  while (env.now() < ppdu->end + us(40)) {
    if (env.read("STATUS") & 4u) {
      swap = env.now();
      break;
    }
    env.run(6);
  }
  if (swap < 0) return fail_if_errors(env, "no swap");
  int64_t entry = 0;
  for (auto &stream : env.demod.streams) entry = std::max(entry, stream.receptions.back().last_ts + LATENCY - 1);
  if (swap < entry) env.check.error("swap before tlast entered every FIFO");
  env.channel.primary = 3;
  uint32_t detects = env.counter(CNT_DETECT), rises = env.counter(CNT_RISE);
  int64_t idle_from = -1;
  int changes_after = 0;
  env.run_until([&] {
    int busy = env.dut->cca_primary_busy;
    if (idle_from < 0 && !busy) idle_from = env.now();
    if (idle_from >= 0 && busy) changes_after++;
    return env.now() > swap + us(40);
  }, us(50));
  note("swap seen by %lld, primary CCA idle from %lld (%.2f us)", (long long)swap, (long long)idle_from, (idle_from - swap) / 320.0);
  if (env.counter(CNT_DETECT) != detects || env.counter(CNT_RISE) != rises) env.check.error("false trigger after the primary change");
  if (idle_from >= 0 && idle_from - swap < us(4) - 8)
    env.check.error("primary CCA idle %.2f us after the swap, before the long window refilled", (idle_from - swap) / 320.0);
  if (idle_from < 0) env.check.error("primary CCA never idle after the refill");
  else if (idle_from - swap > 2560 + us(4) + us(2)) env.check.error("primary CCA busy beyond the flush and refill");
  if (changes_after) env.check.error("primary CCA busy again after the refill on a quiet channel");
  return fail_if_errors(env);
}

// 24 us ACK whose L-SIG report arrives after it ended
std::string test_short_ack(Env &env, Args &) {
  bring_up(env);
  env.demod.decode_latency = us(2.5);
  auto ppdu = legacy(env, -72, env.now() + us(2), 1, false);
  PacketResult result = receive(env, ppdu, us(20));
  if (!result.rx) return fail_if_errors(env, "ACK not locked");
  if (!result.rx_start || result.reason != 0) return fail_if_errors(env, "no rx_start with a normal rx_end");
  const auto &packet = env.mac.packets.back();
  if (packet.start < ppdu->end) env.check.error("report arrived before the ACK ended; the case is not exercised");
  if (packet.end != packet.start + 1) env.check.error("rx_end %lld cycles after rx_start, expected 1", (long long)(packet.end - packet.start));
  for (auto &stream : env.demod.streams) {
    const auto &rx = stream.receptions.back();
    if (rx.abort || rx.last_ts < ppdu->end || rx.last_ts >= ppdu->end + stream.spacing)
      env.check.error("%s: tlast at TS %lld abort %d, PPDU end %lld", stream.name.c_str(), (long long)rx.last_ts, rx.abort,
                      (long long)ppdu->end);
  }
  return fail_if_errors(env);
}

// Overflow on the START beat and on the tlast beat
std::string test_overflow(Env &env, Args &) {
  bring_up(env);
  for (int which = 0; which < 2; which++) {
    wait_quiet(env, us(6), us(200));
    auto ppdu = legacy(env, -72, env.now() + us(2), 4, false);
    int64_t centre = which == 0 ? ppdu->start + us(4) + LATENCY : ppdu->end + LATENCY;
    // The START hold ends 5.5 us into the L-STF, so the demodulator still gets
    // its last 1.6 us of L-STF and the reception can end normally.
    int64_t after = which == 0 ? us(1.5) : us(3);
    for (auto &stream : env.demod.streams) stream.pressure.hold_low = {{centre - us(3), centre + after}};
    PacketResult result = receive(env, ppdu, us(16));
    for (auto &stream : env.demod.streams) stream.pressure.hold_low.clear();
    if (!result.rx) {
      env.check.error("packet %d not locked", which);
      continue;
    }
    for (auto &stream : env.demod.streams) {
      const auto &rx = stream.receptions.back();
      bool gap = which == 0 ? rx.start_gap : rx.last_gap;
      if (!gap) env.check.error("%s: %s beat not moved across a drop (no GAP)", stream.name.c_str(), which ? "tlast" : "START");
      if (!rx.closed) env.check.error("%s: reception not closed after the drop", stream.name.c_str());
    }
    if (!result.rx_start || result.reason != 0) env.check.error("packet %d: no normal rx_start/rx_end under overflow", which);
  }
  uint32_t status = env.read("STATUS");
  if (((status >> 3) & 31) != 31) env.check.error("STATUS.OVF 0x%x, expected every stream", (status >> 3) & 31);
  for (int s = 0; s < 5; s++)
    if (env.counter(CNT_OVF0 + s) == 0) env.check.error("OVF counter of stream %d not counting", s);
  return fail_if_errors(env);
}

// Random backpressure on every stream across several packets
std::string test_backpressure(Env &env, Args &) {
  bring_up(env);
  env.demod.set_pressure(0.55);
  int received = 0;
  for (int i = 0; i < 6; i++) {
    wait_quiet(env, us(6), us(200));
    PacketResult result = receive(env, legacy(env, env.gen.uniform(-80, -66), env.now() + us(2), 3), us(12));
    received += result.rx_start && result.reason == 0;
  }
  if (received != 6) env.check.error("%d of 6 packets received normally under backpressure", received);
  return fail_if_errors(env);
}

TestRegistrar r1("plus5", 3000000, test_plus5);
TestRegistrar r2("step3", 3000000, test_step3);
TestRegistrar r3("sig-not-found", 3000000, test_sig_not_found);
TestRegistrar r4("sfd-timeout", 3000000, test_sfd_timeout);
TestRegistrar r5("hdr-timeout", 3000000, test_hdr_timeout);
TestRegistrar r6("loss-before-start", 3000000, test_loss_before);
TestRegistrar r7("loss-after-start", 3000000, test_loss_after);
TestRegistrar r8("disable-hold", 3000000, test_disable_hold);
TestRegistrar r9("secondary-only", 3000000, test_secondary_only);
TestRegistrar r10("ed-steps", 3000000, test_ed_steps);
TestRegistrar r11("wander", 3000000, test_wander);
TestRegistrar r12("rifs", 3000000, test_rifs);
TestRegistrar r13("gf40", 3000000, test_gf40);
TestRegistrar r14("obss", 3000000, test_obss);
TestRegistrar r15("primary-change", 3000000, test_primary_change);
TestRegistrar r16("short-ack", 3000000, test_short_ack);
TestRegistrar r17("overflow", 3000000, test_overflow);
TestRegistrar r18("backpressure", 3000000, test_backpressure);

}  // namespace
