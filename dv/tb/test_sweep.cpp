#include <algorithm>
#include <cmath>
#include <set>

#include "directed.h"
#include "tests.h"
#include "test_sweep.h"

using namespace directed;

// CCA THRESHOLDS FROM THE RESET VALUES
CcaLimits cca_limits() {
  CcaLimits limits;
  const uint32_t ed = reg("CCA_ED").reset_value(), sec = reg("CCA_SEC").reset_value();
  limits.ed = db_field("CCA_ED", "ED_THRESH", ed);
  limits.hysteresis = field_value("CCA_ED", "HYST", ed) / 4.0;
  limits.s20 = db_field("CCA_SEC", "S20_THRESH", sec);
  limits.s40 = db_field("CCA_SEC", "S40_THRESH", sec);
  limits.s80 = db_field("CCA_SEC80", "S80_THRESH", reg("CCA_SEC80").reset_value());
  limits.window_us = field_value("WINDOW", "LONG_WIN", reg("WINDOW").reset_value()) * 0.1;
  return limits;
}

double power_sum_dbm(const std::vector<double> &dbm, int first, int count) {
  double mw = 0.0;
  for (int k = first; k < first + count; k++) mw += dbm_to_mw(dbm[k]);
  return 10.0 * std::log10(mw);
}

// The word the CCA outputs settle to with a steady power in every subchannel.
// Returns false when a decision lies closer than `margin` dB to its threshold.
bool expected_cca(const OperatingChannel &op, const std::vector<double> &sub_dbm, const CcaLimits &limits,
                  double margin, CcaWord &word) {
  const int subs = 1 << op.bw;
  bool clear = true;
  auto decide = [&](double dbm, double threshold) {
    if (std::fabs(dbm - threshold) < margin) clear = false;
    return dbm >= threshold ? 1 : 0;
  };
  word = CcaWord();
  for (int k = 0; k < subs; k++) word.bitmap |= decide(sub_dbm[k], limits.ed) << k;
  word.primary = (word.bitmap >> op.primary) & 1;
  if (op.bw >= 1) word.sec20 = decide(sub_dbm[op.primary ^ 1], limits.s20);
  if (op.bw >= 2) word.sec40 = decide(power_sum_dbm(sub_dbm, (op.primary ^ 2) & ~1, 2), limits.s40);
  if (op.bw >= 3) word.sec80 = decide(power_sum_dbm(sub_dbm, (op.primary ^ 4) & ~3, 4), limits.s80);
  return clear;
}

CcaWord cca_at(const Env &env, int64_t cycle) {
  CcaWord word;
  word.primary = 1;
  for (const CcaEvent &event : env.mac.cca) {
    if (event.cycle > cycle) break;
    word = {event.primary, event.bitmap, event.sec20, event.sec40, event.sec80};
  }
  return word;
}

std::string cca_text(const CcaWord &word) {
  char text[80];
  std::snprintf(text, sizeof text, "primary %d bitmap 0x%02x sec20 %d sec40 %d sec80 %d", word.primary, word.bitmap,
                word.sec20, word.sec40, word.sec80);
  return text;
}

// The CCA word is `want` in every cycle of [from, to).
bool expect_cca(Env &env, int64_t from, int64_t to, const CcaWord &want, const char *what) {
  CcaWord seen = cca_at(env, from);
  int64_t bad = seen == want ? -1 : from;
  if (bad < 0)
    for (const CcaEvent &event : env.mac.cca) {
      if (event.cycle <= from) continue;
      if (event.cycle >= to) break;
      seen = {event.primary, event.bitmap, event.sec20, event.sec40, event.sec80};
      if (!(seen == want)) {
        bad = event.cycle;
        break;
      }
    }
  if (bad < 0) return true;
  int64_t good = -1;
  for (const CcaEvent &event : env.mac.cca)
    if (event.cycle > bad && CcaWord{event.primary, event.bitmap, event.sec20, event.sec40, event.sec80} == want) {
      good = event.cycle;
      break;
    }
  env.check.error("%s: CCA %s at cycle %lld (%.2f us into the check), expected %s, reached %s", what,
                  cca_text(seen).c_str(), (long long)bad, (double)(bad - from) / CYCLES_PER_US, cca_text(want).c_str(),
                  good < 0 ? "never" : (std::to_string((good - from) / (double)CYCLES_PER_US).substr(0, 6) + " us in").c_str());
  return false;
}

namespace {

// no ED bit and no secondary busy in [from, to), primary busy left free
void expect_ed_clear(Env &env, int64_t from, int64_t to, const char *what) {
  for (const CcaEvent &event : env.mac.cca) {
    if (event.cycle < from || event.cycle >= to) continue;
    if (event.bitmap || event.sec20 || event.sec40 || event.sec80) {
      env.check.error("%s: ED bitmap 0x%02x sec20 %d sec40 %d sec80 %d at cycle %lld", what, event.bitmap, event.sec20,
                      event.sec40, event.sec80, (long long)event.cycle);
      return;
    }
  }
}

struct Combination {
  int mask, band, bw, primary;
};

bool allowed(const Combination &c) { return (c.mask & 0xF) && !(c.band == 0 && c.bw >= 2) && c.primary < (1 << c.bw); }

// 15 masks x (3 in 2.4 GHz + 15 in 5 GHz), masks innermost so every shard sees every mask
std::vector<Combination> every_combination() {
  std::vector<Combination> list;
  for (int band = 0; band < 2; band++)
    for (int bw = 0; bw < 4; bw++)
      for (int primary = 0; primary < 8; primary++)
        for (int mask = 1; mask < 16; mask++) {
          Combination c{mask, band, bw, primary};
          if (allowed(c)) list.push_back(c);
        }
  return list;
}

struct SweepOptions {
  bool relock = false;        // HT-MF or VHT/HE-SU instead of a non-HT duplicate
  int64_t noise_cycles = 0;   // noise checked after the refill
  bool interferer = false;    // CW and modulated interferers outside the channel throughout
};

// IGNORE ends by e + LOSS_HOLD + 16 x SHORT_WIN + 223 for a last signal sample
// in cycle e (interface specification, Ignored packets)
int64_t ignore_bound() {
  const int hold = (int)field_value("LOSS", "LOSS_HOLD", reg("LOSS").reset_value());
  const int window = (int)field_value("WINDOW", "SHORT_WIN", reg("WINDOW").reset_value());
  return hold + 16 * window + 223;
}

// Powers of the full-width packet: the primary always above the ED threshold,
// each other subchannel above or below it, and no neighbour more than 6 dB
// over the primary so that detection is never blocked.
std::vector<double> draw_sub_powers(Env &env, const OperatingChannel &op, const CcaLimits &limits, CcaWord &word) {
  const int subs = 1 << op.bw;
  std::vector<double> dbm(subs);
  for (int attempt = 0; attempt < 1000; attempt++) {
    double primary = env.gen.uniform(limits.ed + 4, -45);
    for (int k = 0; k < subs; k++) {
      if (k == op.primary) dbm[k] = primary;
      else if (env.gen.pick(0, 1)) dbm[k] = env.gen.uniform(limits.ed + 3, primary + 6);
      else dbm[k] = env.gen.uniform(-80, limits.ed - 3);
    }
    if (expected_cca(op, dbm, limits, 2.0, word)) return dbm;
  }
  env.check.error("no subchannel powers with a 2 dB margin to every CCA threshold");
  return dbm;
}

// Commit and read STATUS back to back until SWAPPED, so that the swap cycle is
// known to within one read: after `before` and no later than `at`.
struct SwapTime {
  int64_t before = -1, at = -1;
};

bool commit_timed(Env &env, uint32_t mode, SwapTime &swap, const char *what) {
  env.write("STATUS", 0x6);
  env.write("MODE", mode);
  env.commit();
  swap.before = env.now() - 1;
  const int64_t deadline = env.now() + us(400);
  while (env.now() < deadline) {
    uint32_t status = env.read("STATUS");
    if (status & 2u) {
      env.check.error("%s: commit refused, STATUS 0x%x", what, status);
      return false;
    }
    if (status & 4u) {
      swap.at = env.now() - 1;
      env.write("STATUS", 0x4);
      return true;
    }
    swap.before = env.now() - 1;
  }
  env.check.error("%s: no swap within 400 us of the commit", what);
  return false;
}

void keep_history(Env &env, bool on) {
  for (auto &stream : env.demod.streams) {
    stream.keep = on;
    stream.history.clear();
  }
}

// lanes of inactive chains read zero on every stream during the reception
void check_lanes(Env &env, const std::vector<size_t> &marks, int mask, const char *what) {
  for (int s = 0; s < 5; s++) {
    StreamMonitor &stream = env.demod.streams[s];
    if (marks[s] >= stream.receptions.size()) continue;
    const StreamReception &rx = stream.receptions[marks[s]];
    int64_t beats = 0, live[4] = {};
    for (const Beat &beat : stream.history) {
      int64_t ts = env.abs_of_ts(beat.ts);
      if (ts < rx.start_ts || ts > rx.last_ts) continue;
      beats++;
      for (int c = 0; c < 4; c++) live[c] += beat.lane[c] != 0;
    }
    for (int c = 0; c < 4; c++) {
      bool on = (mask >> c) & 1;
      if (!on && live[c])
        env.check.error("%s: %s lane %d non-zero on %lld beats with the chain inactive", what, stream.name.c_str(), c,
                        (long long)live[c]);
      if (on && s == 0 && live[c] < beats / 2) env.check.error("%s: p20 lane %d zero on most beats", what, c);
    }
  }
}

int packet_format(const Combination &combo, const SweepOptions &options, Env &env) {
  if (!options.relock) return FMT_LEGACY;
  if (combo.band == 0) return combo.bw ? FMT_HT_MF : FMT_LEGACY;
  return env.gen.pick(0, 1) ? FMT_VHT : FMT_HE_SU;
}

// The measurement legs reject a whole-subchannel neighbour by only about 22 dB
// (known issue), so the interferers stay at -88 to -83 dBm, where their leakage
// onto an in-channel leg is 10 dB or more under the 20 MHz noise floor.
std::vector<Waveform> outside_interferers(Env &env, const OperatingChannel &op, int64_t start, int64_t cycles) {
  std::vector<Waveform> waves;
  Interferer tone;
  tone.kind = Interferer::CW;
  tone.freq_hz = op.outside_center_hz(0) + env.gen.uniform(-5e6, 5e6);
  tone.power_dbm = env.gen.uniform(-88, -83);
  waves.push_back(env.gen.interferer(tone, start, cycles));
  Interferer modulated;
  modulated.kind = Interferer::MODULATED;
  modulated.freq_hz = op.outside_center_hz(1);
  modulated.rate_hz = 10e6;
  modulated.power_dbm = env.gen.uniform(-88, -83);
  waves.push_back(env.gen.interferer(modulated, start, cycles));
  note("interferers: CW at %.2f MHz %.1f dBm, modulated %.0f Msym/s at %.2f MHz %.1f dBm", tone.freq_hz / 1e6,
       tone.power_dbm, modulated.rate_hz / 1e6, modulated.freq_hz / 1e6, modulated.power_dbm);
  return waves;
}

struct NoiseTally {
  int64_t noise_cycles = 0;
  int triggers = 0, noise_locks = 0;
};

bool run_combination(Env &env, const Combination &combo, const SweepOptions &options, NoiseTally &tally) {
  char what[96];
  std::snprintf(what, sizeof what, "MASK 0x%X BAND %s BW %d PRIMARY %d", combo.mask, combo.band ? "5" : "2.4",
                20 << combo.bw, combo.primary);
  const uint64_t errors = env.check.count();
  const CcaLimits limits = cca_limits();
  const int64_t window = us(limits.window_us);
  const int64_t flush = field_value("FLUSH", "FLUSH", reg("FLUSH").reset_value());
  // The release after a reception waits out the settle of the INIT gain write
  // (cca-release, a known issue), so this check starts one settle and one block later.
  const int64_t release = field_value("RFIC", "SETTLE", reg("RFIC").reset_value()) + 32;
  OperatingChannel op;
  op.bw = combo.bw;
  op.primary = combo.primary;
  env.channel = op;

  // SWAP AND REFILL
  uint32_t mode = directed_mode(combo.bw, combo.band, combo.primary, 0, combo.mask);
  uint32_t swaps = env.counter(CNT_SWAP);
  SwapTime swap;
  if (!commit_timed(env, mode, swap, what)) return false;
  if (env.counter(CNT_SWAP) != swaps + 1) env.check.error("%s: SWAP counted %u times", what, env.counter(CNT_SWAP) - swaps);
  uint32_t active = env.read(reg("MODE").addr + 0x200);
  if (active != mode) env.check.error("%s: active MODE 0x%08x, written 0x%08x", what, active, mode);
  if (options.interferer)
    for (const Waveform &wave : outside_interferers(env, op, env.now(), us(400))) env.transmit(wave);
  uint32_t detects = env.counter(CNT_DETECT), rises = env.counter(CNT_RISE);
  size_t locks = env.enables.size();
  CcaWord refill;
  refill.primary = 1;
  refill.bitmap = (1 << (1 << combo.bw)) - 1;
  refill.sec20 = combo.bw >= 1;
  refill.sec40 = combo.bw >= 2;
  refill.sec80 = combo.bw >= 3;
  const int64_t settled = swap.at + flush + window + us(2);
  const int64_t noise_end = settled + options.noise_cycles;
  // Detection is off for FLUSH cycles after the swap, so nothing may count there.
  // Later triggers on noise are allowed at the rate of use case 3 and only tallied.
  const int64_t flush_end = swap.before + flush - 12;
  env.run_until([&] { return env.now() >= flush_end; }, flush_end - env.now() + 1);
  uint32_t flush_detects = env.counter(CNT_DETECT) - detects, flush_rises = env.counter(CNT_RISE) - rises;
  if (flush_detects || flush_rises || env.enables.size() != locks)
    env.check.error("%s: DETECT +%u RISE +%u locks +%zu inside the flush after the swap", what, flush_detects,
                    flush_rises, env.enables.size() - locks);
  detects = env.counter(CNT_DETECT);
  rises = env.counter(CNT_RISE);
  locks = env.enables.size();
  const int64_t listened = env.now();
  const size_t polled = env.trace.size();
  env.run_until([&] { return env.now() >= noise_end; }, noise_end - env.now() + 1);
  tally.noise_cycles += env.now() - listened;
  tally.triggers += (env.counter(CNT_DETECT) - detects) + (env.counter(CNT_RISE) - rises);
  // The ring refills in 32-cycle blocks, so the exact release is left to the scoreboard.
  expect_cca(env, swap.at + 4, swap.before + window - 64, refill, (std::string(what) + ", refill").c_str());
  // The stream enable of a lock comes L after it, so a lock late in the noise is found by PD in RX_STATUS.
  bool noise_lock = env.enables.size() != locks;
  for (size_t i = polled; i < env.trace.size(); i++) noise_lock |= (env.trace[i].value >> 12) & 1;
  if (!noise_lock) expect_cca(env, settled, noise_end, CcaWord(), (std::string(what) + ", noise").c_str());
  else tally.noise_locks++;
  if (!wait_quiet(env, us(1), us(100))) {
    env.check.error("%s: machine not in LISTEN after the swap", what);
    return false;
  }

  // FULL-WIDTH PACKET, ONE POWER PER SUBCHANNEL
  CcaWord busy;
  PpduSpec spec;
  spec.format = packet_format(combo, options, env);
  spec.bw = combo.bw;
  spec.data_symbols = 1;
  spec.sub_dbm = draw_sub_powers(env, op, limits, busy);
  spec.channel.cfo_hz = env.gen.uniform(-100e3, 100e3);
  auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, op, env.now() + us(1) + env.gen.pick(0, 15)));
  std::vector<size_t> marks = reception_marks(env);
  size_t strobes = env.strobes.size();
  keep_history(env, true);
  PacketResult result = receive(env, ppdu, window + us(1));
  keep_history(env, false);
  std::string powers;
  for (double dbm : spec.sub_dbm) powers += " " + std::to_string((int)std::lround(dbm));
  if (!result.rx) {
    env.check.error("%s: %s packet at%s dBm not locked", what, format_name(spec.format), powers.c_str());
  } else {
    if (!result.rx_start || result.reason != 0)
      env.check.error("%s: rx_start %d rx_end reason %d", what, result.rx_start, result.reason);
    const StreamMonitor &p20 = env.demod.streams[0];
    if (marks[0] < p20.receptions.size()) {
      const StreamReception &rx = p20.receptions[marks[0]];
      if (rx.start_ts != beat_at_or_after(env, result.rx->t0, 16))
        env.check.error("%s: p20 START at TS %lld, lock at %lld", what, (long long)rx.start_ts, (long long)result.rx->t0);
      if (ppdu->ltf2 >= 0 && rx.relock_ts != beat_at_or_after(env, ppdu->ltf2, 16))
        env.check.error("%s: p20 RELOCK at TS %lld, first LTF sample at %lld", what, (long long)rx.relock_ts,
                        (long long)ppdu->ltf2);
    }
    expect_closed(env, marks, false, ppdu->end, what);
    check_lanes(env, marks, combo.mask, what);
  }
  for (size_t i = strobes; i < env.strobes.size(); i++)
    if (!((combo.mask >> env.strobes[i].chain) & 1)) {
      env.check.error("%s: strobe on inactive chain %d", what, env.strobes[i].chain);
      break;
    }
  // PD holds primary busy from classification to rx_end, and ED decides the rest
  CcaWord during = busy;
  during.primary = 1;
  expect_cca(env, ppdu->start + window, ppdu->end, during, (std::string(what) + ", packet at" + powers).c_str());
  expect_cca(env, ppdu->end + window + release, env.now(), CcaWord(), (std::string(what) + ", after the packet").c_str());
  if (!wait_quiet(env, us(1), us(200))) {
    env.check.error("%s: machine not in LISTEN after the packet", what);
    return false;
  }

  // PACKET ON ONE SECONDARY ONLY, OUTSIDE THE CHANNEL AT 20 MHZ
  const int subs = 1 << combo.bw;
  int sub = subs == 1 ? 1 : (combo.primary + env.gen.pick(1, subs - 1)) % subs;
  PpduSpec side;
  side.bw = 0;
  side.subchannel = sub;
  side.data_symbols = 0;
  side.power_dbm = env.gen.uniform(std::max(limits.s80, limits.ed) + 2, -46);
  side.channel.cfo_hz = env.gen.uniform(-100e3, 100e3);
  auto other = std::make_shared<Ppdu>(env.gen.ofdm(side, op, env.now() + us(1)));
  std::vector<double> lone(std::max(subs, 2), -200.0);
  lone[sub] = side.power_dbm;
  CcaWord expect_side;
  if (subs > 1) expected_cca(op, lone, limits, 0.0, expect_side);
  size_t packets = env.mac.packets.size(), from = env.trace.size();
  locks = env.enables.size();
  env.transmit(other);
  env.run_until([&] { return env.now() >= other->end + window + us(1); }, other->end + window + us(2) - env.now());
  int pd = 0;
  for (size_t i = from; i < env.trace.size(); i++) pd |= (env.trace[i].value >> 12) & 1;
  // Outside the channel at 20 MHz the neighbour block does not apply, and a
  // preamble leaking through the leg's rejection may be found, so only CCA is checked there.
  if (subs > 1 && (env.enables.size() != locks || env.mac.packets.size() != packets || pd))
    env.check.error("%s: packet on subchannel %d alone at %.1f dBm gave %zu locks, %zu rx_start, PD %d", what, sub,
                    side.power_dbm, env.enables.size() - locks, env.mac.packets.size() - packets, pd);
  char label[160];
  std::snprintf(label, sizeof label, "%s, subchannel %d alone at %.1f dBm", what, sub, side.power_dbm);
  if (subs > 1) {
    expect_cca(env, other->start + window, other->end, expect_side, label);
    expect_cca(env, other->end + window + release, env.now(), CcaWord(), label);
  } else {
    expect_ed_clear(env, other->start, env.now(), label);
  }

  return env.check.count() == errors;
}

SweepOptions options_of(const Args &args) {
  SweepOptions options;
  options.relock = args.number("relock", 0) != 0;
  options.noise_cycles = us(args.number("noise_us", 3));
  options.interferer = args.number("interferer", 0) != 0;
  return options;
}

std::string sweep_merge(const std::vector<std::string> &records, Args &) {
  const size_t total = every_combination().size();
  std::set<int> seen;
  int failed = 0, triggers = 0, locks = 0;
  int64_t noise = 0;
  for (const auto &line : records) {
    auto w = split(line);
    if (w.size() == 4 && w[0] == "noise") {
      noise += std::stoll(w[1]);
      triggers += std::stoi(w[2]);
      locks += std::stoi(w[3]);
    }
    if (w.size() < 3 || w[0] != "sweep") continue;
    seen.insert(std::stoi(w[1]));
    failed += w[2] != "ok";
    if (w[2] != "ok") std::printf("MISS combination %s failed\n", w[1].c_str());
  }
  std::printf("%zu of %zu combinations run, %d failed\n", seen.size(), total, failed);
  std::printf("noise after the flush: %lld cycles, %d DETECT or RISE, %d locks (reported only, use case 3 is "
              "measured by top-noise on four chains)\n", (long long)noise, triggers, locks);
  bool ok = figure("sweep_combinations_run", (double)seen.size(), "==", (double)total, "");
  ok &= figure("sweep_combinations_failed", failed, "==", 0, "");
  return ok ? "" : "sweep incomplete or failed, see MISS lines";
}

// --shard and --shards pick every shards-th combination
std::string test_sweep_all(Env &env, Args &args) {
  std::vector<Combination> list = every_combination();
  const SweepOptions options = options_of(args);
  std::vector<std::string> records;
  env.rfic.dc_max_lsb = args.number("dc", env.rfic.dc_max_lsb);
  env.rfic.seed_dc(args.seed * 977 + 1);
  const int only = (int)args.number("only", -1);  // one combination, to reproduce it
  note("%zu valid combinations, shard %d of %d", list.size(), args.shard, args.shards);
  bring_up(env);
  int done = 0;
  NoiseTally tally;
  for (size_t i = 0; i < list.size(); i++) {
    if ((int)(i % args.shards) != args.shard) continue;
    if (only >= 0 && (int)i != only) continue;
    bool ok = run_combination(env, list[i], options, tally);
    // The interferers end with their combination, because a wider channel
    // that follows takes in their slots.
    env.stop_waves(env.now());
    done++;
    record(records, "sweep " + std::to_string(i) + (ok ? " ok" : " fail"));
  }
  record(records, "noise " + std::to_string(tally.noise_cycles) + " " + std::to_string(tally.triggers) + " " +
                      std::to_string(tally.noise_locks));
  note("%d combinations run", done);
  if (!done) return "no combination in this shard";
  std::string reason = fail_if_errors(env);
  if (!reason.empty() || args.shards > 1 || only >= 0) return reason;
  return sweep_merge(records, args);
}

// INTERFERER CARRIED INTO A WIDER CHANNEL
// The modulated interferer of a 2.4 GHz 20 MHz combination, 10 Msym/s just
// below the channel, stays on the air across the swap to 40 MHz with primary
// 0 and mask 0x2, where its upper half falls in the primary. The primary then
// carries a signal above DET_THRESH, which is acquired and ignored, and
// IGNORE must end within the bound after the signal ends. The combination
// then runs as in the sweep.
std::string test_sweep_carry(Env &env, Args &args) {
  const SweepOptions options = options_of(args);
  const char *what = "carried interferer, MASK 0x2 BAND 2.4 BW 40 PRIMARY 0";
  env.rfic.dc_max_lsb = args.number("dc", env.rfic.dc_max_lsb);
  env.rfic.seed_dc(args.seed * 977 + 1);
  bring_up(env);
  NoiseTally tally;
  const Combination narrow{0x9, 0, 0, 0}, wide{0x2, 0, 1, 0};
  if (!run_combination(env, narrow, options, tally)) return fail_if_errors(env, "20 MHz combination failed");
  env.stop_waves(env.now());

  // CARRIED INTERFERER ACROSS THE SWAP
  OperatingChannel before;
  before.bw = 0;
  Interferer modulated;
  modulated.kind = Interferer::MODULATED;
  modulated.freq_hz = before.outside_center_hz(1);
  modulated.rate_hz = 10e6;
  modulated.power_dbm = args.number("carry_dbm", -80);
  const Waveform wave = env.gen.interferer(modulated, env.now(), us(args.number("carry_us", 150)));
  env.transmit(wave);
  const int64_t end = wave.end();
  note("carried interferer: 10 Msym/s at %.2f MHz %.1f dBm, on the air until %.2f us after the commit",
       modulated.freq_hz / 1e6, modulated.power_dbm, (double)(end - env.now()) / CYCLES_PER_US);
  const uint32_t detects = env.counter(CNT_DETECT), rises = env.counter(CNT_RISE);
  SwapTime swap;
  if (!commit_timed(env, directed_mode(wide.bw, wide.band, wide.primary, 0, wide.mask), swap, what))
    return fail_if_errors(env);
  env.channel.bw = wide.bw;
  env.channel.primary = wide.primary;
  env.run_until([&] { return env.now() >= end - 1; }, end - env.now() + 1);
  const uint32_t triggers = (env.counter(CNT_DETECT) - detects) + (env.counter(CNT_RISE) - rises);
  if (!triggers) env.check.error("%s: no DETECT or RISE on the primary while the interferer was on the air", what);
  if (env.state() != ST_IGNORE)
    env.check.error("%s: state %s at the last interferer sample, IGNORE expected", what, state_name(env.state()));

  // RETURN FROM IGNORE WITHIN THE BOUND
  const size_t from = env.trace.size();
  const int64_t limit = end - 1 + ignore_bound();
  env.run_until([&] { return env.state() != ST_IGNORE || env.now() > limit + 64; }, limit + 65 - env.now());
  int64_t last = -1, exit = -1;
  for (size_t i = from; i < env.trace.size(); i++) {
    if ((env.trace[i].value & 15) == ST_IGNORE) last = env.trace[i].cycle;
    else if (exit < 0) exit = env.trace[i].cycle;
  }
  if (exit < 0 || last >= limit)
    env.check.error("%s: IGNORE still held %.2f us after the interferer ended, bound %.2f us", what,
                    (double)(std::max(last, exit) - end) / CYCLES_PER_US, (double)(limit - end) / CYCLES_PER_US);
  else
    note("%s: %u DETECT or RISE, IGNORE left %.2f us after the interferer ended, bound %.2f us", what, triggers,
         (double)(exit - end) / CYCLES_PER_US, (double)(limit - end) / CYCLES_PER_US);
  if (!wait_quiet(env, us(1), us(50))) env.check.error("%s: machine not in LISTEN after the IGNORE", what);

  if (!run_combination(env, wide, options, tally)) env.check.error("%s: the 40 MHz combination failed", what);
  return fail_if_errors(env);
}

TestRegistrar s1("sweep", 40000000, test_sweep_all, sweep_merge);
TestRegistrar s2("dir-sweep-carry", 4000000, test_sweep_carry);

}  // namespace
