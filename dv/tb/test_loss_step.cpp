#include <cmath>
#include <cstdio>
#include <string>

#include "tests.h"

namespace directed {
uint32_t directed_mode(int bw, int band, int primary, uint32_t extra = 0, int mask = 0xF);
}  // namespace directed

using namespace directed;

namespace {

// GAIN STEP DURING A PACKET NEAR LOSS_THRESH
// A flat-channel legacy PPDU on the primary 20, 8 dB above LOSS_THRESH. At
// -80 dBm it takes only the fine write, which raises the gain by about 10 dB.
// At -57 dBm it clips at step 0, takes a coarse step, and its fine write then
// raises the gain by about 17 dB. An update whose samples were taken before a
// write must be read at the gain of those samples, so no update lies below
// the threshold and no loss may arm while the packet is on air. LOSS_HOLD = 0
// lets a single low update reach the loss output. The legs enter the combiner
// one cycle apart, so with the primary on leg 7 (160 MHz, PRIMARY 7) every
// write falls inside the update in flight on the primary leg. The 8 dB leave
// room for the compression of the clipped windows at step 0.
std::string test_loss_step(Env &env, Args &) {
  struct Case {
    int bw, primary;
    double dbm;
    int hold;
  };
  const Case cases[] = {
      {3, 7, -80, 0}, {3, 7, -57, 0}, {0, 0, -80, 0}, {0, 0, -57, 0}, {3, 7, -57, 1280},
  };
  for (const Case &c : cases) {
    const int thresh = (int)std::lround((c.dbm - 8.0) * 4.0);
    OperatingChannel op;
    op.bw = c.bw;
    op.primary = c.primary;
    env.channel = op;
    bring_up(env, [&] {
      env.write("MODE", directed_mode(c.bw, 1, c.primary));
      uint32_t loss = reg("LOSS").reset_value();
      loss = field_insert("LOSS", "LOSS_THRESH", loss, (uint32_t)thresh & 0xfff);
      loss = field_insert("LOSS", "LOSS_HOLD", loss, (uint32_t)c.hold);
      env.write("LOSS", loss);
    });
    char what[80];
    std::snprintf(what, sizeof what, "W=%d primary %d, %.0f dBm, LOSS_THRESH %.1f dBm, LOSS_HOLD %d", 20 << c.bw,
                  c.primary, c.dbm, thresh / 4.0, c.hold);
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
