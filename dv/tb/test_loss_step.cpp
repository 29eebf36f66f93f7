#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "directed.h"
#include "tests.h"

using namespace directed;

namespace {

// GAIN STEP DURING A PACKET NEAR LOSS_THRESH
// A flat-channel legacy PPDU on the primary 20, 8 dB above LOSS_THRESH, on
// every width. At -80 dBm it takes only the fine write. At -57, -10 and
// +5 dBm it clips at step 0, 1 and 2 and takes one, two and three coarse
// steps (30 dB each with the reset step table) before its fine write. The
// updates in flight at a write hold noise from before the packet, and no
// window that straddles a write may be judged, so no loss may arm while the
// packet is on air. LOSS_HOLD = 0 lets a single low update reach the loss
// output. The legs enter the combiner one cycle apart, so with the primary on
// the last leg (160 MHz, PRIMARY 7) every write falls inside the update in
// flight on the primary leg. The 8 dB leave room for the compression of the
// clipped windows.
std::string test_loss_step(Env &env, Args &) {
  struct Case {
    int bw, primary;
    double dbm;
    int hold;
    int steps;  // coarse steps the level must take
  };
  std::vector<Case> cases;
  const int primaries[4] = {0, 1, 2, 7};
  const double levels[4] = {-80, -57, -10, 5};
  for (int bw = 0; bw < 4; bw++)
    for (int k = 0; k < 4; k++) cases.push_back({bw, primaries[bw], levels[k], 0, k});
  cases.push_back({3, 7, -57, 1280, 1});
  // step k of the reset step table as (index, LNA state)
  const int step_index[4] = {30, 15, 0, 0}, step_lna[4] = {3, 2, 1, 0};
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
    int writes = 0, steps = 0;
    for (size_t i = strobes; i < env.strobes.size(); i++) {
      const Strobe &w = env.strobes[i];
      if (w.chain != 0 || w.cycle < ppdu->start || w.cycle >= ppdu->end) continue;
      // the coarse writes come first, each to the step after the last
      if (writes == steps && steps < 3 && w.index == step_index[steps + 1] && w.lna == step_lna[steps + 1]) steps++;
      writes++;
    }
    const MacPacket *packet = nullptr;
    for (const MacPacket &p : env.mac.packets)
      if (p.start >= ppdu->start) packet = &p;
    note("%s: %d gain writes in the packet, %d coarse, LOSS counted %u while it was on air, %s, rx_end reason %d", what,
         writes, steps, during, rx ? "locked" : "not locked", packet ? packet->reason : -1);
    if (steps != c.steps) env.check.error("%s: %d coarse steps, the case needs %d", what, steps, c.steps);
    if (c.steps == 0 && writes == 0) env.check.error("%s: no fine write", what);
    if (during) env.check.error("%s: LOSS counted %u times while the packet was on air", what, during);
    if (!rx) env.check.error("%s: packet not locked", what);
    if (!packet || packet->reason != 0) env.check.error("%s: no rx_start with a normal rx_end", what);
  }
  return fail_if_errors(env);
}

TestRegistrar loss_step("loss-gain-step", 3000000, test_loss_step);

}  // namespace
