#include <cmath>

#include "directed.h"
#include "tests.h"

namespace {

using namespace directed;

bool switch_mode(Env &env, uint32_t mode, const char *what) {
  if (!env.configure([&] { env.write("MODE", mode); })) {
    env.check.error("%s: configuration not swapped in", what);
    return false;
  }
  if (!wait_quiet(env, 2560 + us(5), us(200))) {
    env.check.error("%s: machine not in LISTEN after the swap", what);
    return false;
  }
  return true;
}

// One legacy packet under every non-empty chain mask
std::string test_cover_masks(Env &env, Args &) {
  bring_up(env);
  for (int mask = 1; mask < 16; mask++) {
    char what[48];
    std::snprintf(what, sizeof what, "CHAIN_MASK 0x%X", mask);
    if (!switch_mode(env, directed_mode(0, 1, 0, 0, mask), what)) continue;
    size_t strobes = env.strobes.size();
    PacketResult result = receive(env, legacy(env, -66, env.now() + us(2), 2, false), us(8));
    if (!result.rx) {
      env.check.error("%s: no lock", what);
      continue;
    }
    if (!result.rx_start || result.reason != 0)
      env.check.error("%s: rx_start %d, rx_end reason %d", what, result.rx_start, result.reason);
    for (size_t i = strobes; i < env.strobes.size(); i++)
      if (!((mask >> env.strobes[i].chain) & 1)) {
        env.check.error("%s: gain strobe on inactive chain %d", what, env.strobes[i].chain);
        break;
      }
    note("%s: lock %.2f us", what, result.lock_us);
  }
  return fail_if_errors(env);
}

// Expected CCA outputs for power on subchannel k alone (primary 0)
struct CcaView {
  int bitmap, sec20, sec40, sec80;
};

CcaView cca_now(const Env &env) {
  return {(int)env.dut->cca_ed_bitmap, (int)env.dut->cca_sec20_busy, (int)env.dut->cca_sec40_busy,
          (int)env.dut->cca_sec80_busy};
}

CcaView cca_expected(int bw, int k, bool on) {
  CcaView view{0, 0, 0, 0};
  if (!on) return view;
  view.bitmap = 1 << k;
  view.sec20 = bw >= 1 && k == 1;
  view.sec40 = bw >= 2 && (k == 2 || k == 3);
  view.sec80 = bw >= 3 && k >= 4;
  return view;
}

bool same(const CcaView &a, const CcaView &b) {
  return a.bitmap == b.bitmap && a.sec20 == b.sec20 && a.sec40 == b.sec40 && a.sec80 == b.sec80;
}

// -50 dBm on one subchannel at a time, every width: ED and the secondaries
// follow within one long window on and off
std::string test_cover_cca(Env &env, Args &) {
  bring_up(env);
  const int64_t window = us(4);
  for (int bw = 0; bw < 4; bw++) {
    char what[64];
    std::snprintf(what, sizeof what, "BW %d MHz", 20 << bw);
    env.channel.bw = bw;
    env.channel.primary = 0;
    if (!switch_mode(env, directed_mode(bw, 1, 0), what)) continue;
    for (int k = 0; k < (1 << bw); k++) {
      wait_quiet(env, us(6), us(200));
      int64_t at = env.now() + us(2);
      const int64_t length = us(14);
      env.transmit(env.gen.wander(env.channel, k, std::vector<double>(14, -50.0), at));
      for (int phase = 0; phase < 2; phase++) {
        int64_t edge = phase == 0 ? at : at + length;
        CcaView want = cca_expected(bw, k, phase == 0);
        env.run_until([&] { return env.now() >= edge; }, edge - env.now() + 1);
        int64_t seen = -1;
        env.run_until([&] {
          if (same(cca_now(env), want)) seen = env.now();
          return seen >= 0;
        }, window + 1);
        if (seen < 0) {
          CcaView got = cca_now(env);
          env.check.error("%s subchannel %d %s: bitmap 0x%02x s20 %d s40 %d s80 %d after one window, expected 0x%02x %d %d %d",
                          what, k, phase ? "off" : "on", got.bitmap, got.sec20, got.sec40, got.sec80, want.bitmap,
                          want.sec20, want.sec40, want.sec80);
        } else {
          note("%s subchannel %d %s: CCA followed after %.2f us", what, k, phase ? "off" : "on",
               (seen - edge) / 320.0);
        }
        if (phase == 0) {
          // held for the rest of the burst
          bool held = true;
          env.run_until([&] {
            held &= same(cca_now(env), want);
            return !held || env.now() >= at + length;
          }, at + length - env.now() + 1);
          if (!held) env.check.error("%s subchannel %d: CCA left the busy pattern during the burst", what, k);
        }
      }
    }
  }
  return fail_if_errors(env);
}

std::shared_ptr<Ppdu> packet(Env &env, int format, double dbm, int64_t start) {
  PpduSpec spec;
  spec.format = format;
  spec.power_dbm = dbm;
  spec.data_symbols = 4;
  return std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, start));
}

// Every OFDM format at 20 MHz: one rx_start, a normal rx_end and its own counter
std::string test_cover_formats(Env &env, Args &) {
  struct Case {
    int format, counter;
  } cases[] = {{FMT_LEGACY, CNT_LEGACY}, {FMT_HT_MF, CNT_HT},     {FMT_HT_GF, CNT_HT},    {FMT_VHT, CNT_VHT},
               {FMT_HE_SU, CNT_HE},      {FMT_HE_ER_SU, CNT_HE}, {FMT_HE_MU, CNT_HE}};
  bring_up(env, [&] { env.write("MODE", directed_mode(0, 1, 0)); });
  for (const Case &c : cases) {
    const char *what = format_name(c.format);
    wait_quiet(env, us(6), us(200));
    uint32_t before[NUM_COUNTERS];
    env.counters(before);
    PacketResult result = receive(env, packet(env, c.format, -64, env.now() + us(2)), us(10));
    uint32_t after[NUM_COUNTERS];
    env.counters(after);
    if (!result.rx) {
      env.check.error("%s: no lock", what);
      continue;
    }
    if (!result.rx_start || result.reason != 0)
      env.check.error("%s: rx_start %d, rx_end reason %d", what, result.rx_start, result.reason);
    if (after[c.counter] != before[c.counter] + 1)
      env.check.error("%s: %s counted %u times", what, counter_name(c.counter), after[c.counter] - before[c.counter]);
    if (after[CNT_RX_START] != before[CNT_RX_START] + 1)
      env.check.error("%s: RX_START counted %u times", what, after[CNT_RX_START] - before[CNT_RX_START]);
    note("%s: lock %.2f us", what, result.lock_us);
  }
  return fail_if_errors(env);
}

// adc_valid held low on one chain at a time: only that chain's ADC_INVALID counts
std::string test_cover_invalid(Env &env, Args &) {
  bring_up(env);
  const int cycles = 200;
  for (int chain = 0; chain < 4; chain++) {
    uint32_t before[NUM_COUNTERS];
    env.counters(before);
    env.adc_force_invalid = (uint8_t)(1u << chain);
    env.run(cycles);
    env.adc_force_invalid = 0;
    env.run(8);
    uint32_t after[NUM_COUNTERS];
    env.counters(after);
    for (int c = 0; c < 4; c++) {
      uint32_t delta = after[CNT_INVALID0 + c] - before[CNT_INVALID0 + c];
      if (c == chain && delta != (uint32_t)cycles)
        env.check.error("chain %d held invalid for %d cycles: ADC_INVALID%d counted %u", chain, cycles, c, delta);
      if (c != chain && delta != 0) env.check.error("chain %d held invalid: ADC_INVALID%d counted %u", chain, c, delta);
    }
  }
  return fail_if_errors(env);
}

// A watchdog shorter than the lock phase, from FINE and from COARSE
std::string test_cover_watchdog(Env &env, Args &) {
  bring_up(env, [&] {
    env.write("MODE", directed_mode(0, 1, 0));
    env.write_field("WATCHDOG", "WDOG", 200);
  });
  const double levels[2] = {-66, -30};
  for (double dbm : levels) {
    wait_quiet(env, us(6), us(200));
    uint32_t before[NUM_COUNTERS];
    env.counters(before);
    bool ignored = false;
    auto ppdu = packet(env, FMT_LEGACY, dbm, env.now() + us(2));
    env.on_cycle = [&](Env &e) { ignored |= e.state() == ST_IGNORE; };
    PacketResult result = receive(env, ppdu, us(10));
    env.on_cycle = nullptr;
    uint32_t after[NUM_COUNTERS];
    env.counters(after);
    if (after[CNT_WATCHDOG] == before[CNT_WATCHDOG])
      env.check.error("%.0f dBm with WDOG = 200: WATCHDOG not counted", dbm);
    if (result.rx_start) env.check.error("%.0f dBm with WDOG = 200: rx_start although the watchdog expired", dbm);
    if (!ignored) env.check.error("%.0f dBm with WDOG = 200: IGNORE not seen", dbm);
  }
  return fail_if_errors(env);
}

TestRegistrar c1("cover-masks", 4000000, test_cover_masks);
TestRegistrar c2("cover-cca", 8000000, test_cover_cca);
TestRegistrar c3("cover-formats", 4000000, test_cover_formats);
TestRegistrar c4("cover-invalid", 1000000, test_cover_invalid);
TestRegistrar c5("cover-watchdog", 2000000, test_cover_watchdog);

}  // namespace
