#include "tests.h"

namespace {

// Clip on chain 2 and an invalid cycle on chain 3, from before the release to
// the first cycle after reset. Only the sample of that first cycle counts.
void mark_first_cycle(Env &env, int64_t from) {
  env.on_cycle = [from](Env &e) {
    if (e.now() < from || e.now() > e.ts0()) return;
    uint64_t i = e.dut->adc_i;
    i = (i & ~(0xfffull << 24)) | (0x7ffull << 24);
    e.dut->adc_i = i;
    e.dut->adc_valid = e.dut->adc_valid & 0x7;
  };
}

std::string check_after_reset(Env &env) {
  env.polling = false;
  if (env.read("CTRL") != 0) env.check.error("CTRL not 0 after reset");
  if (env.read("STATUS") != 0) env.check.error("STATUS not 0 after reset");
  if (env.read("RX_STATUS") != 0) env.check.error("RX_STATUS not 0 after reset");
  for (const char *name : {"MODE", "RFIC", "DETECT", "TARGET", "WATCHDOG"}) {
    if (env.read(name) != reg(name).reset_value()) env.check.error("%s not at its reset value", name);
    if (env.read(reg(name).addr + 0x200) != reg(name).reset_value())
      env.check.error("active %s not at its reset value", name);
  }
  uint32_t counts[NUM_COUNTERS];
  env.counters(counts);
  for (int i = 0; i < NUM_COUNTERS; i++) {
    uint32_t expected = (i == CNT_CLIP0 + 2 || i == CNT_INVALID0 + 3) ? 1 : 0;
    if (counts[i] != expected)
      env.check.error("counter %s reads %u after reset, expected %u", counter_name(i), counts[i], expected);
  }
  // ENABLE is 0, so no beat and no strobe
  uint64_t beats = env.demod.streams[0].beats;
  size_t strobes = env.strobes.size();
  env.run(3000);
  if (env.demod.streams[0].beats != beats) env.check.error("beats offered with ENABLE = 0 after reset");
  if (env.strobes.size() != strobes) env.check.error("gain strobe with ENABLE = 0 after reset");
  env.polling = true;
  return "";
}

// The read is set up in reset, so its access phase starts in the first cycle
// after reset, takes one wait state there and completes in the second.
std::string check_first_access(Env &env) {
  ApbTransfer transfer;
  transfer.addr = reg("TIMESTAMP").addr;
  ApbTransfer *done = env.issue(transfer);
  if (done->access_cycle != env.ts0() + 1)
    env.check.error("APB access issued in reset completed in cycle %lld, second cycle after reset is %lld",
                    (long long)done->access_cycle, (long long)env.ts0() + 1);
  if (done->rdata != 1) env.check.error("TIMESTAMP read %u in the second cycle after reset", done->rdata);
  return "";
}

std::string normal_packet(Env &env, const char *when) {
  env.enable(true);
  wait_quiet(env, 2560 + us(5), us(200));
  PacketResult result = receive(env, legacy(env, -72, env.now() + us(2)), us(12));
  if (!result.rx) env.check.error("%s: packet not locked", when);
  else if (result.lock_us > 4.8) env.check.error("%s: lock after %.2f us", when, result.lock_us);
  if (!result.rx_start || result.reason != 0) env.check.error("%s: no normal rx_start/rx_end", when);
  return "";
}

std::string test_reset_traffic(Env &env, Args &) {
  bring_up(env);
  auto ppdu = legacy(env, -30, env.now() + us(2), 20);
  for (auto &stream : env.demod.streams) stream.pressure.hold_low.push_back({ppdu->start - us(2), ppdu->end});
  env.transmit(ppdu);
  size_t strobes = env.strobes.size();
  // reset 10 cycles after the first gain write of the packet, while it settles
  if (!env.run_until([&] { return env.strobes.size() > strobes && env.now() >= env.strobes.back().cycle + 10; },
                     us(20)))
    return fail_if_errors(env, "no gain write during the packet");
  note("reset at cycle %lld, %lld cycles into the packet, FIFOs held", (long long)env.now(),
       (long long)(env.now() - ppdu->start));
  env.assert_reset();
  for (auto &stream : env.demod.streams) stream.pressure.hold_low.clear();
  env.run(5);
  mark_first_cycle(env, env.now() - 3);
  env.release_reset();
  check_first_access(env);
  env.on_cycle = nullptr;
  env.run(16);
  check_after_reset(env);
  env.run_until([&] { return env.now() > ppdu->end + us(5); }, us(200));
  // the block works again; the demodulator model starts over
  env.demod.sessions.clear();
  normal_packet(env, "after reset");
  return fail_if_errors(env);
}

std::string test_reset_random(Env &env, Args &) {
  // the harness starts with rst_n low, so outputs are checked from the first cycle
  env.run(6);
  mark_first_cycle(env, env.now() - 3);
  env.release_reset();
  check_first_access(env);
  env.on_cycle = nullptr;
  env.run(16);
  check_after_reset(env);
  normal_packet(env, "from random state");
  return fail_if_errors(env);
}

// RESET AT SEVERAL POINTS OF LIVE TRAFFIC
// rst_n is the only reset of the block. It is asserted in LISTEN, in a coarse
// settle, in RX_HOLD under backpressure and in IGNORE, for 1 to 7 cycles. An
// APB transfer set up as rst_n rises holds its access phase through the first
// cycle after reset and must complete in the second (a write of the LOSS
// program copy, read back after, or a TIMESTAMP read). The ADC sample of the first cycle is
// marked, and the block must then receive a packet normally.
std::string first_cycle_write(Env &env) {
  const uint32_t marker = field_insert("LOSS", "LOSS_HOLD", field_insert("LOSS", "LOSS_THRESH", 0, 0xe5a), 777);
  ApbTransfer transfer;
  transfer.addr = reg("LOSS").addr;
  transfer.write = true;
  transfer.data = marker;
  ApbTransfer *done = env.issue(transfer);
  if (done->access_cycle != env.ts0() + 1)
    env.check.error("APB write issued in reset completed in cycle %lld, second cycle after reset is %lld",
                    (long long)done->access_cycle, (long long)env.ts0() + 1);
  if (done->slverr) env.check.error("APB write completed after reset gave pslverr");
  env.polling = false;
  const uint32_t back = env.read("LOSS");
  env.polling = true;
  if (back != marker) env.check.error("LOSS written in the first cycle after reset reads 0x%08x, written 0x%08x", back, marker);
  return "";
}

std::string test_reset_points(Env &env, Args &) {
  enum Where { LISTEN, SETTLING, HOLD, IGNORING };
  struct Point {
    Where where;
    const char *name;
    int low;
    bool write;
  };
  const Point points[] = {
      {LISTEN, "LISTEN", 1, true},
      {SETTLING, "coarse settle", 3, false},
      {HOLD, "RX_HOLD under backpressure", 7, true},
      {IGNORING, "IGNORE after a SIG failure", 2, false},
  };
  bring_up(env);
  for (const Point &point : points) {
    if (!wait_quiet(env, us(5), us(300))) env.check.error("%s: no quiet LISTEN before the traffic", point.name);
    std::shared_ptr<Ppdu> ppdu;
    if (point.where == SETTLING) {
      ppdu = legacy(env, -30, env.now() + us(2), 20);
      const size_t strobes = env.strobes.size();
      env.transmit(ppdu);
      if (!env.run_until([&] { return env.strobes.size() > strobes && env.now() >= env.strobes.back().cycle + 10; },
                         us(20)))
        env.check.error("%s: no gain write during the packet", point.name);
    } else if (point.where == HOLD) {
      ppdu = legacy(env, -60, env.now() + us(2), 30);
      env.demod.set_pressure(0.6);
      env.transmit(ppdu);
      if (!wait_state(env, [](int s) { return s == ST_RX_HOLD; }, us(60)))
        env.check.error("%s: RX_HOLD not reached", point.name);
      env.run(us(3));
    } else if (point.where == IGNORING) {
      ppdu = legacy(env, -60, env.now() + us(2), 30);
      ppdu->reports[0].ok = false;
      env.transmit(ppdu);
      if (!wait_state(env, [](int s) { return s == ST_IGNORE; }, us(60)))
        env.check.error("%s: IGNORE not reached", point.name);
      env.run(us(2));
    } else {
      env.run(us(1));
    }
    note("%s: reset at cycle %lld for %d cycles, state %s", point.name, (long long)env.now(), point.low,
         state_name(env.state()));

    env.assert_reset();
    env.demod.set_pressure(1.0);
    env.run(point.low);
    mark_first_cycle(env, env.now() - 3);
    env.release_reset();
    if (point.write) first_cycle_write(env);
    else check_first_access(env);
    env.on_cycle = nullptr;
    env.run(16);
    check_after_reset(env);
    if (ppdu) env.run_until([&] { return env.now() > ppdu->end + us(5); }, us(200));
    env.demod.sessions.clear();
    normal_packet(env, point.name);
  }
  return fail_if_errors(env);
}

TestRegistrar traffic("reset-traffic", 3000000, test_reset_traffic);
TestRegistrar points("reset-points", 4000000, test_reset_points);
TestRegistrar random_state("reset-random", 3000000, test_reset_random);

}  // namespace
