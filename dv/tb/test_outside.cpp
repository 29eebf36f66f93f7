#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "directed.h"
#include "tests.h"

using namespace directed;

namespace {

// INTERFERER JUST OUTSIDE THE OPERATING CHANNEL
// A CW tone 5 to 15 MHz past a channel edge in 2.5 MHz steps and a 10 Msym/s QPSK
// interferer centred 10 MHz past it (occupying 5 to 15 MHz), each at -70 dBm
// for 40 us, with the primary at that edge. On noise alone nothing may count
// DETECT or lock, up to 10 us after the interferer ends.
std::string test_outside(Env &env, Args &args) {
  const int bw = (int)args.number("bw", 0);
  const double dbm = args.number("dbm", -70);
  const int subs = 1 << bw;
  struct Case {
    Interferer::Kind kind;
    double offset_mhz;
  };
  const Case cases[] = {{Interferer::CW, 5},    {Interferer::CW, 7.5}, {Interferer::CW, 10},
                        {Interferer::CW, 12.5}, {Interferer::CW, 15},  {Interferer::MODULATED, 10}};
  bring_up(env);
  int bad = 0, runs = 0;
  for (int side = 0; side < 2; side++) {
    OperatingChannel op;
    op.bw = bw;
    op.primary = side ? 0 : subs - 1;
    env.channel = op;
    for (const Case &c : cases) {
      runs++;
      if (!env.configure([&] { env.write("MODE", directed_mode(bw, 1, op.primary)); }))
        return fail_if_errors(env, "configuration refused");
      if (!wait_quiet(env, 2560 + us(5), us(300))) {
        env.check.error("W=%d: no quiet LISTEN before the interferer (state %s)", 20 << bw, state_name(env.state()));
        bad++;
        continue;
      }
      const double edge = op.width_mhz() / 2.0;
      Interferer spec;
      spec.kind = c.kind;
      spec.freq_hz = (side ? -(edge + c.offset_mhz) : edge + c.offset_mhz) * 1e6;
      spec.power_dbm = dbm;
      spec.rate_hz = 10e6;
      const int64_t start = env.now() + us(2);
      const int64_t length = us(40);
      const uint32_t detects = env.counter(CNT_DETECT), rises = env.counter(CNT_RISE);
      const size_t locks = env.enables.size(), packets = env.mac.packets.size(), from = env.trace.size();
      env.transmit(env.gen.interferer(spec, start, length));
      env.run_until([&] { return env.now() >= start + length; }, length + us(4));
      // the interferer must show at the ADC over the noise of the whole ADC band
      const double quiet = env.adc_power_db(0, start - us(1.5), start);
      const double on = env.adc_power_db(0, start + us(40) - us(1.5), start + us(40));
      env.run_until([&] { return env.now() >= start + length + us(10); }, us(20));
      env.reconcile();

      const uint32_t detect = env.counter(CNT_DETECT) - detects, rise = env.counter(CNT_RISE) - rises;
      const size_t lock = env.enables.size() - locks, started = env.mac.packets.size() - packets;
      std::string states;
      int last = -1;
      for (size_t i = from; i < env.trace.size() && states.size() < 200; i++) {
        const int state = (int)(env.trace[i].value & 15);
        if (state != last) states += std::string(state_name(state)) + " ";
        last = state;
      }
      const bool ok = detect == 0 && lock == 0;
      const double noise_dbm = 10.0 * std::log10(env.rfic.noise_mw());
      const double rise_db = 10.0 * std::log10(1.0 + std::pow(10.0, (dbm - noise_dbm) / 10.0));
      if (!(on - quiet >= rise_db - 3.0))
        env.check.error("W=%d: interferer %.1f MHz past the edge raised the ADC power of chain 0 by %.1f dB, "
                        "expected %.1f dB", 20 << bw, c.offset_mhz, on - quiet, rise_db);
      std::printf("CASE W=%-3d primary %d %-4s %+6.1f MHz from the LO (%4.1f MHz past the edge)  DETECT %u  RISE %u  "
                  "locks %zu  rx_start %zu  ADC %+.1f dB  %s\n",
                  20 << bw, op.primary, c.kind == Interferer::CW ? "CW" : "QPSK", spec.freq_hz / 1e6, c.offset_mhz,
                  detect, rise, lock, started, on - quiet, ok ? "ok" : "FAIL");
      if (!ok) {
        bad++;
        note("states: %s", states.c_str());
        env.check.error("W=%d primary %d: %s %.1f MHz past the channel edge at %.0f dBm gave %u DETECT and %zu locks",
                        20 << bw, op.primary, c.kind == Interferer::CW ? "CW" : "QPSK interferer", c.offset_mhz, dbm,
                        detect, lock);
      }
    }
  }
  note("W=%d: %d interferer cases, %d with a DETECT or a lock", 20 << bw, runs, bad);
  return fail_if_errors(env);
}

TestRegistrar outside("outside-interferer", 4000000, test_outside);

}  // namespace
