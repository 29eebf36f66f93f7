#include <cstdio>

#include "tests.h"

namespace {

// Values of the live registers while ENABLE is 0 after reset.
bool idle_value(const Register &entry, uint32_t &value) {
  if (entry.name == "RX_STATUS" || entry.name.rfind("CHAIN_GAIN", 0) == 0) {
    value = 0;
    return true;
  }
  if (entry.name == "CCA_STATUS") {
    value = 0x101;  // forced busy with ENABLE = 0, 20 MHz width
    return true;
  }
  if (entry.name.rfind("COUNTER_", 0) == 0) {
    value = 0;
    return true;
  }
  return false;
}

void check_reset_values(Env &env, const char *when) {
  for (const Register &entry : register_map()) {
    uint32_t expected = entry.reset_value();
    if (entry.live && !idle_value(entry, expected)) {
      if (entry.name == "TIMESTAMP") continue;
      // powers: only the unlisted bits are defined while idle
      uint32_t value = env.read(entry.addr);
      if (value & ~entry.readable_mask())
        env.check.error("%s: %s reads 0x%08x with unlisted bits set", when, entry.name.c_str(), value);
      continue;
    }
    uint32_t value = env.read(entry.addr);
    if (value != expected)
      env.check.error("%s: %s reads 0x%08x, reset value 0x%08x", when, entry.name.c_str(), value, expected);
    if (entry.shadowed) {
      uint32_t active = env.read(entry.addr + 0x200);
      if (active != entry.reset_value())
        env.check.error("%s: active %s reads 0x%08x, reset value 0x%08x", when, entry.name.c_str(), active,
                        entry.reset_value());
    }
  }
}

std::string test_regs(Env &env, Args &) {
  env.polling = false;
  env.reset(4);
  env.run(8);

  // RESET VALUES
  check_reset_values(env, "after reset");

  // TIMESTAMP follows the cycle count
  for (int i = 0; i < 3; i++) {
    ApbTransfer transfer;
    transfer.addr = reg("TIMESTAMP").addr;
    ApbTransfer *done = env.issue(transfer);
    if (done->rdata != env.ts(done->access_cycle))
      env.check.error("TIMESTAMP read %u in cycle with timestamp %u", done->rdata, env.ts(done->access_cycle));
    env.run(37);
  }

  // RW FIELDS: ones, zeros and a random pattern, unlisted bits read 0
  std::mt19937_64 &rng = env.gen.rng();
  for (const Register &entry : register_map()) {
    if (!entry.shadowed) continue;
    uint32_t rw = entry.mask(Access::RW);
    uint32_t patterns[3] = {0xffffffffu, 0u, (uint32_t)rng()};
    for (uint32_t pattern : patterns) {
      env.write(entry.addr, pattern);
      uint32_t value = env.read(entry.addr);
      if (value != (pattern & rw))
        env.check.error("%s: wrote 0x%08x, read 0x%08x, expected 0x%08x", entry.name.c_str(), pattern, value,
                        pattern & rw);
      uint32_t active = env.read(entry.addr + 0x200);
      if (active != entry.reset_value())
        env.check.error("%s: active copy changed to 0x%08x before any swap", entry.name.c_str(), active);
    }
    // byte strobes
    env.write(entry.addr, 0);
    for (int byte = 0; byte < 4; byte++) {
      env.write(entry.addr, 0xffffffffu, (uint8_t)(1u << byte));
      uint32_t value = env.read(entry.addr);
      uint32_t expected = rw & (0xffffffffu >> (24 - 8 * byte));
      if (value != expected)
        env.check.error("%s: pstrb 0x%x gave 0x%08x, expected 0x%08x", entry.name.c_str(), 1u << byte, value,
                        expected);
    }
    env.write(entry.addr, entry.reset_value());
  }

  // RO registers and active copies ignore writes without error
  for (const Register &entry : register_map()) {
    uint32_t addr = entry.shadowed ? entry.addr + 0x200 : entry.addr;
    if (!entry.shadowed && entry.mask(Access::RO) != entry.readable_mask()) continue;
    bool stable = !entry.live || entry.name == "RX_STATUS" || entry.name.rfind("COUNTER_", 0) == 0 ||
                  entry.name.rfind("CHAIN_GAIN", 0) == 0 || entry.name == "CCA_STATUS";
    if (!stable) continue;
    uint32_t before = env.read(addr);
    bool slverr = true;
    env.write(addr, ~before, 0xf, &slverr);
    if (slverr) env.check.error("%s: write to a read-only address gave pslverr", entry.name.c_str());
    uint32_t after = env.read(addr);
    if (after != before)
      env.check.error("%s at 0x%03x: read-only value changed from 0x%08x to 0x%08x", entry.name.c_str(), addr,
                      before, after);
  }

  // UNMAPPED ADDRESSES
  std::vector<uint32_t> holes = {0x060, 0x0fc, 0x1a8, 0x1fc, 0x294, 0x2fc, 0x3a8, 0x3fc, 0x400, 0x800, 0xffc};
  for (int i = 0; i < 24; i++) {
    uint32_t addr = (uint32_t)(rng() & 0xffc);
    if (!reg_mapped(addr)) holes.push_back(addr);
  }
  for (uint32_t addr : holes) {
    bool slverr = false;
    uint32_t value = env.read(addr, &slverr);
    if (!slverr) env.check.error("read of unmapped 0x%03x without pslverr", addr);
    if (value) env.check.error("read of unmapped 0x%03x returned 0x%08x", addr, value);
    slverr = false;
    env.write(addr, 0xffffffffu, 0xf, &slverr);
    if (!slverr) env.check.error("write of unmapped 0x%03x without pslverr", addr);
  }
  // byte address bits are ignored
  if (env.read(0x001) != 0x47444645u || env.read(0x003) != 0x47444645u)
    env.check.error("paddr[1:0] not ignored on ID");
  check_reset_values(env, "after the write sweep");

  // W1 AND W1C
  env.write("MODE", field_insert("MODE", "CHAIN_MASK", reg("MODE").reset_value(), 0));
  env.commit();
  uint32_t status = env.read("STATUS");
  if (!(status & 2u)) env.check.error("commit with CHAIN_MASK 0 not refused, STATUS 0x%x", status);
  if (status & 1u) env.check.error("refused commit left COMMIT_PENDING set");
  if (env.counter(CNT_REFUSED) != 1) env.check.error("REFUSED counter not 1 after one refusal");
  env.write("STATUS", 0x0, 0xf);
  if (!(env.read("STATUS") & 2u)) env.check.error("STATUS.REFUSED cleared by writing 0");
  env.write("STATUS", 0x2, 0xe);
  if (!(env.read("STATUS") & 2u)) env.check.error("STATUS.REFUSED cleared with pstrb[0] low");
  env.write("STATUS", 0x2);
  if (env.read("STATUS") & 2u) env.check.error("STATUS.REFUSED not cleared by W1C");

  // INVALID CONFIGURATIONS
  struct Bad { const char *what; int mask, bw, band, primary; } bad[] = {
      {"80 MHz in 2.4 GHz", 0xf, 2, 0, 0},
      {"160 MHz in 2.4 GHz", 0xf, 3, 0, 0},
      {"primary 1 at 20 MHz", 0xf, 0, 1, 1},
      {"primary 2 at 40 MHz", 0xf, 1, 1, 2},
      {"primary 4 at 80 MHz", 0xf, 2, 1, 4},
  };
  uint32_t refused = env.counter(CNT_REFUSED);
  for (const Bad &b : bad) {
    uint32_t mode = reg("MODE").reset_value();
    mode = field_insert("MODE", "CHAIN_MASK", mode, b.mask);
    mode = field_insert("MODE", "BW", mode, b.bw);
    mode = field_insert("MODE", "BAND", mode, b.band);
    mode = field_insert("MODE", "PRIMARY", mode, b.primary);
    env.write("MODE", mode);
    env.commit();
    status = env.read("STATUS");
    if (!(status & 2u) || (status & 1u)) env.check.error("%s not refused, STATUS 0x%x", b.what, status);
    if (env.counter(CNT_REFUSED) != ++refused) env.check.error("%s: REFUSED counter did not increment", b.what);
    env.write("STATUS", 0x2);
    if (env.read(reg("MODE").addr + 0x200) != reg("MODE").reset_value())
      env.check.error("%s: active MODE changed", b.what);
  }

  // PENDING REQUEST HELD WHILE ENABLE IS 0, WITHDRAWN BY AN INVALID WRITE
  uint32_t mode_ok = field_insert("MODE", "BW", field_insert("MODE", "BAND", reg("MODE").reset_value(), 1), 1);
  env.write("MODE", mode_ok);
  env.commit();
  status = env.read("STATUS");
  if (!(status & 1u)) env.check.error("valid commit not pending, STATUS 0x%x", status);
  if (!(env.read("CTRL") & 2u)) env.check.error("CTRL.COMMIT does not read as COMMIT_PENDING");
  env.run(2000);
  if (!(env.read("STATUS") & 1u)) env.check.error("commit with ENABLE = 0 did not stay pending");
  if (env.read(reg("MODE").addr + 0x200) != reg("MODE").reset_value())
    env.check.error("active MODE changed while ENABLE = 0");
  env.write("MODE", field_insert("MODE", "PRIMARY", mode_ok, 3));
  status = env.read("STATUS");
  if ((status & 1u) || !(status & 2u)) env.check.error("invalid write did not withdraw the request, STATUS 0x%x", status);
  if (env.counter(CNT_REFUSED) != ++refused) env.check.error("withdrawal not counted in REFUSED");
  env.write("STATUS", 0x2);

  // SWAP ONCE ENABLED, A SECOND COMMIT WHILE PENDING GIVES ONE SWAP
  env.write("MODE", mode_ok);
  env.write("DETECT", field_insert("DETECT", "DET_THRESH", reg("DETECT").reset_value(), (uint32_t)-320));
  // the lowest bit of every field of the timing and margin words flipped
  const char *const tuned[] = {"GUARD", "MARGIN", "LOCK_TIME", "DC_ACQ_LEN", "SAMPLES"};
  for (const char *name : tuned) {
    uint32_t flip = 0;
    for (const Field &entry : reg(name).fields) flip |= 1u << entry.lsb;
    env.write(name, reg(name).reset_value() ^ flip);
  }
  env.commit();
  env.commit();
  env.polling = true;
  env.enable(true);
  bool swapped = env.run_until([&] { return env.state() == ST_LISTEN; }, us(100));
  env.run(us(2));
  env.polling = false;
  env.run(4);
  status = env.read("STATUS");
  if (!swapped || !(status & 4u)) env.check.error("no swap after ENABLE, STATUS 0x%x", status);
  if (status & 1u) env.check.error("COMMIT_PENDING still set after the swap");
  if (env.counter(CNT_SWAP) != 1) env.check.error("SWAP counter %u, expected 1", env.counter(CNT_SWAP));
  if (env.read(reg("MODE").addr + 0x200) != mode_ok) env.check.error("active MODE not updated by the swap");
  if (env.read(reg("DETECT").addr + 0x200) != env.read("DETECT")) env.check.error("active DETECT not updated");
  for (const char *name : tuned) {
    const uint32_t program = env.read(name), active = env.read(reg(name).addr + 0x200);
    if (program == reg(name).reset_value()) env.check.error("%s program copy still at its reset value", name);
    if (active != program) env.check.error("active %s reads 0x%08x, program 0x%08x", name, active, program);
  }
  env.write("STATUS", 0x4);
  if (env.read("STATUS") & 4u) env.check.error("STATUS.SWAPPED not cleared by W1C");

  // COUNTER CLEAR AGAINST INCREMENT: chain 0 invalid in every cycle
  env.adc_force_invalid = 1;
  env.run(100);
  if (env.counter(CNT_INVALID0) < 90) env.check.error("ADC_INVALID0 not counting invalid cycles");
  ApbTransfer clear;
  clear.addr = reg("CTRL").addr;
  clear.write = true;
  clear.data = 0x5;  // keep ENABLE, clear counters
  env.issue(clear);
  uint32_t after = env.counter(CNT_INVALID0);
  env.adc_force_invalid = 0;
  // the clear wins in its own cycle, so only the increment of the next cycle is seen
  if (after != 1) env.check.error("ADC_INVALID0 read %u two cycles after CNT_CLEAR, expected 1", after);
  env.run(20);
  uint32_t swaps = env.counter(CNT_SWAP);
  if (swaps != 0) env.check.error("SWAP counter %u after CNT_CLEAR", swaps);

  // COMMIT WRITTEN IN IDLE LISTEN SWAPS AT ONCE AND CLEARS STATE
  env.polling = true;
  env.run(us(10));
  return fail_if_errors(env);
}

// Commit requested during a packet: applied only after it, through INIT.
std::string test_commit_mid_packet(Env &env, Args &) {
  bring_up(env);
  PpduSpec spec;
  spec.power_dbm = -72;
  spec.data_symbols = 30;  // 140 us PPDU
  auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, env.now() + us(2)));
  env.transmit(ppdu);
  if (!wait_state(env, [](int s) { return s == ST_RX_HOLD; }, us(60)))
    return fail_if_errors(env, "packet never reached RX_HOLD");
  uint32_t detect = field_insert("DETECT", "DET_THRESH", reg("DETECT").reset_value(), (uint32_t)-330);
  env.write("DETECT", detect);
  env.commit();
  int64_t requested = env.now();
  int64_t swap_cycle = -1;
  // watch STATUS.SWAPPED at a fine grain while the packet runs out
  while (env.now() < ppdu->end + us(60)) {
    uint32_t status = env.read("STATUS");
    if (status & 4u) {
      swap_cycle = env.now();
      break;
    }
    if (!(status & 1u)) return fail_if_errors(env, "commit not pending during the packet");
    if (env.now() < ppdu->end && env.read(reg("DETECT").addr + 0x200) != reg("DETECT").reset_value())
      env.check.error("active DETECT changed during the packet");
    env.run(6);
  }
  if (swap_cycle < 0) return fail_if_errors(env, "no swap after the packet ended");
  int64_t last_entry = -1;
  for (auto &stream : env.demod.streams) {
    if (stream.receptions.empty() || !stream.receptions.back().closed) {
      env.check.error("%s: reception not closed before the swap", stream.name.c_str());
      continue;
    }
    last_entry = std::max(last_entry, stream.receptions.back().last_ts + LATENCY - 1);
  }
  note("commit requested at %lld, PPDU end %lld, last tlast FIFO entry %lld, swap seen by %lld",
       (long long)requested, (long long)ppdu->end, (long long)last_entry, (long long)swap_cycle);
  if (swap_cycle < last_entry) env.check.error("swap seen before the tlast beat entered every FIFO");
  if (env.mac.packets.empty() || env.mac.packets.back().end < 0 || env.mac.packets.back().reason != 0)
    env.check.error("packet did not end normally before the swap");
  // the state machine passes through INIT after the swap
  bool init = env.run_until([&] { return env.state() == ST_INIT || env.state() == ST_SETTLE; }, us(5));
  if (!init) {
    int64_t sample;
    int seen = env.state_at(swap_cycle, &sample);
    if (seen != ST_INIT && seen != ST_SETTLE) env.check.error("no INIT after the swap (state %s)", state_name(seen));
  }
  if (env.read(reg("DETECT").addr + 0x200) != detect) env.check.error("active DETECT not updated by the swap");
  if (env.counter(CNT_SWAP) != 1) env.check.error("SWAP counter not 1");
  // no false trigger after the swap
  uint32_t detects = env.counter(CNT_DETECT), rises = env.counter(CNT_RISE);
  env.run(us(40));
  if (env.counter(CNT_DETECT) != detects || env.counter(CNT_RISE) != rises)
    env.check.error("detect or rise after the swap on noise");
  return fail_if_errors(env);
}

TestRegistrar regs("regs", 4000000, test_regs);
TestRegistrar commit("commit-mid-packet", 4000000, test_commit_mid_packet);

}  // namespace
