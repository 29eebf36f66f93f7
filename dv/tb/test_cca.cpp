#include <algorithm>
#include <array>
#include <cmath>
#include <string>

#include "directed.h"
#include "tests.h"
#include "test_sweep.h"

using namespace directed;

namespace {

// One level held on the primary (and on the secondary 20 where the width has one).
// `want` is the ED state the step must reach, or -1 when the state must not move.
struct Step {
  double dbm;
  int want;
  const char *name;
};

struct Reaction {
  Stats busy_plus1, idle_minus1, busy_minus40, idle_noise;
  int held_wrong = 0, chatter = 0;
};

int ed_bit(const CcaWord &word, int sub) { return (word.bitmap >> sub) & 1; }

// Steps around the ED threshold and its hysteresis on the primary and the
// secondary 20 at once, with interferers outside the channel throughout.
void react(Env &env, int band, int bw, int primary, bool interferer, Reaction &figures) {
  char what[80];
  std::snprintf(what, sizeof what, "BAND %s BW %d PRIMARY %d", band ? "5" : "2.4", 20 << bw, primary);
  const CcaLimits limits = cca_limits();
  const int64_t window = us(limits.window_us);
  OperatingChannel op;
  op.bw = bw;
  op.primary = primary;
  env.channel = op;
  if (!env.configure([&] { env.write("MODE", directed_mode(bw, band, primary)); })) return;
  wait_quiet(env, 2560 + us(5), us(200));

  const int64_t hold = us(3 * limits.window_us);
  const Step steps[] = {
      {limits.ed + 1, 1, "busy at threshold + 1 dB"},
      {limits.ed - 1, -1, "held busy inside the hysteresis"},
      {limits.ed - limits.hysteresis - 1, 0, "idle at threshold - hysteresis - 1 dB"},
      {limits.ed - 1, -1, "held idle below the threshold"},
      {-40, 1, "busy at -40 dBm"},
      {-300, 0, "idle from -40 dBm to noise"},
  };
  const int count = sizeof steps / sizeof steps[0];
  int64_t at = env.now() + us(2);
  const int64_t first = at;
  Interferer outside;
  outside.kind = Interferer::MODULATED;
  outside.freq_hz = op.outside_center_hz(env.gen.pick(0, 1));
  outside.rate_hz = 5e6;
  outside.power_dbm = -75;
  if (interferer) env.transmit(env.gen.interferer(outside, at - us(1), hold * count + us(4)));
  const int secondary = bw ? primary ^ 1 : -1;
  for (int i = 0; i < count; i++) {
    if (steps[i].dbm > -200) {
      std::vector<double> level(hold / CYCLES_PER_US, steps[i].dbm);
      env.transmit(env.gen.wander(op, primary, level, at + i * hold));
      if (secondary >= 0) env.transmit(env.gen.wander(op, secondary, level, at + i * hold));
    }
  }
  env.run_until([&] { return env.now() >= first + count * hold; }, count * hold + us(4));

  // REACTION OF EACH STEP FROM THE RECORDED TRANSITIONS
  int state = 0;
  for (int i = 0; i < count; i++) {
    const Step &step = steps[i];
    const int64_t from = first + i * hold, to = from + hold;
    const int target = step.want < 0 ? state : step.want;
    for (int sub : {primary, secondary}) {
      if (sub < 0) continue;
      int64_t reached = ed_bit(cca_at(env, from), sub) == target ? from : -1;
      int changes = 0;
      int previous = ed_bit(cca_at(env, from), sub);
      for (const CcaEvent &event : env.mac.cca) {
        if (event.cycle <= from || event.cycle >= to) continue;
        int bit = (event.bitmap >> sub) & 1;
        if (bit == previous) continue;
        changes++;
        previous = bit;
        if (reached < 0 && bit == target) reached = event.cycle;
      }
      const double micro = reached < 0 ? 1e9 : (double)(reached - from) / CYCLES_PER_US;
      if (step.want < 0) {
        if (changes) {
          figures.held_wrong++;
          env.check.error("%s: subchannel %d %s, %d ED changes", what, sub, step.name, changes);
        }
        continue;
      }
      if (changes > 1) {
        figures.chatter++;
        env.check.error("%s: subchannel %d %s, %d ED changes", what, sub, step.name, changes);
      }
      if (micro > limits.window_us)
        env.check.error("%s: subchannel %d %s after %.3f us", what, sub, step.name, micro);
      Stats *stats = i == 0 ? &figures.busy_plus1 : i == 2 ? &figures.idle_minus1 : i == 4 ? &figures.busy_minus40
                                                                                          : &figures.idle_noise;
      stats->add(micro);
      // primary busy and the secondary 20 output follow the same ED state here,
      // unless a false preamble detection holds PD
      const bool pd = (env.status_at(to - 1) >> 12) & 1;
      if (sub == primary && reached >= 0 && !pd && cca_at(env, to - 1).primary != target)
        env.check.error("%s: cca_primary_busy %d at the end of step '%s'", what, cca_at(env, to - 1).primary, step.name);
      if (sub == secondary && reached >= 0 && cca_at(env, to - 1).sec20 != target)
        env.check.error("%s: cca_sec20_busy %d at the end of step '%s'", what, cca_at(env, to - 1).sec20, step.name);
    }
    state = target;
  }
  note("%s: done, %llu errors so far", what, (unsigned long long)env.check.count());
}

std::string test_cca_reaction(Env &env, Args &args) {
  env.rfic.dc_max_lsb = args.number("dc", env.rfic.dc_max_lsb);
  env.rfic.seed_dc(args.seed * 977 + 5);
  bring_up(env);
  Reaction figures;
  for (int band = 0; band < 2; band++)
    for (int bw = 0; bw < 4; bw++)
      for (int primary = 0; primary < (1 << bw); primary++)
        if (!(band == 0 && bw >= 2)) react(env, band, bw, primary, args.number("interferer", 1) != 0, figures);

  const double window = cca_limits().window_us;
  std::printf("ED reaction over every width and primary, microseconds from the step at the ADC:\n");
  std::printf("  %-40s %6s %8s %8s\n", "step", "steps", "median", "max");
  struct Row { const char *name; const Stats *stats; } rows[] = {
      {"busy, noise to threshold + 1 dB", &figures.busy_plus1},
      {"idle, threshold - 1 to - hysteresis - 1 dB", &figures.idle_minus1},
      {"busy, to -40 dBm", &figures.busy_minus40},
      {"idle, -40 dBm to noise", &figures.idle_noise}};
  bool ok = true;
  for (const Row &row : rows)
    std::printf("  %-40s %6zu %8.3f %8.3f\n", row.name, row.stats->size(), row.stats->quantile(0.5), row.stats->max());
  ok &= figure("cca_busy_threshold+1dB_max_us", figures.busy_plus1.max(), "<=", window, "us");
  ok &= figure("cca_idle_hysteresis-1dB_max_us", figures.idle_minus1.max(), "<=", window, "us");
  ok &= figure("cca_busy_-40dBm_max_us", figures.busy_minus40.max(), "<=", window, "us");
  ok &= figure("cca_idle_to_noise_max_us", figures.idle_noise.max(), "<=", window, "us");
  ok &= figure("cca_changes_inside_hysteresis", figures.held_wrong, "==", 0, "");
  ok &= figure("cca_chatter_after_a_step", figures.chatter, "==", 0, "");
  if (!ok && !env.check.count()) env.check.error("CCA reaction figures missed");
  return fail_if_errors(env);
}

// ED RELEASE AT THE END OF A RECEPTION
// The reception ends with rx_end and a gain write in INIT, which is what the
// wandering-power steps above never see.
std::string test_cca_release(Env &env, Args &args) {
  env.rfic.dc_max_lsb = args.number("dc", env.rfic.dc_max_lsb);
  env.rfic.seed_dc(args.seed * 977 + 7);
  bring_up(env);
  const CcaLimits limits = cca_limits();
  Stats release;
  int unlocked = 0;
  for (int band = 0; band < 2; band++)
    for (int bw = 0; bw < 4; bw++)
      for (int primary = 0; primary < (1 << bw); primary++) {
        if (band == 0 && bw >= 2) continue;
        OperatingChannel op;
        op.bw = bw;
        op.primary = primary;
        env.channel = op;
        if (!env.configure([&] { env.write("MODE", directed_mode(bw, band, primary)); })) continue;
        wait_quiet(env, 2560 + us(5), us(200));
        PpduSpec spec;
        spec.bw = bw;
        spec.data_symbols = 2;
        spec.sub_dbm.assign(1 << bw, env.gen.uniform(-55, -45));
        auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, op, env.now() + us(1)));
        PacketResult result = receive(env, ppdu, us(2 * limits.window_us));
        if (!result.rx || result.reason != 0) {
          unlocked++;
          env.check.error("BAND %d BW %d PRIMARY %d: packet at %.1f dBm lock %d rx_end reason %d", band, 20 << bw,
                          primary, spec.sub_dbm[0], result.rx != nullptr, result.reason);
          continue;
        }
        int64_t idle = -1;
        for (const CcaEvent &event : env.mac.cca)
          if (event.cycle >= ppdu->end && event.bitmap == 0 && !event.primary && !event.sec20 && !event.sec40 &&
              !event.sec80) {
            idle = event.cycle;
            break;
          }
        double micro = idle < 0 ? 1e9 : (double)(idle - ppdu->end) / CYCLES_PER_US;
        release.add(micro);
        note("BAND %s BW %d PRIMARY %d: %.1f dBm per subchannel, every CCA output idle %.3f us after the end",
             band ? "5" : "2.4", 20 << bw, primary, spec.sub_dbm[0], micro);
      }
  std::printf("CCA release after a reception: %zu packets, median %.3f us, max %.3f us\n", release.size(),
              release.quantile(0.5), release.max());
  if (!figure("cca_release_after_rx_end_max_us", release.max(), "<=", limits.window_us, "us"))
    env.check.error("CCA release after a reception beyond one long window");
  return fail_if_errors(env);
}

// IDLE MEDIUM THROUGH LONG SETTLES
// RFIC.SETTLE at 1023 and a legacy PPDU whose L-SIG fails or whose lock comes past the deadline,
// so IGNORE ends at loss and INIT writes coarse step 0 on every chain with nothing on the air.
// That settle outlasts the ED ring. Once CCA has gone idle after the PPDU, the write must not turn
// it busy again.
std::string test_cca_settle_idle(Env &env, Args &args) {
  const int settle = (int)args.number("settle", 1023);
  const int rounds = (int)args.number("rounds", 6);
  const double dbm = args.number("dbm", -50.0);
  env.rfic.settle_cycles = settle;
  bring_up(env, [&] { env.write("RFIC", (uint32_t)settle); });
  int busy_cycles = 0, emptied_rounds = 0;
  for (int round = 0; round < rounds; round++) {
    wait_quiet(env, us(5), us(200));
    auto ppdu = legacy(env, dbm, env.now() + us(2), 20);
    ppdu->reports[0].ok = false;
    const size_t from = env.trace.size();
    env.transmit(ppdu);
    uint64_t strobes = env.rfic.strobes(0);
    std::array<uint64_t, 4> chain_strobes{};
    int64_t idle_at = -1, write_at = -1, busy_at = -1;
    int writes = 0, round_busy = 0, chains_written = 0;
    env.run_until([&] {
      const bool busy = env.dut->cca_primary_busy || env.dut->cca_ed_bitmap;
      if (env.now() >= ppdu->end && idle_at < 0 && !busy) {
        idle_at = env.now();
        for (int c = 0; c < 4; c++) chain_strobes[c] = env.rfic.strobes(c);
      }
      if (env.rfic.strobes(0) != strobes) {
        strobes = env.rfic.strobes(0);
        if (idle_at >= 0) {
          writes++;
          if (write_at < 0) write_at = env.now();
        }
      }
      if (idle_at >= 0 && busy) {
        round_busy++;
        if (busy_at < 0) busy_at = env.now();
      }
      return env.now() >= ppdu->end + us(60);
    }, ppdu->end + us(60) - env.now() + 1);
    if (idle_at >= 0)
      for (int c = 0; c < 4; c++) chains_written += env.rfic.strobes(c) != chain_strobes[c];
    int ignores = 0, last_state = -1;
    for (size_t i = from; i < env.trace.size(); i++) {
      const int state = (int)(env.trace[i].value & 15);
      ignores += state == ST_IGNORE && last_state != ST_IGNORE;
      last_state = state;
    }
    auto after_end = [&](int64_t cycle) { return cycle < 0 ? -1.0 : (cycle - ppdu->end) / 320.0; };
    note("round %d: IGNORE entered %d times, CCA idle %.2f us after the end, %d gain writes after that (first at "
         "%.2f us) on %d chains, then busy on %d cycles (first at %.2f us)", round, ignores, after_end(idle_at), writes,
         after_end(write_at), chains_written, round_busy, after_end(busy_at));
    if (chains_written == 4) emptied_rounds++;
    if (ignores == 0) env.check.error("round %d: the packet led to no IGNORE", round);
    if (idle_at < 0) env.check.error("round %d: CCA never went idle after the packet", round);
    busy_cycles += round_busy;
  }
  note("SETTLE %d, %.0f dBm: CCA busy again on %d cycles over %d rounds, %d rounds with every chain written on the "
       "idle medium", settle, dbm, busy_cycles, rounds, emptied_rounds);
  if (emptied_rounds == 0) env.check.error("no round wrote every chain on the idle medium, so no window was emptied");
  if (busy_cycles) env.check.error("CCA busy on %d cycles of an idle medium", busy_cycles);
  return fail_if_errors(env);
}

// SIGNAL ARRIVING IN THE INIT SETTLE
// As above, and at the INIT write on the idle medium a modulated interferer starts `offset` into
// the settle, a later offset each round. The held window cannot see it, so the ED bit of the
// primary must be set no later than SETTLE + 326 cycles after the strobe, and stay set from then,
// or from one long window after the interferer start if that is later, to its end. The strong
// level saturates at step 0 and is taken by a coarse step after the settle, the weak one by the
// first block counted after it.
std::string test_cca_settle_arrival(Env &env, Args &args) {
  const int settle = (int)args.number("settle", 1023);
  const double levels[] = {args.number("dbm", -55.0), args.number("weak", -59.0)};
  const double offsets[] = {0.0, 0.8, 1.6, 2.4, 3.1};
  env.rfic.settle_cycles = settle;
  bring_up(env, [&] { env.write("RFIC", (uint32_t)settle); });
  int arrivals = 0;
  double worst_after_bound = -1e9, worst_reaction = 0;
  for (int round = 0; round < 10; round++) {
    const double dbm = levels[round / 5];
    const double offset = offsets[round % 5];
    wait_quiet(env, us(5), us(200));
    auto ppdu = legacy(env, -50.0, env.now() + us(2), 20);
    ppdu->reports[0].ok = false;
    env.transmit(ppdu);
    uint64_t strobes = env.rfic.strobes(0);
    bool idle = false;
    int64_t write_at = -1;
    env.run_until([&] {
      const bool busy = env.dut->cca_primary_busy || env.dut->cca_ed_bitmap;
      if (env.now() >= ppdu->end && !busy) idle = true;
      if (env.rfic.strobes(0) != strobes) {
        strobes = env.rfic.strobes(0);
        if (idle) write_at = env.now();
      }
      return write_at >= 0 || env.now() >= ppdu->end + us(20);
    }, ppdu->end + us(20) - env.now() + 1);
    if (write_at < 0) {
      env.check.error("offset %.1f us: no INIT write on the idle medium within 20 us of the PPDU", offset);
      continue;
    }

    Interferer spec;
    spec.kind = Interferer::MODULATED;
    spec.freq_hz = 0;
    spec.rate_hz = 10e6;
    spec.power_dbm = dbm;
    const int64_t start = write_at + us(offset);
    const int64_t length = us(30);
    env.transmit(env.gen.interferer(spec, start, length));
    const int64_t bound = write_at + settle + 326;
    const int64_t window = us(cca_limits().window_us);
    int64_t busy_at = -1, idle_cycles = 0, late_idle = 0, dip_at = -1;
    double dip_dbm = 0;
    int writes = 0;
    env.run_until([&] {
      const bool ed = env.dut->cca_ed_bitmap & 1;
      if (env.rfic.strobes(0) != strobes) {
        strobes = env.rfic.strobes(0);
        writes++;
      }
      if (env.now() >= start && busy_at < 0 && ed) busy_at = env.now();
      if (busy_at >= 0 && !ed) {
        idle_cycles++;
        if (dip_at < 0 && env.scoreboard) {
          dip_at = env.now();
          dip_dbm = env.scoreboard->model().long_power().ed_dbm[0] / 4.0;
        }
      }
      late_idle += env.now() >= std::max(start + window, bound) && !ed;
      return env.now() >= start + length;
    }, start + length - env.now() + 1);
    arrivals++;
    const double reaction = busy_at < 0 ? 1e9 : (busy_at - start) / 320.0;
    const double past = busy_at < 0 ? 1e9 : (busy_at - bound) / 320.0;
    note("interferer %.1f dBm from %.1f us after the INIT strobe: ED busy %.2f us after its start, %.2f us after the "
         "strobe (bound %.2f us), %d gain writes after the strobe, then idle on %lld cycles",
         dbm, offset, reaction, busy_at < 0 ? 1e9 : (busy_at - write_at) / 320.0, (bound - write_at) / 320.0, writes,
         (long long)idle_cycles);
    if (dip_at >= 0)
      note("  first idle cycle %.2f us after the interferer start, model ED_DBM of subchannel 0 there %.2f dBm",
           (dip_at - start) / 320.0, dip_dbm);
    worst_after_bound = std::max(worst_after_bound, past);
    worst_reaction = std::max(worst_reaction, reaction);
    if (busy_at < 0 || busy_at > bound)
      env.check.error("%.1f dBm, offset %.1f us: ED busy %.2f us past the bound of SETTLE + 326 cycles after the "
                      "INIT strobe", dbm, offset, past);
    if (late_idle)
      env.check.error("%.1f dBm, offset %.1f us: ED idle on %lld cycles after the bound and one long window",
                      dbm, offset, (long long)late_idle);
  }
  std::printf("interferer in the INIT settle: %d arrivals, ED busy at most %.2f us after the start, %.2f us from the "
              "bound\n", arrivals, worst_reaction, worst_after_bound);
  if (arrivals == 0) env.check.error("no interferer was sent in an INIT settle");
  return fail_if_errors(env);
}

TestRegistrar c1("cca-reaction", 20000000, test_cca_reaction);
TestRegistrar c2("cca-release", 4000000, test_cca_release);
TestRegistrar c3("cca-settle-idle", 4000000, test_cca_settle_idle);
TestRegistrar c4("cca-settle-arrival", 4000000, test_cca_settle_arrival);

}  // namespace
