#include <cmath>
#include <cstdio>
#include <string>

#include "tests.h"

namespace {

// GAIN STEP DURING A PACKET NEAR LOSS_THRESH
// A flat-channel legacy PPDU 6 dB above LOSS_THRESH. The -80 dBm packet takes
// only the fine write, which raises the gain by about 10 dB. The -50 dBm packet
// saturates, takes a coarse step, and its fine write then raises the gain by
// about 10 dB. An update whose samples were taken before a write must be read
// at the gain of those samples, so no power the packet really has lies below
// the threshold, and no loss may arm while it is on air. LOSS_HOLD = 0 lets a
// single low update reach the loss output.
std::string test_loss_step(Env &env, Args &) {
  struct Case {
    double dbm;
    int hold;
  };
  const Case cases[] = {{-80, 0}, {-50, 0}, {-80, 1280}, {-50, 1280}};
  for (const Case &c : cases) {
    const int thresh = (int)std::lround((c.dbm - 6.0) * 4.0);
    bring_up(env, [&] {
      uint32_t loss = reg("LOSS").reset_value();
      loss = field_insert("LOSS", "LOSS_THRESH", loss, (uint32_t)thresh & 0xfff);
      loss = field_insert("LOSS", "LOSS_HOLD", loss, (uint32_t)c.hold);
      env.write("LOSS", loss);
    });
    char what[80];
    std::snprintf(what, sizeof what, "%.0f dBm, LOSS_THRESH %.1f dBm, LOSS_HOLD %d", c.dbm, thresh / 4.0, c.hold);
    auto ppdu = legacy(env, c.dbm, env.now() + us(2), 4, false);
    const size_t strobes = env.strobes.size();
    env.transmit(ppdu);
    env.run_until([&] { return env.now() >= ppdu->start; }, us(4));
    const uint32_t before = env.counter(CNT_LOSS);
    env.run_until([&] { return env.now() >= ppdu->end - us(1); }, ppdu->end);
    const uint32_t during = env.counter(CNT_LOSS) - before;
    env.run_until([&] { return env.now() >= ppdu->end + us(10); }, us(20));
    env.reconcile();

    const EnableReception *rx = lock_in(env, ppdu->start - us(1), ppdu->end, false);
    int writes = 0;
    for (size_t i = strobes; i < env.strobes.size(); i++)
      writes += env.strobes[i].chain == 0 && env.strobes[i].cycle >= ppdu->start && env.strobes[i].cycle < ppdu->end;
    const MacPacket *packet = nullptr;
    for (const MacPacket &p : env.mac.packets)
      if (p.start >= ppdu->start) packet = &p;
    note("%s: %d gain writes in the packet, LOSS counted %u while it was on air, %s, rx_end reason %d", what, writes,
         during, rx ? "locked" : "not locked", packet ? packet->reason : -1);
    if (during) env.check.error("%s: LOSS counted %u times while the packet was on air", what, during);
    if (!rx) env.check.error("%s: packet not locked", what);
    if (!packet || packet->reason != 0) env.check.error("%s: no rx_start with a normal rx_end", what);
  }
  return fail_if_errors(env);
}

TestRegistrar loss_step("loss-gain-step", 3000000, test_loss_step);

}  // namespace
