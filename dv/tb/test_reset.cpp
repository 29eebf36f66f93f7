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

TestRegistrar traffic("reset-traffic", 3000000, test_reset_traffic);
TestRegistrar random_state("reset-random", 3000000, test_reset_random);

}  // namespace
