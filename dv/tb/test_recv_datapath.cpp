#include <algorithm>
#include <climits>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "directed.h"
#include "tests.h"

namespace {

using namespace directed;

const double DSSS_LIMIT_US = 23.0;
const double RMS_LIMIT_DB = 1.5;
const double TARGET_DBFS = -15.0;  // TA default, -60 in 0.25 dB
const int REASON_LOSS = 1;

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

// DSSS NEAR -56 dBm ON TWO TO FOUR CHAINS
// At about 38 dB SNR the INIT gain clips the SYNC only on its peaks. Every PPDU must lock DSSS
// within 23 us of its SYNC start and be received, and no OFDM lock may take it. The chips are
// raised-cosine (roll-off 0.5, --rolloff=0 for the low-passed rectangular chips of top-dsss) in the
// channel of top-dsss, with long and short preambles in turn. For probes, --flat=1 puts the same
// single tap, without CFO, on every chain, --phase fixes its carrier phase in degrees, and --power and
// --offset fix the power and the start within its 320-cycle draw.
struct DsssGroup {
  int chains, bw, primary;
};

struct DsssTally {
  int total = 0, received = 0, typed_ofdm = 0;
};

void dsss_typed_group(Env &env, Args &args, const DsssGroup &group, int packets, DsssTally &tally) {
  const int mask = (1 << group.chains) - 1;
  env.channel.bw = group.bw;
  env.channel.primary = group.primary;
  env.active_chains = group.chains;
  bring_up(env, [&] { env.write("MODE", directed_mode(group.bw, 0, group.primary, 0, mask)); });
  for (int i = 0; i < packets; i++, tally.total++) {
    const int total = tally.total;
    if (!wait_quiet(env, us(6), us(400))) {
      env.check.error("machine not back in LISTEN before DSSS packet %d", total);
      break;
    }
    PpduSpec spec;
    spec.format = FMT_DSSS;
    spec.dsss_short = (total & 1) != 0;
    spec.power_dbm = env.gen.uniform(-57.6, -55.6);
    // 16 us of PSDU at 1 Mbps, 12 to 20 us at 2 Mbps
    spec.data_symbols = spec.dsss_short ? env.gen.pick(3, 5) : 2;
    spec.channel.taps = 3;
    spec.channel.spread_ns = 30;
    spec.channel.cfo_hz = env.gen.uniform(-50e3, 50e3);
    spec.dsss_rolloff = args.number("rolloff", 0.5);
    int offset = env.gen.pick(0, 319);
    if (args.number("flat", 0)) {
      spec.channel = Channel();
      spec.channel.phase = env.gen.uniform(0.0, 2.0 * M_PI);
    }
    if (args.number("phase", -1) >= 0) spec.channel.phase = args.number("phase", 0) * M_PI / 180.0;
    if (args.number("power", 0) < 0) spec.power_dbm = args.number("power", 0);
    if (args.number("offset", -1) >= 0) offset = (int)args.number("offset", 0);
    auto ppdu = std::make_shared<Ppdu>(env.gen.dsss(spec, env.channel, env.now() + us(1) + offset));
    // --trace=1 prints the model's OFDM plateau test on every sample of the first 2,000 cycles
    uint64_t samples = 0;
    auto trace = [&] {
      if (!args.number("trace", 0) || !env.scoreboard || env.now() < ppdu->start || env.now() > ppdu->start + 2000) return;
      const gdf::ctl::OfdModel &ofd = env.scoreboard->model().ofd();
      if (ofd.samples() == samples) return;
      samples = ofd.samples();
      const auto &t = ofd.trace;
      note("p %+lld: n %llu eval %d plateau %d run %u margin %.3f terms %u template %d peak %d age %u",
           (long long)(env.now() - ppdu->start), (unsigned long long)t.n, t.plateau_eval, t.plateau, t.run,
           t.plateau_margin, t.valid_terms, t.template_eval, t.peak, t.age);
    };
    PacketResult result = receive(env, ppdu, us(10), trace);
    const EnableReception *ofdm = lock_in(env, ppdu->start - us(1), ppdu->end, false);
    const bool normal = result.rx_start && result.reason == 0;
    const bool ok = result.rx && !ofdm && normal && result.lock_us <= DSSS_LIMIT_US;
    tally.received += ok;
    tally.typed_ofdm += ofdm != nullptr;
    char line[200];
    std::snprintf(line, sizeof line, "dsss %d chains %d %d MHz %s %.2f dBm: DSSS lock %.2f us, OFDM lock %.2f us, rx_start %d reason %d",
                  total, group.chains, 20 << group.bw, spec.dsss_short ? "short" : "long", spec.power_dbm,
                  result.lock_us, ofdm ? (double)(ofdm->t0 - ppdu->start) / CYCLES_PER_US : -1.0, result.rx_start,
                  result.reason);
    note("%s", line);
    if (!ok) env.check.error("%s", line);
  }
}

std::string dsss_typed_verdict(Env &env, const DsssTally &tally) {
  std::printf("DSSS PPDUs at -57.6 to -55.6 dBm: %d, received %d, typed OFDM %d\n", tally.total, tally.received,
              tally.typed_ofdm);
  figure("dsss_typed_received", tally.received, "==", tally.total, "");
  return fail_if_errors(env);
}

// The groups cover four, three and two chains, the last at 40 MHz.
std::string test_dsss_typed(Env &env, Args &args) {
  const DsssGroup groups[] = {{4, 0, 0}, {3, 0, 0}, {2, 1, 1}};
  const int per_group = args.packets > 0 ? args.packets : 8;
  DsssTally tally;
  for (const DsssGroup &group : groups) dsss_typed_group(env, args, group, per_group, tally);
  return dsss_typed_verdict(env, tally);
}

// One group from reset, --chains (CHAIN_MASK of the lowest chains), --bw and --primary.
std::string test_dsss_chains(Env &env, Args &args) {
  DsssGroup group;
  group.chains = (int)args.number("chains", 4);
  group.bw = (int)args.number("bw", 0);
  group.primary = (int)args.number("primary", 0);
  if (group.chains < 1 || group.chains > 4 || group.bw < 0 || group.bw > 1 || group.primary >= (1 << group.bw))
    return "--chains, --bw or --primary outside the 2.4 GHz configurations";
  DsssTally tally;
  dsss_typed_group(env, args, group, args.packets > 0 ? args.packets : 6, tally);
  return dsss_typed_verdict(env, tally);
}

// ENABLE FALLING IN THE CYCLE OF A LOCK
// The fall of ENABLE in t0 closes the reception at t0 + 1, and every stream that carried its
// START must carry an abort tlast on the first beat at or after t0 + 1. OFDM locks lie at one
// phase of the 16-cycle measurement beat, whether the detection or the settled flag comes last
// (LOOP.N 16 to 40 moves them by whole beats), and that phase is off every stream beat. The probes
// show that phase, and the placed falls are made on an OFDM lock and on a DSSS lock, whose phase
// is on the p80 and w160 beats. Probes and falls run in their own blocks on the test's seed.
struct EnablePlace {
  bool dsss = false;
  int loop_n = 16, shift = 0;
  int64_t t0 = -1;  // TS of the lock
};

void enable_close_case(Env &env, const EnablePlace &place, bool probe, EnablePlace &seen) {
  char what[96];
  std::snprintf(what, sizeof what, "%s, LOOP.N %d, start %+d%s", place.dsss ? "DSSS" : "OFDM", place.loop_n, place.shift,
                probe ? ", lock probe" : "");
  bring_up(env, [&] {
    env.write("LOOP", field_insert("LOOP", "N", reg("LOOP").reset_value(), (uint32_t)place.loop_n));
  });
  const int64_t start = env.now() + us(2) + place.shift;
  std::shared_ptr<Ppdu> first;
  if (place.dsss) {
    PpduSpec spec;
    spec.format = FMT_DSSS;
    spec.power_dbm = -70;
    spec.data_symbols = 1;
    first = std::make_shared<Ppdu>(env.gen.dsss(spec, env.channel, start));
  } else {
    first = legacy(env, -70, start, 1, false);
  }
  first->end = first->start + (place.dsss ? us(20) : us(9));
  for (auto &chain : first->wave.chain) chain.resize((size_t)(first->end - first->start));
  first->reports.clear();

  const std::vector<size_t> marks = reception_marks(env);
  for (auto &stream : env.demod.streams) {
    stream.keep = true;
    stream.history.clear();
  }
  const size_t locks = env.enables.size();
  const size_t packets = env.mac.packets.size();
  env.transmit(first);
  // no status poll from here, so the probe and the placed run see the same bus
  env.polling = false;

  if (probe) {
    if (!env.run_until([&] { return env.enables.size() > locks; }, us(20))) {
      env.check.error("%s: PPDU not locked", what);
    } else {
      seen.t0 = env.enables[locks].t0 - env.ts0();
      note("%s: %s lock at TS %lld, TS modulo 16 %lld", what, env.enables[locks].dsss ? "DSSS" : "OFDM",
           (long long)seen.t0, (long long)(seen.t0 % 16));
      if (env.enables[locks].dsss != place.dsss) seen.t0 = -1;
    }
    env.polling = true;
    env.run(64);
    return;
  }

  // FALL IN t0, setup in t0 - 2 and access in t0 - 1
  const int64_t fall = env.ts0() + place.t0;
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
  env.run_until([&] { return env.now() >= std::max(fall + LATENCY + 64, first->end + 64); }, us(40));
  env.reconcile();

  if (env.enables.size() != locks + 1 || env.enables[locks].dsss != place.dsss || env.enables[locks].t0 != fall) {
    env.check.error("%s: no single lock at TS %lld", what, (long long)place.t0);
    return;
  }
  const int64_t close = fall + 1;
  if (env.mac.packets.size() != packets) env.check.error("%s: rx_start for a PPDU with no L-SIG", what);

  // EVERY START WITH ITS ABORT tlast
  bool open = false;
  for (int s = 0; s < 5; s++) {
    StreamMonitor &stream = env.demod.streams[s];
    const bool on_beat = place.t0 % stream.spacing == 0;
    const int64_t start_beat = beat_at_or_after(env, fall, stream.spacing);
    const int64_t close_beat = beat_at_or_after(env, close, stream.spacing);
    if (marks[s] >= stream.receptions.size()) {
      // lock and close in the events of one beat: lost whole, shown by RX_NUM
      if (start_beat != close_beat) env.check.error("%s: %s has no START for a lock %lld cycles before its close beat", what,
                                                     stream.name.c_str(), (long long)(close_beat - fall));
      continue;
    }
    const StreamReception &rx = stream.receptions[marks[s]];
    note("%s: %s t0 %s beat, START TS %lld, %s", what, stream.name.c_str(), on_beat ? "on a" : "off a",
         (long long)(rx.start_ts - env.ts0()),
         rx.closed ? (std::string("tlast TS ") + std::to_string(rx.last_ts - env.ts0()) + (rx.abort ? " ABORT" : "")).c_str()
                   : "no tlast");
    if (rx.start_ts != start_beat)
      env.check.error("%s: %s START at TS %lld, first beat at or after t0 is %lld", what, stream.name.c_str(),
                      (long long)(rx.start_ts - env.ts0()), (long long)(start_beat - env.ts0()));
    if (!rx.closed) {
      open = true;
      env.check.error("%s: %s reception %d from START TS %lld has no tlast", what, stream.name.c_str(), rx.num,
                      (long long)(rx.start_ts - env.ts0()));
    } else if (!rx.abort || rx.last_ts != close_beat) {
      env.check.error("%s: %s tlast TS %lld ABORT %d, expected an abort tlast at TS %lld", what, stream.name.c_str(),
                      (long long)(rx.last_ts - env.ts0()), rx.abort, (long long)(close_beat - env.ts0()));
    }
  }
  for (auto &stream : env.demod.streams) {
    stream.keep = false;
    stream.history.clear();
  }
  // An open reception would stop the run at the first beat after ENABLE rises (a_open_kind).
  if (open) return;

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
  if (!result.rx || !result.rx_start || result.reason != 0)
    env.check.error("%s: second PPDU not received normally", what);
  else
    expect_closed(env, second_marks, false, second->end, what);
}

std::string test_enable_close(Env &env, Args &args) {
  // LOCK PROBES
  EnablePlace ofdm, dsss;
  for (bool kind : {false, true}) {
    for (int loop_n : {16, 32}) {
      for (int shift = 0; shift < 16 && dsss.t0 < 0; shift += 5) {
        EnablePlace place, seen;
        place.dsss = kind;
        place.loop_n = loop_n;
        place.shift = shift;
        std::string side = side_run(args, env.watchdog_cycles, [&](Env &e) { enable_close_case(e, place, true, seen); });
        if (!side.empty()) env.check.error("%s lock probe, LOOP.N %d, start %+d: %s", kind ? "DSSS" : "OFDM", loop_n, shift,
                                           side.c_str());
        if (seen.t0 < 0) continue;
        place.t0 = seen.t0;
        if (!kind && (ofdm.t0 < 0 || (place.t0 % 4 == 0 && ofdm.t0 % 4 != 0))) ofdm = place;
        if (kind && place.t0 % 4 == 0) dsss = place;
      }
    }
  }
  if (ofdm.t0 >= 0 && ofdm.t0 % 4 != 0) note("no OFDM lock probe put t0 on a p80 beat");
  if (dsss.t0 < 0) return fail_if_errors(env, "no DSSS lock on a p80 beat in the probes");
  std::vector<EnablePlace> places;
  if (ofdm.t0 >= 0) places.push_back(ofdm);
  else env.check.error("no OFDM lock in the probes");
  places.push_back(dsss);

  // PLACED FALLS, the DSSS one last in this block
  for (size_t i = 0; i < places.size(); i++) {
    const EnablePlace &place = places[i];
    note("placed fall: %s lock, LOOP.N %d, start %+d, TS %lld (modulo 16: %lld)", place.dsss ? "DSSS" : "OFDM",
         place.loop_n, place.shift, (long long)place.t0, (long long)(place.t0 % 16));
    EnablePlace unused;
    if (i + 1 < places.size()) {
      std::string side = side_run(args, env.watchdog_cycles, [&](Env &e) { enable_close_case(e, place, false, unused); });
      if (!side.empty()) env.check.error("%s fall at t0: %s", place.dsss ? "DSSS" : "OFDM", side.c_str());
    } else {
      enable_close_case(env, place, false, unused);
    }
  }
  return fail_if_errors(env);
}

// LOSS AFTER A PPDU CUT SHORT, DC LOOP ON
// Noise at -101 dBm per 20 MHz. The L-SIG reports an end 20,000 cycles past the energy, and the
// energy stops 2,000 to 7,000 cycles after the L-SIG has left the streams, so the reception ends
// on loss. With e the last sample of energy the machine must be back in LISTEN by
// e + LOSS_HOLD + 16 x SHORT_WIN + 260 + max(SETTLE, 1), with the DC loop off or held, whatever
// the offset, because loss reads the loss power (interface specification, RFIC gain port). The
// poll reads the state every two cycles, so the bound cycle itself is read exactly.
struct CutShortPlan {
  std::vector<std::pair<int, int>> groups;  // CHAIN_MASK, packets
  bool end_after_full = false;              // L-SIG end 20,000 cycles past the uncut PPDU, else past e
  bool dc_steps = false;                    // Gaussian RFIC offset stepped at every gain write
};

std::string cut_short_run(Env &env, Args &args, const CutShortPlan &plan) {
  env.rfic.nf_db = 0.0;
  env.rfic.dc_max_lsb = 0.0;
  // --dc_whole=1 rounds every drawn offset to whole LSB, the input of the LISTEN bound
  if (plan.dc_steps) {
    env.rfic.dc_whole_lsb = args.number("dc_whole", 0) != 0;
    for (auto &chain : env.rfic.dc_rms_lsb)
      for (double &rail : chain) rail = env.gen.uniform(4, 16);
    env.rfic.seed_dc(args.seed * 977 + 13);
    for (int c = 0; c < 4; c++)
      note("chain %d: RFIC offset %.1f and %.1f LSB rms (I, Q), new at every gain write", c, env.rfic.dc_rms_lsb[c][0],
           env.rfic.dc_rms_lsb[c][1]);
  }
  const bool dc_en = args.number("dc_en", 1) != 0;
  const int64_t bound_after_e = reset_field("LOSS", "LOSS_HOLD") + 16 * reset_field("WINDOW", "SHORT_WIN") + 260 +
                                std::max(reset_field("RFIC", "SETTLE"), 1);
  Stats after_e;
  int late = 0, ended = 0, index = 0;
  for (const auto &group : plan.groups) {
    const int mask = group.first;
    if (mask != 0xF || !dc_en)
      bring_up(env, [&] {
        if (mask != 0xF) env.write("MODE", directed_mode(0, 0, 0, 0, mask));
        if (!dc_en) env.write_field("ADC", "DC_EN", 0);
      });
    else
      bring_up(env);
    env.active_chains = __builtin_popcount((unsigned)mask);
    note("CHAIN_MASK 0x%x, noise %.2f dBm in 20 MHz, LISTEN bound e + %lld", mask, noise_dbm_20mhz(env),
         (long long)bound_after_e);
    for (int n = 0; n < group.second; n++, index++) {
      const int i = index;
      if (!wait_quiet(env, us(6), us(400))) {
        env.check.error("machine not back in LISTEN before packet %d", i);
        break;
      }
      const double dbm = env.gen.uniform(-35, -15);
      auto ppdu = legacy(env, dbm, env.now() + us(2) + env.gen.pick(0, 319), 10, true);
      const int64_t lsig_end = ppdu->start + us(20);
      const int64_t e = lsig_end + LATENCY + env.gen.pick(2000, 7000);
      const int64_t full_end = ppdu->end;
      for (auto &chain : ppdu->wave.chain) chain.resize((size_t)(e + 1 - ppdu->start));
      ppdu->end = (plan.end_after_full ? full_end : e) + 20000;
      const size_t packets_before = env.mac.packets.size();
      const int64_t bound = e + bound_after_e;
      env.transmit(ppdu);
      // --trace=1 prints the model's primary power every 256 cycles from e - 512
      const bool trace = args.number("trace", 0) != 0;
      env.run_until(
          [&] {
            if (trace && env.scoreboard && env.now() >= e - 512 && (env.now() - e) % 256 == 0)
              note("e %+lld: state %s, P20 %.2f dBm", (long long)(env.now() - e), state_name(env.state()),
                   env.scoreboard->model().short_power().p20_dbm / 4.0);
            return env.now() > e && (env.state() == ST_LISTEN || env.now() >= bound - 8);
          },
          std::max(e + us(40), ppdu->end + us(20)) - env.now());
      bool listen_by_bound = env.state() == ST_LISTEN && env.now() <= bound;
      if (!listen_by_bound && env.now() <= bound) listen_by_bound = env.read_state_of(bound) == ST_LISTEN;
      env.run_until([&] { return env.state() == ST_LISTEN; },
                    std::max(e + us(40), ppdu->end + us(20)) - env.now());
      env.run(64);
      env.reconcile();

      int64_t entered = -1;
      for (const StatusSample &sample : env.trace) {
        if (sample.cycle <= e) continue;
        if ((int)(sample.value & 15) == ST_LISTEN) {
          entered = sample.cycle;
          break;
        }
      }
      int reason = -1;
      bool started = false;
      for (size_t k = packets_before; k < env.mac.packets.size(); k++) {
        started = true;
        reason = env.mac.packets[k].reason;
      }
      char line[256];
      std::snprintf(line, sizeof line, "packet %d at %.1f dBm, energy ends %lld cycles after the L-SIG left the streams: LISTEN polled %lld cycles after e (bound %lld, %s at the bound), rx_end reason %d",
                    i, dbm, (long long)(e - lsig_end - LATENCY), entered < 0 ? -1LL : (long long)(entered - e),
                    (long long)bound_after_e, listen_by_bound ? "in LISTEN" : "not in LISTEN", reason);
      note("%s", line);
      if (entered >= 0) after_e.add((double)(entered - e));
      if (entered < 0 || !listen_by_bound) {
        late++;
        env.check.error("%s: LISTEN after the bound", line);
      }
      if (!started || reason != REASON_LOSS) {
        ended++;
        env.check.error("%s: expected rx_start and rx_end with reason LOSS", line);
      }
    }
  }
  if (after_e.size())
    std::printf("LISTEN after e: %zu packets, min %.0f, max %.0f cycles, bound %lld\n", after_e.size(), after_e.min(),
                after_e.max(), (long long)bound_after_e);
  figure("dc_cut_short_listen_late_packets", late, "<=", 0, "");
  if (plan.dc_steps || plan.end_after_full) figure("dc_cut_short_not_loss_packets", ended, "<=", 0, "");
  return fail_if_errors(env);
}

// The RFIC adds no DC offset here. At the gain of a strong PPDU this noise is far below one LSB,
// so an offset near half an LSB would leave a quantization floor near -87 dBm, above the loss level.
// --dc_en=0 runs the same PPDUs with the DC-offset loop off.
std::string test_dc_cut_short(Env &env, Args &args) {
  CutShortPlan plan;
  plan.groups = {{0xF, args.packets > 0 ? args.packets : 6}};
  return cut_short_run(env, args, plan);
}

// The RFIC offset takes a new Gaussian value at every gain write, each chain and rail with its
// own rms of 4 to 16 LSB, so the estimate must follow the steps of the packet's own gain writes.
// These offsets are fractional. The specification states the LISTEN bound for an input offset of
// whole LSB, which --dc_whole=1 gives (top-recv-dc-cut-short-steps-whole).
std::string test_dc_cut_short_steps(Env &env, Args &args) {
  CutShortPlan plan;
  plan.groups = {{0xF, args.packets > 0 ? args.packets : 8}};
  plan.end_after_full = true;
  plan.dc_steps = true;
  return cut_short_run(env, args, plan);
}

// No RFIC offset, four chains and then CHAIN_MASK 0x1, each from reset.
std::string test_dc_cut_short_chains(Env &env, Args &args) {
  CutShortPlan plan;
  const int per_group = args.packets > 0 ? args.packets : 6;
  plan.groups = {{0xF, per_group}, {0x1, per_group}};
  plan.end_after_full = true;
  return cut_short_run(env, args, plan);
}

// POST-LOCK RMS AFTER A LATE COARSE STEP 2
// Strong legacy PPDUs with 100 to 200 kHz of CFO and multipath, four chains, then eight at
// -30.7 dBm and -179 kHz. The ADC RMS over the PPDU after the lock is measured as top-lock
// measures it. The late step 2 is shown from the strobes of chain 0, and the test must reach it
// at least once.
double post_lock_rms(Env &env, const PacketResult &result) {
  int64_t from = std::max(result.rx->t0, result.ppdu->start + us(8));
  int64_t to = result.ppdu->start + us(20);
  if (to - from < us(4)) return 99;
  double worst = 0;
  for (int c = 0; c < env.active_chains; c++)
    worst = std::max(worst, std::fabs(env.adc_power_db(c, from, to) - TARGET_DBFS));
  return worst;
}

std::string test_step2_rms(Env &env, Args &args) {
  bring_up(env);
  struct Draw {
    double dbm, cfo_khz;
  };
  std::vector<Draw> draws;
  // At the reset thresholds, -30.2 to -29.6 dBm leaves the ADC clipping only on peaks after coarse
  // step 1, where step 2 comes late in a few percent of PPDUs. Elsewhere in -33 to -25 dBm it is rarer.
  const int packets = args.packets > 0 ? args.packets : 48;
  const double lo = args.number("lo", -30.2), hi = args.number("hi", -29.6);
  for (int i = 0; i < packets; i++) {
    const double magnitude = env.gen.uniform(100, 200);
    draws.push_back({env.gen.uniform(lo, hi), (i & 1) ? magnitude : -magnitude});
  }
  for (int i = 0; i < 8; i++) draws.push_back({-30.7, -179.0});
  const int step1_index = reset_field("STEP1", "INDEX"), step1_lna = reset_field("STEP1", "LNA");
  const int step2_index = reset_field("STEP2", "INDEX"), step2_lna = reset_field("STEP2", "LNA");
  const int settle = reset_field("RFIC", "SETTLE");
  int outside = 0, late_step2 = 0;
  Stats rms;
  for (size_t i = 0; i < draws.size(); i++) {
    if (!wait_quiet(env, us(6), us(300))) {
      env.check.error("machine not back in LISTEN before packet %zu", i);
      break;
    }
    PpduSpec spec;
    spec.power_dbm = draws[i].dbm;
    spec.data_symbols = 2;
    spec.channel.taps = 4;
    spec.channel.spread_ns = 40;
    spec.channel.tap_spacing_ns = 25;
    spec.channel.cfo_hz = draws[i].cfo_khz * 1e3;
    auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, env.now() + us(1) + env.gen.pick(0, 319)));
    const size_t strobes = env.strobes.size();
    PacketResult result = receive(env, ppdu, us(8));
    int64_t step1 = -1, step2 = -1;
    std::string writes;
    for (size_t k = strobes; k < env.strobes.size(); k++) {
      const Strobe &strobe = env.strobes[k];
      if (strobe.chain != 0 || strobe.cycle < ppdu->start || (result.rx && strobe.cycle > result.rx->t0)) continue;
      writes += std::to_string(strobe.cycle - ppdu->start) + ":" + std::to_string(strobe.index) + "/" +
                std::to_string(strobe.lna) + " ";
      if (strobe.index == step1_index && strobe.lna == step1_lna && step1 < 0) step1 = strobe.cycle - ppdu->start;
      if (strobe.index == step2_index && strobe.lna == step2_lna && step2 < 0) step2 = strobe.cycle - ppdu->start;
    }
    const double worst = result.rx ? post_lock_rms(env, result) : 99;
    // step 2 after the DC acquisition of the step-1 settle has loaded
    const bool late = step1 >= 0 && step2 > step1 + settle + 1 + 256;
    late_step2 += late;
    char line[240];
    std::snprintf(line, sizeof line, "packet %zu at %.2f dBm, CFO %.0f kHz: lock %.2f us, chain 0 writes (p + cycles: index/LNA) %s, post-lock RMS error %.2f dB%s",
                  i, draws[i].dbm, draws[i].cfo_khz, result.lock_us, writes.c_str(), worst, late ? ", late step 2" : "");
    note("%s", line);
    if (!result.rx) {
      env.check.error("%s: not locked", line);
      continue;
    }
    rms.add(worst);
    if (worst > RMS_LIMIT_DB) {
      outside++;
      env.check.error("%s: post-lock RMS outside 1.5 dB of TA", line);
    }
  }
  if (rms.size()) std::printf("post-lock ADC RMS error, worst chain: %zu packets, max %.2f dB, late step 2 in %d\n",
                              rms.size(), rms.max(), late_step2);
  figure("step2_post_lock_rms_outside_1.5dB_packets", outside, "<=", 0, "");
  if (!late_step2) env.check.error("no packet took a late coarse step 2");
  return fail_if_errors(env);
}

TestRegistrar r1("recv-dsss-typed", 30000000, test_dsss_typed);
TestRegistrar r2("recv-enable-close", 3000000, test_enable_close);
TestRegistrar r3("recv-dc-cut-short", 3000000, test_dc_cut_short);
TestRegistrar r4("recv-step2-rms", 3000000, test_step2_rms);
TestRegistrar r5("recv-dsss-chains", 4000000, test_dsss_chains);
TestRegistrar r6("recv-dc-cut-short-steps", 4000000, test_dc_cut_short_steps);
TestRegistrar r7("recv-dc-cut-short-chains", 6000000, test_dc_cut_short_chains);

}  // namespace
