#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "tests.h"

namespace directed {
uint32_t directed_mode(int bw, int band, int primary, uint32_t extra = 0, int mask = 0xF);
}  // namespace directed

using namespace directed;

namespace {

const double LOCK_LIMIT_US = 4.8;
const int SETTLE_RESET = 64;

// LOCK WITH LONG SETTLE COUNTS
// One legacy PPDU of the operating width per case, every 20 MHz part at the
// level under test, with RFIC.SETTLE and the RFIC model's settle time equal.
// Each case starts from a swap, so an IGNORE left by the case before cannot
// hold the next one.
std::string test_lock_settle(Env &env, Args &args) {
  const int bw = (int)args.number("bw", 0);
  const int settles[] = {0, SETTLE_RESET, 256, 640, 1023};
  const double levels[] = {-82.0, -50.0, -10.0};
  OperatingChannel op;
  op.bw = bw;
  op.primary = 0;
  bring_up(env);
  env.channel = op;
  int cases = 0, missed = 0;
  for (int settle : settles) {
    for (double dbm : levels) {
      cases++;
      env.rfic.settle_cycles = settle;
      if (!env.configure([&] {
            env.write("MODE", directed_mode(bw, 1, 0));
            env.write("RFIC", (uint32_t)settle);
          }))
        return fail_if_errors(env, "configuration refused");
      if (!wait_quiet(env, 2560 + us(5), us(300))) {
        env.check.error("W=%d SETTLE %d: no quiet LISTEN before the %.0f dBm packet (state %s)", 20 << bw, settle, dbm,
                        state_name(env.state()));
        missed++;
        continue;
      }

      PpduSpec spec;
      spec.bw = bw;
      spec.data_symbols = 1;
      spec.sub_dbm.assign(1 << bw, dbm);
      spec.channel.taps = 4;
      spec.channel.spread_ns = 40;
      spec.channel.tap_spacing_ns = 25;
      spec.channel.cfo_hz = env.gen.uniform(-100e3, 100e3);
      auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, op, env.now() + us(1) + env.gen.pick(0, 319)));
      const size_t strobes = env.strobes.size();
      PacketResult result = receive(env, ppdu, us(8));

      int writes = 0;
      for (size_t i = strobes; i < env.strobes.size(); i++)
        writes += env.strobes[i].chain == 0 && env.strobes[i].cycle >= ppdu->start &&
                  result.rx && env.strobes[i].cycle <= result.rx->t0;
      const double limit = LOCK_LIMIT_US + std::max(0, settle - SETTLE_RESET) / (double)CYCLES_PER_US;
      const bool ok = result.rx && result.lock_us <= limit;
      std::printf("CASE W=%-3d SETTLE %4d %6.1f dBm  lock %7.3f us  writes %d  limit %6.3f us  rx_start %d reason %d  %s\n",
                  20 << bw, settle, dbm, result.lock_us, writes, limit, result.rx_start, result.reason,
                  ok ? "met" : "MISSED");
      if (!ok) {
        missed++;
        if (!result.rx)
          env.check.error("W=%d SETTLE %d %.0f dBm: PPDU not locked", 20 << bw, settle, dbm);
        else
          env.check.error("W=%d SETTLE %d %.0f dBm: lock after %.3f us, limit %.3f us (%d gain writes)", 20 << bw,
                          settle, dbm, result.lock_us, limit, writes);
      }
    }
  }
  figure("lock_settle_cases_missed", missed, "<=", 0, "");
  note("W=%d: %d cases, %d missed", 20 << bw, cases, missed);
  return fail_if_errors(env);
}

TestRegistrar settle("lock-settle", 8000000, test_lock_settle);

}  // namespace
