#include <algorithm>
#include <cmath>
#include <map>
#include <set>

#include "tests.h"

namespace {

uint32_t mode_of(int mask, int bw, int band, int primary) {
  uint32_t mode = reg("MODE").reset_value();
  mode = field_insert("MODE", "CHAIN_MASK", mode, mask);
  mode = field_insert("MODE", "BW", mode, bw);
  mode = field_insert("MODE", "BAND", mode, band);
  return field_insert("MODE", "PRIMARY", mode, primary);
}

uint32_t strobe_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if ((strb >> b) & 1) mask |= 0xffu << (8 * b);
  return mask;
}

// A transfer whose access phase falls exactly in cycle `access`, with the bus idle before it.
ApbTransfer *transfer_at(Env &env, int64_t access, uint32_t addr, bool write, uint32_t data = 0, uint8_t strb = 0xf) {
  if (env.now() > access - 1) {
    env.check.error("apb: transfer to 0x%03x asked for cycle %lld, already at %lld", addr, (long long)access,
                    (long long)env.now());
    access = env.now() + 1;
  }
  env.run(access - 1 - env.now());
  ApbTransfer transfer;
  transfer.addr = addr;
  transfer.write = write;
  transfer.data = data;
  transfer.strb = strb;
  ApbTransfer *done = env.issue(transfer);
  if (done->access_cycle != access)
    env.check.error("apb: transfer to 0x%03x completed in cycle %lld, placed for %lld", addr,
                    (long long)done->access_cycle, (long long)access);
  return done;
}

int64_t model_swap_cycle(Env &env) {
  if (!env.scoreboard || !env.scoreboard->ready() || env.scoreboard->model().last_swap() < 0) return -1;
  return env.ts0() + env.scoreboard->model().last_swap();
}

// Registers whose value does not move on its own while ENABLE is 0
bool steady_while_idle(const Register &entry) {
  return !entry.live || entry.name == "RX_STATUS" || entry.name.rfind("CHAIN_GAIN", 0) == 0 ||
         entry.name.rfind("COUNTER_", 0) == 0;
}

// APB4 PORT: every word address, byte strobes, PPROT, read-only and W1 fields
std::string test_port_apb(Env &env, Args &) {
  env.random_prot = true;
  env.polling = false;
  env.reset(4);
  env.run(8);

  // IDENTIFICATION, release 1.0
  uint32_t id = env.read("ID"), version = env.read("VERSION");
  if (id != 0x47444645u) env.check.error("ID reads 0x%08x", id);
  if (version != 0x00010000u || (version >> 16) != 1 || (version & 0xffff) != 0)
    env.check.error("VERSION reads 0x%08x, expected 1.0 (0x00010000)", version);

  // EVERY WORD ADDRESS: pslverr from the map, 0 from an unmapped word
  std::map<uint32_t, uint32_t> image;
  int mapped = 0, holes = 0;
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    bool slverr = false;
    uint32_t value = env.read(addr | (addr >> 2 & 3), &slverr);
    bool expect_mapped = reg_mapped(addr);
    if (slverr == expect_mapped)
      env.check.error("read of 0x%03x gave pslverr %d, the map says %s", addr, slverr,
                      expect_mapped ? "mapped" : "unmapped");
    if (!expect_mapped && value) env.check.error("read of unmapped 0x%03x returned 0x%08x", addr, value);
    if (expect_mapped) mapped++;
    else holes++;
    image[addr] = value;
  }
  note("word addresses: %d mapped, %d unmapped", mapped, holes);
  // ID to ED_POWER[7], the program and active copies and the counters
  if (mapped != 24 + 2 * 42 + NUM_COUNTERS) env.check.error("%d mapped words, the map has %d", mapped, 24 + 2 * 42 + NUM_COUNTERS);

  // WRITES TO EVERY UNMAPPED WORD change nothing
  std::mt19937_64 &rng = env.gen.rng();
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    if (reg_mapped(addr)) continue;
    bool slverr = false;
    env.write(addr | (uint32_t)(rng() & 3), (uint32_t)rng() | 0x7u, (uint8_t)(rng() & 0xf) | 1u, &slverr);
    if (!slverr) env.check.error("write of unmapped 0x%03x without pslverr", addr);
  }

  // WRITES TO READ-ONLY WORDS are ignored without error
  for (const Register &entry : register_map()) {
    std::vector<uint32_t> addrs;
    if (entry.shadowed) addrs.push_back(entry.addr + 0x200);
    else if (entry.mask(Access::RO) == entry.readable_mask() && steady_while_idle(entry)) addrs.push_back(entry.addr);
    for (uint32_t addr : addrs) {
      uint32_t before = env.read(addr);
      bool slverr = true;
      env.write(addr, ~before, (uint8_t)(rng() & 0xf) | 1u, &slverr);
      if (slverr) env.check.error("write to read-only 0x%03x gave pslverr", addr);
      uint32_t after = env.read(addr);
      if (after != before)
        env.check.error("read-only 0x%03x (%s) changed from 0x%08x to 0x%08x", addr, entry.name.c_str(), before, after);
    }
  }
  // TIMESTAMP is read-only and back-to-back reads are two cycles apart
  uint32_t previous = env.read("TIMESTAMP");
  env.write("TIMESTAMP", 0);
  uint32_t after_write = env.read("TIMESTAMP");
  if (((after_write - previous) & TS_MASK) != 4)
    env.check.error("TIMESTAMP %u then %u across a write, two transfers apart", previous, after_write);
  for (int i = 0; i < 8; i++) {
    uint32_t next = env.read("TIMESTAMP");
    if (((next - after_write) & TS_MASK) != 2) env.check.error("back-to-back TIMESTAMP reads %u and %u", after_write, next);
    after_write = next;
  }

  // nothing changed by the sweeps
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    if (!reg_mapped(addr)) continue;
    bool steady = true;
    for (const Register &entry : register_map())
      if (entry.addr == addr) steady = steady_while_idle(entry);
    if (!steady) continue;
    uint32_t value = env.read(addr);
    if (value != image[addr]) env.check.error("0x%03x reads 0x%08x after the sweeps, 0x%08x before", addr, value, image[addr]);
  }

  // BYTE STROBES over random contents, every strobe pattern, byte address bits ignored
  std::vector<const Register *> words;
  for (const Register &entry : register_map())
    if (entry.shadowed && entry.name != "MODE") words.push_back(&entry);
  std::map<uint32_t, uint32_t> program;
  for (const Register *entry : words) program[entry->addr] = entry->reset_value();
  for (int i = 0; i < 400; i++) {
    const Register *entry = words[rng() % words.size()];
    uint32_t data = (uint32_t)rng();
    uint8_t strb = (uint8_t)(i < 16 ? i : rng() & 0xf);
    uint32_t rw = entry->mask(Access::RW), bytes = strobe_mask(strb);
    env.write(entry->addr | (uint32_t)(rng() & 3), data, strb);
    program[entry->addr] = (program[entry->addr] & ~(bytes & rw)) | (data & bytes & rw);
    const Register *probe = (i & 1) ? entry : words[rng() % words.size()];
    uint32_t value = env.read(probe->addr | (uint32_t)(rng() & 3));
    if (value != program[probe->addr])
      env.check.error("%s reads 0x%08x after a write of 0x%08x with pstrb 0x%x, expected 0x%08x", probe->name.c_str(),
                      value, data, strb, program[probe->addr]);
  }
  for (const Register *entry : words) {
    if (env.read(entry->addr) != program[entry->addr])
      env.check.error("%s program copy lost a strobed write", entry->name.c_str());
    if (env.read(entry->addr + 0x200) != entry->reset_value())
      env.check.error("%s active copy changed without a swap", entry->name.c_str());
  }

  // CTRL AND STATUS take byte 0 only, W1 fields read as stated
  env.write("CTRL", 0x7, 0xe);
  env.write("CTRL", 0x7, 0x0);
  if (env.read("CTRL") != 0 || env.read("STATUS") != 0)
    env.check.error("CTRL write without pstrb[0] acted: CTRL 0x%x STATUS 0x%x", env.read("CTRL"), env.read("STATUS"));
  env.write("CTRL", 0x4);
  if (env.read("CTRL") != 0) env.check.error("CTRL.CNT_CLEAR does not read 0");

  // PENDING REQUEST against partial MODE writes
  const uint32_t mode40 = mode_of(0xf, 1, 1, 1);
  env.write("MODE", mode40);
  uint32_t refused = env.counter(CNT_REFUSED);
  struct Case {
    const char *what;
    uint32_t data;
    uint8_t strb;
    bool withdraws;
  } cases[] = {
      {"MODE write with pstrb 0", 0, 0x0, false},
      {"BSS_COLOR byte", 0x003f0000u, 0x4, false},
      {"PRIMARY byte, primary 0", 0x00000000u, 0x2, false},
      {"PRIMARY byte, primary 2 at 40 MHz", 0x00000200u, 0x2, true},
      {"byte 0, 80 MHz in 2.4 GHz", 0x0000002fu, 0x1, true},
      {"byte 0, no chain", 0x00000050u, 0x1, true},
      {"bytes 1 to 3 of a zero word", 0x00000000u, 0xe, false},
  };
  for (const Case &c : cases) {
    env.write("MODE", mode40);
    env.write("STATUS", 0x6);
    env.commit();
    if ((env.read("STATUS") & 3u) != 1u) env.check.error("%s: request not pending before the write", c.what);
    env.write("MODE", c.data, c.strb);
    uint32_t status = env.read("STATUS");
    uint32_t expected_mode = (mode40 & ~(strobe_mask(c.strb) & reg("MODE").mask(Access::RW))) |
                             (c.data & strobe_mask(c.strb) & reg("MODE").mask(Access::RW));
    if (env.read("MODE") != expected_mode) env.check.error("%s: MODE reads 0x%08x, expected 0x%08x", c.what, env.read("MODE"), expected_mode);
    if (c.withdraws) {
      refused++;
      if ((status & 3u) != 2u) env.check.error("%s: request not withdrawn, STATUS 0x%x", c.what, status);
    } else if ((status & 3u) != 1u) {
      env.check.error("%s: request changed, STATUS 0x%x", c.what, status);
    }
    if (env.counter(CNT_REFUSED) != refused) env.check.error("%s: REFUSED counter %u, expected %u", c.what, env.counter(CNT_REFUSED), refused);
    // the request stays pending with ENABLE at 0, so a valid word takes it back for the next case
    env.write("MODE", mode40);
    env.write("STATUS", 0x2);
  }
  if (env.read(reg("MODE").addr + 0x200) != reg("MODE").reset_value()) env.check.error("active MODE changed with ENABLE at 0");

  // ONE SWAP of every word, read back through both copies
  std::map<uint32_t, uint32_t> swapped = program;
  swapped[reg("MODE").addr] = env.read("MODE");
  env.polling = true;
  env.enable(true);
  bool done = env.run_until([&] { return (env.status() & 15) == ST_LISTEN; }, us(50));
  env.run(64);
  env.polling = false;
  env.run(4);
  uint32_t status = env.read("STATUS");
  if (!done || !(status & 4u) || (status & 1u)) env.check.error("no swap after ENABLE, STATUS 0x%x", status);
  for (const auto &word : swapped) {
    uint32_t active = env.read(word.first + 0x200), prog = env.read(word.first);
    if (active != word.second || prog != word.second)
      env.check.error("0x%03x after the swap: program 0x%08x active 0x%08x, written 0x%08x", word.first, prog, active,
                      word.second);
  }
  env.write("CTRL", 0x0);
  env.run(32);
  return fail_if_errors(env);
}


// MEETING CASES ON ONE REGISTER
// A commit pending with ENABLE at 0 swaps in the first LISTEN cycle after ENABLE
// rises. Each case restarts from reset and places one write at an offset from the
// swap cycle, which the reference model gives.
struct SwapRun {
  int64_t enable_access = -1;
  int64_t swap = -1;
};

SwapRun start_swap(Env &env, uint32_t detect) {
  SwapRun run;
  env.reset(4);
  env.run(8);
  env.write("DETECT", detect);
  env.commit();
  run.enable_access = env.issue([] {
    ApbTransfer on;
    on.addr = 0x008;
    on.write = true;
    on.data = 1;
    return on;
  }())->access_cycle;
  return run;
}

std::string test_port_meet(Env &env, Args &) {
  env.polling = false;
  const uint32_t base = reg("DETECT").reset_value();
  const uint32_t first = field_insert("DETECT", "DET_THRESH", base, (uint32_t)-330);
  const uint32_t second = field_insert("DETECT", "DET_THRESH", base, (uint32_t)-320);
  const uint32_t detect_addr = reg("DETECT").addr, mode_addr = reg("MODE").addr;
  const uint32_t mode_reset = reg("MODE").reset_value();

  // probe run for the swap offset after the ENABLE write
  SwapRun probe = start_swap(env, first);
  env.run_until([&] { return model_swap_cycle(env) >= 0; }, us(40));
  int64_t swap = model_swap_cycle(env);
  if (swap < 0) return fail_if_errors(env, "reference model made no swap after ENABLE");
  const int64_t offset = swap - probe.enable_access;
  note("swap %lld cycles after the ENABLE write", (long long)offset);

  enum Kind { PROGRAM_WRITE, COMMIT_WRITE, INVALID_MODE, SWAPPED_CLEAR, COUNTER_CLEAR };
  const char *const kind_name[5] = {"DETECT write", "COMMIT", "invalid MODE write", "SWAPPED W1C", "CNT_CLEAR"};
  int cases = 0;
  for (int kind = 0; kind < 5; kind++) {
    for (int delta = -2; delta <= 1; delta++) {
      SwapRun run = start_swap(env, first);
      const int64_t at = run.enable_access + offset + delta;
      if (kind == PROGRAM_WRITE) transfer_at(env, at, detect_addr, true, second);
      else if (kind == COMMIT_WRITE) transfer_at(env, at, 0x008, true, 0x3);
      else if (kind == INVALID_MODE) transfer_at(env, at, mode_addr, true, field_insert("MODE", "CHAIN_MASK", mode_reset, 0));
      else if (kind == SWAPPED_CLEAR) transfer_at(env, at, 0x00C, true, 0x4);
      else transfer_at(env, at, 0x008, true, 0x5);
      env.run(8);
      const int64_t s = model_swap_cycle(env);
      char label[96];
      std::snprintf(label, sizeof label, "%s %+d cycles from the swap", kind_name[kind], delta);
      const bool withdrawn = kind == INVALID_MODE && delta < 0;
      if (withdrawn && s >= 0) env.check.error("%s: the model swapped after a withdrawal", label);
      if (!withdrawn && s < 0) {
        env.check.error("%s: no swap in the reference model", label);
        continue;
      }
      if (s >= 0 && at - s != delta)
        env.check.error("%s: swap moved by %lld cycles against the probe", label, (long long)(at - s - delta));
      const int64_t rel = delta;
      cases++;

      uint32_t status = env.read("STATUS");
      uint32_t active_detect = env.read(detect_addr + 0x200), program_detect = env.read(detect_addr);
      uint32_t active_mode = env.read(mode_addr + 0x200);
      if (kind == PROGRAM_WRITE) {
        // the swap copies the program copy of the swap cycle, without that cycle's write
        uint32_t want = rel < 0 ? second : first;
        if (active_detect != want || program_detect != second)
          env.check.error("%s: active DETECT 0x%08x program 0x%08x, expected active 0x%08x", label, active_detect,
                          program_detect, want);
        if (!(status & 4u) || (status & 3u)) env.check.error("%s: STATUS 0x%x after one swap", label, status);
      } else if (kind == COMMIT_WRITE) {
        // before the swap it adds nothing, in or after it a new request is made
        bool pending_again = rel >= 0;
        if (active_detect != first) env.check.error("%s: active DETECT 0x%08x", label, active_detect);
        if (((status & 1u) != 0) != pending_again)
          env.check.error("%s: COMMIT_PENDING %u just after the write", label, status & 1u);
        env.run(us(30));
        uint32_t swaps = env.counter(CNT_SWAP);
        if (swaps != (pending_again ? 2u : 1u))
          env.check.error("%s: %u swaps, expected %u", label, swaps, pending_again ? 2u : 1u);
        if (env.read("STATUS") & 1u) env.check.error("%s: a request still pending", label);
      } else if (kind == SWAPPED_CLEAR) {
        // a clear in the cycle the bit is set leaves it set
        bool want = rel <= 0;
        if (((status >> 2) & 1) != want) env.check.error("%s: STATUS.SWAPPED %u, expected %d", label, (status >> 2) & 1, want);
      } else if (kind == COUNTER_CLEAR) {
        // the clear drops the increment of its own cycle
        uint32_t swaps = env.counter(CNT_SWAP);
        if (swaps != (rel < 0 ? 1u : 0u)) env.check.error("%s: SWAP counter %u", label, swaps);
        if (active_detect != first) env.check.error("%s: active DETECT 0x%08x", label, active_detect);
      } else {
        // a MODE write in the swap cycle never withdraws, one before it does
        uint32_t refusals = env.counter(CNT_REFUSED), swaps = env.counter(CNT_SWAP);
        if (rel < 0) {
          if (swaps != 0 || refusals != 1 || !(status & 2u) || active_detect != base)
            env.check.error("%s: %u swaps, %u refusals, STATUS 0x%x, active DETECT 0x%08x", label, swaps, refusals,
                            status, active_detect);
        } else {
          if (swaps != 1 || refusals != 0 || (status & 2u) || active_detect != first || active_mode != mode_reset)
            env.check.error("%s: %u swaps, %u refusals, STATUS 0x%x, active DETECT 0x%08x MODE 0x%08x", label, swaps,
                            refusals, status, active_detect, active_mode);
        }
        if (env.read(mode_addr) != field_insert("MODE", "CHAIN_MASK", mode_reset, 0))
          env.check.error("%s: program MODE lost the write", label);
      }
    }
  }
  note("%d meeting cases around the swap", cases);

  // STATUS.OVF CLEAR AGAINST A NEW OVERFLOW
  // With p20 held low the FIFO drops one beat every 16 cycles. A W1C in the cycle
  // of a drop leaves the bit set; one between drops clears it.
  env.reset(4);
  env.run(8);
  env.polling = false;
  env.write("CTRL", 1);
  env.demod.streams[0].pressure.hold_low = {{env.now(), env.now() + us(60)}};
  env.run(us(10));
  std::vector<int64_t> drops;
  uint32_t seen = env.scoreboard ? env.scoreboard->model().counter(CNT_OVF0) : 0;
  for (int i = 0; i < 64 && env.scoreboard; i++) {
    env.run(1);
    uint32_t count = env.scoreboard->model().counter(CNT_OVF0);
    if (count != seen) drops.push_back(env.now() - 1);
    seen = count;
  }
  if (drops.size() < 3) return fail_if_errors(env, "p20 held low but the model dropped fewer than 3 beats in 64 cycles");
  const int64_t period = drops[1] - drops[0];
  if (period != 16) env.check.error("p20 drops %lld cycles apart under a held tready", (long long)period);
  int kept = 0, cleared = 0;
  for (int round = 0; round < 6; round++) {
    int64_t next = drops.back();
    while (next < env.now() + 4) next += period;
    const bool on_drop = round % 2 == 0;
    const int64_t at = on_drop ? next : next + 5;
    transfer_at(env, at, reg("STATUS").addr, true, 0x8);
    uint32_t status = env.issue([] {
      ApbTransfer read;
      read.addr = 0x00C;
      return read;
    }())->rdata;
    bool set = (status >> 3) & 1;
    if (on_drop) {
      kept += set;
      if (!set) env.check.error("STATUS.OVF p20 cleared by a W1C in the cycle of a drop (cycle %lld)", (long long)at);
    } else {
      cleared += !set;
      if (set) env.check.error("STATUS.OVF p20 still set after a W1C between drops (cycle %lld)", (long long)at);
    }
    drops.push_back(next);
    env.run(7);
  }
  note("W1C on a drop left OVF set %d of 3, W1C between drops cleared it %d of 3", kept, cleared);
  env.demod.streams[0].pressure.hold_low.clear();
  env.run(us(2));
  return fail_if_errors(env);
}


// STREAMS
// absolute ADC time of the first beat at or after `t`, TS being a multiple of the spacing
int64_t first_at_or_after(const Env &env, int64_t t, int spacing) {
  return env.ts0() + (t - env.ts0() + spacing - 1) / spacing * spacing;
}

// beats missing from the TS sequence of the kept history after index `from`
uint64_t missing_beats(const StreamMonitor &stream, size_t from, size_t to) {
  uint64_t missing = 0;
  for (size_t i = std::max<size_t>(from, 1); i < to && i < stream.history.size(); i++) {
    int32_t step = ts_diff(stream.history[i].ts, stream.history[i - 1].ts);
    if (stream.history[i].gap && step > stream.spacing) missing += (uint64_t)(step / stream.spacing - 1);
  }
  return missing;
}

void clear_pressure(Env &env) {
  for (auto &stream : env.demod.streams) {
    stream.pressure.hold_low.clear();
    stream.pressure.pattern_period = 0;
  }
}

void pattern(StreamMonitor &stream, int64_t from, int period, int high, int phase) {
  stream.pressure.pattern_from = from;
  stream.pressure.pattern_period = period;
  stream.pressure.pattern_high = high;
  stream.pressure.pattern_phase = phase;
}

std::string test_port_streams(Env &env, Args &) {
  bring_up(env);
  for (auto &stream : env.demod.streams) stream.keep = true;
  uint32_t ovf[5];
  auto read_ovf = [&](uint32_t out[5]) {
    for (int s = 0; s < 5; s++) out[s] = env.counter(CNT_OVF0 + s);
  };

  // TREADY TOGGLING EVERY CYCLE after the FIFOs were filled, both phases against
  // the w160 beat. A beat that meets a pop of the full FIFO is kept, so nothing drops.
  int normal = 0;
  for (int round = 0; round < 2; round++) {
    wait_quiet(env, us(4), us(200));
    const int64_t fill = env.now();
    for (auto &stream : env.demod.streams) stream.pressure.hold_low = {{fill, fill + us(3)}};
    env.run(us(3));
    for (int s = 0; s < 5; s++) pattern(env.demod.streams[s], env.now(), 2, 1, (s + round) & 1);
    env.run(4);
    read_ovf(ovf);
    PacketResult result = receive(env, legacy(env, -70, env.now() + us(2), 4), us(8));
    normal += result.rx_start && result.reason == 0;
    for (int s = 0; s < 5; s++) {
      uint32_t now = env.counter(CNT_OVF0 + s);
      if (now != ovf[s])
        env.check.error("%s: %u beats dropped with tready toggling every cycle (phase %d)",
                        env.demod.streams[s].name.c_str(), now - ovf[s], (s + round) & 1);
    }
    clear_pressure(env);
  }
  if (normal != 2) env.check.error("%d of 2 packets received normally with tready toggling", normal);

  // LONG STRETCHES LOW, a different one on each stream
  wait_quiet(env, us(4), us(200));
  std::vector<size_t> mark;
  for (auto &stream : env.demod.streams) mark.push_back(stream.history.size());
  read_ovf(ovf);
  auto first = legacy(env, -70, env.now() + us(2), 6, false);
  const int64_t start = first->start, end = first->end;
  auto &streams = env.demod.streams;
  streams[1].pressure.hold_low = {{start + LATENCY - us(1), start + LATENCY + us(6)}};  // s20 over START
  streams[2].pressure.hold_low = {{end + LATENCY - us(3), end + LATENCY + us(3)}};      // p40 over tlast
  streams[3].pressure.hold_low = {{start + LATENCY - us(2), end + LATENCY + us(4)}};    // p80 over all of it
  pattern(streams[4], start, 3, 1, 0);                                                   // w160 one cycle in three
  PacketResult a = receive(env, first, us(12));
  clear_pressure(env);
  if (!a.rx || !a.rx_start || a.reason != 0) env.check.error("packet under stretches not received normally");
  int number_a = streams[0].receptions.empty() ? -1 : streams[0].receptions.back().num;
  bool lost_a = false;
  for (const auto &lost : streams[3].lost) lost_a |= lost.num == number_a && lost.ts > start && lost.gap;
  if (!lost_a) env.check.error("p80: reception %d held low from before its lock to after its close not lost whole", number_a);
  if (!streams[1].receptions.empty() && !streams[1].receptions.back().start_gap)
    env.check.error("s20: START of a reception under a stretch without GAP");
  if (!streams[2].receptions.empty() && !streams[2].receptions.back().last_gap)
    env.check.error("p40: tlast of a reception under a stretch without GAP");

  // p20 low from before the lock to after the SIG timeout: lost whole there, aborted elsewhere
  wait_quiet(env, us(4), us(300));
  uint32_t timeouts = env.counter(CNT_TIMEOUT);
  auto second = legacy(env, -70, env.now() + us(2), 20, false);
  streams[0].pressure.hold_low = {{second->start + LATENCY - us(2), second->start + LATENCY + us(45)}};
  PacketResult b = receive(env, second, us(12));
  clear_pressure(env);
  if (!b.rx || b.rx_start) env.check.error("packet hidden from p20: lock %d rx_start %d", b.rx != nullptr, b.rx_start);
  if (env.counter(CNT_TIMEOUT) != timeouts + 1) env.check.error("packet hidden from p20 did not time out once");
  int number_b = streams[1].receptions.empty() ? -1 : streams[1].receptions.back().num;
  bool lost_b = false;
  for (const auto &lost : streams[0].lost) lost_b |= lost.num == number_b && lost.ts > second->start && lost.gap;
  if (!lost_b) env.check.error("p20: reception %d hidden by the stretch not lost whole", number_b);
  for (int s = 1; s < 5; s++)
    if (streams[s].receptions.empty() || !streams[s].receptions.back().abort)
      env.check.error("%s: timed-out reception without an ABORT tlast", streams[s].name.c_str());
  wait_quiet(env, us(4), us(400));

  // each OVF counter is the number of beats missing from its TS sequence
  uint32_t status = env.read("STATUS");
  for (int s = 0; s < 5; s++) {
    uint64_t missing = missing_beats(streams[s], mark[s], streams[s].history.size());
    uint32_t counted = env.counter(CNT_OVF0 + s) - ovf[s];
    note("%s: %u beats dropped, %llu missing from the TS sequence", streams[s].name.c_str(), counted,
         (unsigned long long)missing);
    if (counted != missing) env.check.error("%s: OVF counted %u, %llu beats missing", streams[s].name.c_str(), counted, (unsigned long long)missing);
    if (!((status >> (3 + s)) & 1)) env.check.error("%s: STATUS.OVF not set after drops", streams[s].name.c_str());
  }
  env.write("STATUS", 0xf8);
  if (env.read("STATUS") & 0xf8) env.check.error("STATUS.OVF not cleared with every stream flowing");

  // ENABLE LOW for 2, 40, 600 and 2000 cycles with the streams flowing
  const int lows[4] = {2, 40, 600, 2000};
  for (int low : lows) {
    wait_quiet(env, us(4), us(300));
    read_ovf(ovf);
    std::vector<size_t> before;
    for (auto &stream : streams) {
      before.push_back(stream.history.size());
      stream.allow_jump = true;
      stream.jump_until = INT64_MAX;
    }
    ApbTransfer off;
    off.addr = 0x008;
    off.write = true;
    off.data = 0;
    const int64_t d = env.issue(off)->access_cycle + 1;
    env.run(std::max(0, low - 2));
    ApbTransfer on = off;
    on.data = 1;
    const int64_t e = env.issue(on)->access_cycle + 1;
    for (auto &stream : streams) stream.jump_until = e;
    env.run(LATENCY + us(3));
    for (int s = 0; s < 5; s++) {
      const StreamMonitor &stream = streams[s];
      int64_t last_before = -1, first_after = -1;
      for (size_t i = before[s]; i < stream.history.size(); i++) {
        int64_t ts = env.abs_of_ts(stream.history[i].ts);
        if (i > before[s]) {
          int64_t prev = env.abs_of_ts(stream.history[i - 1].ts);
          if (ts - prev != stream.spacing) {
            last_before = prev;
            first_after = ts;
            break;
          }
        }
      }
      // d and e are the first cycles with ENABLE low and high again; one cycle either way is left to the model
      const int64_t want_last = first_at_or_after(env, d, stream.spacing), want_first = first_at_or_after(env, e, stream.spacing);
      if (last_before < 0) {
        if (want_first - want_last > stream.spacing)
          env.check.error("%s: ENABLE low %lld cycles without a TS jump", stream.name.c_str(), (long long)(e - d));
        continue;
      }
      if (last_before < d - 1 || last_before >= d + stream.spacing)
        env.check.error("%s: last beat before ENABLE fell at %lld has TS %lld", stream.name.c_str(), (long long)d,
                        (long long)last_before);
      if (first_after < e - 1 || first_after >= e + stream.spacing)
        env.check.error("%s: first beat after ENABLE rose at %lld has TS %lld", stream.name.c_str(), (long long)e,
                        (long long)first_after);
    }
    for (int s = 0; s < 5; s++)
      if (env.counter(CNT_OVF0 + s) != ovf[s]) env.check.error("%s: beats counted as dropped across ENABLE low", streams[s].name.c_str());
  }

  // ENABLE LOW IN RX_HOLD with w160 taking one beat in three
  wait_quiet(env, us(4), us(300));
  auto third = legacy(env, -70, env.now() + us(2), 30, false);
  env.transmit(third);
  pattern(streams[4], env.now(), 3, 1, 1);
  if (!wait_state(env, [](int st) { return st == ST_RX_HOLD; }, us(80))) env.check.error("RX_HOLD not reached");
  env.run(us(2));
  env.enable(false);
  env.run(40);
  env.enable(true);
  env.run_until([&] { return env.now() > third->end + us(10); }, us(400));
  clear_pressure(env);
  if (env.mac.packets.empty() || env.mac.packets.back().reason != 5)
    env.check.error("ENABLE low in RX_HOLD: rx_end reason %d", env.mac.packets.empty() ? -1 : env.mac.packets.back().reason);
  env.reconcile();

  // RELOCK ON A DROPPED BEAT: every stream but p20 held low around the first LTF beat
  wait_quiet(env, us(4), us(400));
  PpduSpec vht_spec;
  vht_spec.format = FMT_VHT;
  vht_spec.power_dbm = -68;
  vht_spec.data_symbols = 4;
  auto vht = std::make_shared<Ppdu>(env.gen.ofdm(vht_spec, env.channel, env.now() + us(2)));
  const uint32_t late = env.counter(CNT_LATE_RELOCK);
  for (int s = 1; s < 5; s++) streams[s].pressure.hold_low = {{vht->ltf2 + LATENCY - us(1), vht->ltf2 + LATENCY + us(1)}};
  PacketResult relock = receive(env, vht, us(10));
  clear_pressure(env);
  if (!relock.rx_start || relock.reason != 0 || env.counter(CNT_LATE_RELOCK) != late)
    env.check.error("VHT packet under the relock hold not received normally on time");
  for (int s = 0; s < 5; s++) {
    const StreamReception &rx = streams[s].receptions.back();
    const int64_t want = first_at_or_after(env, vht->ltf2, streams[s].spacing);
    if (s == 0 && rx.relock_ts != want)
      env.check.error("p20: RELOCK at TS %lld, first LTF beat %lld", (long long)rx.relock_ts, (long long)want);
    if (s > 0 && (rx.relock_ts <= want || rx.relock_ts > vht->ltf2 + us(1) + streams[s].spacing))
      env.check.error("%s: RELOCK at TS %lld, the first LTF beat %lld was dropped and the hold ended at TS %lld",
                      streams[s].name.c_str(), (long long)rx.relock_ts, (long long)want, (long long)(vht->ltf2 + us(1)));
  }

  // SWAP OF THE CHAIN MASK with p20 toggling and w160 one beat in three
  wait_quiet(env, us(4), us(400));
  for (int s = 0; s < 5; s++) pattern(streams[s], env.now(), s == 4 ? 3 : 2, 1, 0);
  std::vector<size_t> at_swap;
  for (auto &stream : streams) at_swap.push_back(stream.history.size());
  env.configure([&] { env.write("MODE", mode_of(0x5, 0, 0, 0)); });
  const int64_t swap = model_swap_cycle(env);
  env.run(LATENCY + us(4));
  clear_pressure(env);
  for (int s = 0; s < 5; s++) {
    const StreamMonitor &stream = streams[s];
    int zero_checked = 0;
    for (size_t i = at_swap[s]; i < stream.history.size(); i++) {
      const Beat &beat = stream.history[i];
      if (env.abs_of_ts(beat.ts) + LATENCY <= swap + 2) continue;
      zero_checked++;
      if (beat.lane[1] || beat.lane[3]) {
        env.check.error("%s: lane of a masked chain nonzero at TS %u after the swap", stream.name.c_str(), beat.ts);
        break;
      }
    }
    if (!zero_checked) env.check.error("%s: no beat after the swap", stream.name.c_str());
  }
  PacketResult c = receive(env, legacy(env, -70, env.now() + us(2), 4), us(8));
  if (!c.rx_start || c.reason != 0) env.check.error("no normal reception after the mask swap");
  return fail_if_errors(env);
}


// RFIC GAIN PORT
struct StrobeGroup {
  int64_t cycle;
  uint8_t chains = 0;
  int index[4] = {-1, -1, -1, -1}, lna[4] = {-1, -1, -1, -1};
};

std::vector<StrobeGroup> strobe_groups(const Env &env, size_t from) {
  std::vector<StrobeGroup> groups;
  for (size_t i = from; i < env.strobes.size(); i++) {
    const Strobe &strobe = env.strobes[i];
    if (groups.empty() || groups.back().cycle != strobe.cycle) {
      groups.push_back(StrobeGroup());
      groups.back().cycle = strobe.cycle;
    }
    StrobeGroup &group = groups.back();
    group.chains |= (uint8_t)(1u << strobe.chain);
    group.index[strobe.chain] = strobe.index;
    group.lna[strobe.chain] = strobe.lna;
  }
  return groups;
}

struct RficCase {
  const char *name;
  int mask, settle;
  int step_index[4], step_lna[4];
  int ta;  // q-dB, 1 keeps the reset value
  double dbm;
  int expect_index, expect_lna;  // fine write wanted on every active chain, -1 none
};

std::string test_port_rfic(Env &env, Args &args) {
  const bool settle0 = args.number("settle0", 0) != 0;
  const RficCase all[] = {
      {"settle 0, +5 dBm", 0xb, 0, {30, 15, 0, 0}, {3, 2, 1, 0}, 1, 5, -1, -1},
      {"settle 1023, -40 dBm", 0xf, 1023, {30, 15, 0, 0}, {3, 2, 1, 0}, 1, -40, -1, -1},
      {"settle 1023, +5 dBm", 0x9, 1023, {30, 15, 0, 0}, {3, 2, 1, 0}, 1, 5, -1, -1},
      {"LNA only, index only, neither", 0x5, 64, {40, 40, 10, 10}, {3, 1, 1, 1}, 1, 5, -1, -1},
      {"fine index at the top", 0xe, 64, {30, 15, 0, 0}, {3, 2, 1, 0}, 2047, -70, 127, 3},
      {"fine index at 0", 0x7, 64, {30, 15, 0, 0}, {3, 2, 1, 0}, -2048, -70, 0, 0},
      {"fine write moves the LNA from 1 to 3", 0x3, 64, {60, 15, 0, 0}, {1, 2, 1, 0}, 2047, -70, 127, 3},
      {"fine write per chain, multipath", 0xd, 64, {30, 15, 0, 0}, {3, 2, 1, 0}, 1, -60, -1, -1},
  };
  std::vector<RficCase> cases;
  for (const RficCase &c : all)
    if ((c.settle == 0) == settle0) cases.push_back(c);
  const int short_win = (int)field_value("WINDOW", "SHORT_WIN", reg("WINDOW").reset_value());
  for (const RficCase &c : cases) {
    env.rfic.settle_cycles = c.settle;
    bring_up(env, [&] {
      env.write("MODE", mode_of(c.mask, 0, 0, 0));
      env.write("RFIC", (uint32_t)c.settle);
      for (int s = 0; s < 4; s++) env.write("STEP" + std::to_string(s), (uint32_t)(c.step_index[s] | c.step_lna[s] << 8));
      if (c.ta != 1) env.write("TARGET", field_insert("TARGET", "TA", reg("TARGET").reset_value(), (uint32_t)c.ta));
    });
    const int clip_win = (int)field_value("ADC", "CLIP_WIN", reg("ADC").reset_value());
    const size_t from = env.strobes.size();
    const int64_t begin = env.now();
    const uint32_t index_word = env.dut->rfic_gain_index, lna_word = env.dut->rfic_lna_state;
    const bool per_chain = std::string(c.name).find("per chain") != std::string::npos;
    auto ppdu = legacy(env, c.dbm, env.now() + us(2), 3, per_chain);
    if (per_chain) {
      // chains 2 and 3 6 dB above and 5 dB below the others, so each takes its own fine index
      const float scale[4] = {1.0f, 1.0f, 2.0f, 0.5623f};
      for (int n = 0; n < 4; n++)
        for (auto &sample : ppdu->wave.chain[n]) sample *= scale[n];
    }
    receive(env, ppdu, us(30));
    std::vector<StrobeGroup> groups = strobe_groups(env, from);

    // every write of one step in one cycle, never on a masked chain
    int coarse = 0, fine_hits = 0;
    std::vector<std::pair<int, int>> coarse_values;
    int64_t previous = -1, previous_coarse = -1;
    for (const StrobeGroup &group : groups) {
      if (env.verbose)
        note("%s: strobe %lld chains 0x%x chain words %d/%d %d/%d %d/%d %d/%d", c.name, (long long)group.cycle,
             group.chains, group.index[0], group.lna[0], group.index[1], group.lna[1], group.index[2], group.lna[2],
             group.index[3], group.lna[3]);
      if (group.chains & ~c.mask) env.check.error("%s: strobe on a masked chain at cycle %lld (chains 0x%x)", c.name, (long long)group.cycle, group.chains);
      int step = -1;
      for (int s = 0; s < 4; s++) {
        bool all = group.chains == c.mask;
        for (int n = 0; n < 4 && all; n++)
          if ((c.mask >> n) & 1) all = group.index[n] == c.step_index[s] && group.lna[n] == c.step_lna[s];
        if (all && step < 0) step = s;
      }
      bool is_coarse = step > 0;
      if (previous >= 0 && group.cycle - previous < std::max(c.settle, 1))
        env.check.error("%s: strobes %lld cycles apart, inside the settle of %d", c.name, (long long)(group.cycle - previous), c.settle);
      // A fine write is computed on a short window taken at the gain in force, so
      // it follows the previous write by its settle and one whole short window.
      const int64_t fine_gap = std::max(c.settle, 1) + 16 * short_win;
      if (step < 0 && previous >= 0 && group.cycle - previous < fine_gap)
        env.check.error("%s: fine write at cycle %lld only %lld cycles after the write before it, settle and short window are %lld",
                        c.name, (long long)group.cycle, (long long)(group.cycle - previous), (long long)fine_gap);
      if (is_coarse) {
        coarse++;
        coarse_values.push_back({group.index[__builtin_ctz(c.mask)], group.lna[__builtin_ctz(c.mask)]});
        if (previous_coarse >= 0 && group.cycle - previous_coarse < std::max(c.settle, 1) + clip_win)
          env.check.error("%s: coarse strobes %lld cycles apart, settle %d and clip window %d", c.name,
                          (long long)(group.cycle - previous_coarse), c.settle, clip_win);
        previous_coarse = group.cycle;
      }
      if (c.expect_index >= 0 && group.chains == c.mask) {
        bool hit = true;
        for (int n = 0; n < 4; n++)
          if ((c.mask >> n) & 1) hit = hit && group.index[n] == c.expect_index && group.lna[n] == c.expect_lna;
        fine_hits += hit;
      }
      previous = group.cycle;
    }
    // masked chains hold the word they had at the swap
    for (int n = 0; n < 4; n++) {
      if ((c.mask >> n) & 1) continue;
      uint32_t index = (env.dut->rfic_gain_index >> (7 * n)) & 0x7f, lna = (env.dut->rfic_lna_state >> (2 * n)) & 3;
      if (index != ((index_word >> (7 * n)) & 0x7f) || lna != ((lna_word >> (2 * n)) & 3))
        env.check.error("%s: masked chain %d moved to index %u LNA %u", c.name, n, index, lna);
    }
    if (c.dbm >= 5) {
      std::vector<std::pair<int, int>> wanted = {{c.step_index[1], c.step_lna[1]}, {c.step_index[2], c.step_lna[2]}};
      if (coarse_values.size() < 2 || std::vector<std::pair<int, int>>(coarse_values.begin(), coarse_values.begin() + 2) != wanted)
        env.check.error("%s: %zu coarse writes, the first two not steps 1 and 2", c.name, coarse_values.size());
    }
    if (per_chain) {
      std::set<int> indexes;
      for (const StrobeGroup &group : groups)
        if (group.cycle < ppdu->end)
          for (int n = 0; n < 4; n++)
            if ((c.mask >> n) & 1 && group.index[n] >= 0) indexes.insert(group.index[n]);
      if (indexes.size() < 3) env.check.error("%s: %zu distinct fine indexes, the chains differ by 5 and 6 dB", c.name, indexes.size());
    }
    if (c.expect_index >= 0 && !fine_hits)
      env.check.error("%s: no fine write of index %d LNA %d on every active chain", c.name, c.expect_index, c.expect_lna);
    note("%s: %zu strobe cycles from %lld, %d coarse", c.name, groups.size(), (long long)begin, coarse);
  }
  env.rfic.settle_cycles = 64;
  return fail_if_errors(env);
}

// CCA OUTPUTS ACROSS SWAPS AND ENABLE LOW
struct CcaWord {
  int primary, bitmap, sec20, sec40, sec80;
  bool operator==(const CcaWord &o) const {
    return primary == o.primary && bitmap == o.bitmap && sec20 == o.sec20 && sec40 == o.sec40 && sec80 == o.sec80;
  }
};

CcaWord cca_at(const Env &env, int64_t cycle) {
  CcaWord word{1, 0, 0, 0, 0};
  for (const CcaEvent &event : env.mac.cca) {
    if (event.cycle > cycle) break;
    word = {event.primary, event.bitmap, event.sec20, event.sec40, event.sec80};
  }
  return word;
}

std::string cca_text(const CcaWord &w) {
  char text[64];
  std::snprintf(text, sizeof text, "primary %d bitmap 0x%02x sec %d%d%d", w.primary, w.bitmap, w.sec80, w.sec40, w.sec20);
  return text;
}

// every cycle of [from, to] reads `want`
void expect_cca(Env &env, int64_t from, int64_t to, const CcaWord &want, const char *what) {
  if (!(cca_at(env, from) == want))
    env.check.error("%s: CCA %s at cycle %lld, expected %s", what, cca_text(cca_at(env, from)).c_str(), (long long)from,
                    cca_text(want).c_str());
  for (const CcaEvent &event : env.mac.cca)
    if (event.cycle > from && event.cycle <= to) {
      CcaWord seen{event.primary, event.bitmap, event.sec20, event.sec40, event.sec80};
      if (!(seen == want))
        env.check.error("%s: CCA %s at cycle %lld inside %lld..%lld, expected %s", what, cca_text(seen).c_str(),
                        (long long)event.cycle, (long long)from, (long long)to, cca_text(want).c_str());
    }
}

CcaWord forced_busy(int bw) { return {1, (1 << (1 << bw)) - 1, bw >= 1, bw >= 2, bw >= 3}; }

// the ED rule on subchannels that hold a signal, every other one at noise
CcaWord cca_of(int bw, int primary, const std::set<int> &busy) {
  CcaWord word{0, 0, 0, 0, 0};
  const int subs = 1 << bw;
  for (int k : busy)
    if (k < subs) word.bitmap |= 1 << k;
  auto any = [&](int lo, int count) {
    for (int k = lo; k < lo + count; k++)
      if ((word.bitmap >> k) & 1) return 1;
    return 0;
  };
  word.primary = (word.bitmap >> primary) & 1;
  if (bw >= 1) word.sec20 = any(primary ^ 1, 1);
  if (bw >= 2) word.sec40 = any((primary & ~1) ^ 2, 2);
  if (bw >= 3) word.sec80 = any((primary & ~3) ^ 4, 4);
  return word;
}

std::string test_port_cca(Env &env, Args &) {
  // two steady signals at +30 and +50 MHz, -72 dBm a chain, far from clipping at step 0
  const double freqs[2] = {30e6, 50e6};
  const int64_t length_us = 700;
  OperatingChannel wide;
  wide.bw = 3;
  env.reset(4);
  env.run(4);
  for (int sub : {5, 6}) env.transmit(env.gen.wander(wide, sub, std::vector<double>((size_t)length_us, -72.0), env.now()));
  env.enable(true);
  const int thresh = -78 * 4;
  struct Config { int bw, primary; } configs[] = {{3, 0}, {1, 1}, {2, 1}, {0, 0}, {3, 7}, {2, 3}};
  const int64_t window = 40 * 32, refill = window - 2 * 32, settled = 2560 + window + us(2);
  for (const Config &config : configs) {
    std::set<int> busy;
    const int width = 20 << config.bw;
    for (double f : freqs) {
      double k = (f / 1e6 + width / 2.0 - 10.0) / 20.0;
      if (k >= 0 && k < (1 << config.bw) && std::fabs(k - std::round(k)) < 1e-9) busy.insert((int)std::lround(k));
    }
    if (busy.count(config.primary)) continue;
    env.channel.bw = config.bw;
    env.channel.primary = config.primary;
    env.configure([&] {
      env.write("MODE", mode_of(0xf, config.bw, 1, config.primary));
      env.write("CCA_ED", field_insert("CCA_ED", "ED_THRESH", reg("CCA_ED").reset_value(), (uint32_t)thresh));
      env.write("CCA_SEC", (uint32_t)((thresh & 0xfff) | (thresh & 0xfff) << 16));
      env.write("CCA_SEC80", (uint32_t)(thresh & 0xfff));
    });
    const int64_t swap = model_swap_cycle(env);
    char label[64];
    std::snprintf(label, sizeof label, "%d MHz primary %d", width, config.primary);
    const CcaWord truth = cca_of(config.bw, config.primary, busy);
    env.run_until([&] { return env.now() > swap + settled + us(3); }, us(40));
    expect_cca(env, swap + 2, swap + refill, forced_busy(config.bw), (std::string(label) + ", refill after the swap").c_str());
    expect_cca(env, swap + settled, swap + settled + us(3), truth, (std::string(label) + ", after the refill").c_str());

    // ENABLE low for 5 us, then the refill again
    // enable() returns in the first cycle with the new ENABLE
    env.enable(false);
    const int64_t fall = env.now();
    env.run(us(5));
    env.enable(true);
    const int64_t rise = env.now();
    env.run(settled + us(3));
    expect_cca(env, fall + 2, rise, forced_busy(config.bw), (std::string(label) + ", ENABLE low").c_str());
    expect_cca(env, rise + 2, rise + refill, forced_busy(config.bw), (std::string(label) + ", refill after ENABLE").c_str());
    expect_cca(env, rise + settled, rise + settled + us(3), truth, (std::string(label) + ", after the ENABLE refill").c_str());
    note("%s: busy subchannels 0x%02x, %s", label, truth.bitmap, cca_text(truth).c_str());
  }
  if (env.counter(CNT_DETECT) || env.counter(CNT_RISE) || !env.enables.empty())
    env.check.error("detect, rise or lock on the steady neighbours");
  return fail_if_errors(env);
}

// ADC INPUT
struct AdcAction {
  int64_t from, to;  // absolute cycles, to exclusive
  int chain;
  enum Kind { INVALID, INVALID_FULL, CLIP_I_HIGH, CLIP_Q_LOW, CLIP_BOTH } kind;
};

std::string test_port_adc(Env &env, Args &) {
  std::vector<AdcAction> actions;
  env.adc_override = [&](int64_t now, int chain, int &i, int &q, bool &valid) {
    for (const AdcAction &action : actions) {
      if (action.chain != chain || now < action.from || now >= action.to) continue;
      switch (action.kind) {
        case AdcAction::INVALID: valid = false; break;
        case AdcAction::INVALID_FULL: valid = false; i = -2048; q = 2047; break;
        case AdcAction::CLIP_I_HIGH: i = 2047; break;
        case AdcAction::CLIP_Q_LOW: q = -2048; break;
        case AdcAction::CLIP_BOTH: i = -2048; q = -2048; break;
      }
    }
  };
  // Three full-scale samples raise a 0.8 us window of noise by about 5 dB, so the
  // rise threshold is moved out of the way of the clip probes.
  bring_up(env, [&] {
    env.write("MODE", mode_of(0x7, 0, 0, 0));
    env.write("DETECT", field_insert("DETECT", "RISE_THRESH", reg("DETECT").reset_value(), 80));
  });
  std::mt19937_64 &rng = env.gen.rng();
  auto snapshot = [&](uint32_t clips[4], uint32_t invalid[4], uint64_t env_clips[4], uint64_t env_invalid[4]) {
    env.run(200);
    for (int n = 0; n < 4; n++) {
      env_clips[n] = env.adc.clips[n];
      env_invalid[n] = env.adc.invalid[n];
      clips[n] = env.counter(CNT_CLIP0 + n);
      invalid[n] = env.counter(CNT_INVALID0 + n);
    }
  };
  auto compare = [&](const char *phase, const uint32_t c0[4], const uint32_t i0[4], const uint64_t e0[4], const uint64_t v0[4]) {
    uint32_t c1[4], i1[4];
    uint64_t e1[4], v1[4];
    snapshot(c1, i1, e1, v1);
    for (int n = 0; n < 4; n++) {
      if (c1[n] - c0[n] != e1[n] - e0[n])
        env.check.error("%s: CLIP%d counted %u, %llu clipped valid samples driven", phase, n, c1[n] - c0[n],
                        (unsigned long long)(e1[n] - e0[n]));
      if (i1[n] - i0[n] != v1[n] - v0[n])
        env.check.error("%s: ADC_INVALID%d counted %u, %llu invalid cycles driven", phase, n, i1[n] - i0[n],
                        (unsigned long long)(v1[n] - v0[n]));
      note("%s: chain %d %u clips, %u invalid", phase, n, c1[n] - c0[n], i1[n] - i0[n]);
    }
  };
  uint32_t clips[4], invalid[4];
  uint64_t env_clips[4], env_invalid[4];

  // LISTEN: single invalid cycles, stretches, clips on the masked chain, three clips on chain 0
  snapshot(clips, invalid, env_clips, env_invalid);
  const uint32_t sat = env.counter(CNT_SAT);
  size_t strobes = env.strobes.size();
  int64_t t = env.now() + 100;
  for (int k = 0; k < 60; k++) {
    int64_t at = t + (int64_t)(rng() % us(50));
    actions.push_back({at, at + 1, 1, k % 3 ? AdcAction::INVALID : AdcAction::INVALID_FULL});
  }
  actions.push_back({t + us(10), t + us(11), 2, AdcAction::INVALID});
  actions.push_back({t + us(30), t + us(30.3), 2, AdcAction::INVALID_FULL});
  actions.push_back({t + us(5), t + us(5) + 50, 3, AdcAction::CLIP_I_HIGH});
  actions.push_back({t + us(20), t + us(20) + 50, 3, AdcAction::CLIP_Q_LOW});
  actions.push_back({t + us(40), t + us(40) + 1, 3, AdcAction::CLIP_BOTH});
  for (int k = 0; k < 3; k++) actions.push_back({t + us(45) + 4 * k, t + us(45) + 4 * k + 1, 0, AdcAction::CLIP_I_HIGH});
  env.run(us(52));
  compare("LISTEN, chain 3 masked", clips, invalid, env_clips, env_invalid);
  if (env.counter(CNT_SAT) != sat) env.check.error("saturation from a masked chain or from 3 clips in a window");
  if (env.strobes.size() != strobes)
    env.check.error("gain strobe without saturation (DETECT %u RISE %u, first strobe at %lld, phase from %lld)",
                    env.counter(CNT_DETECT), env.counter(CNT_RISE), (long long)env.strobes[strobes].cycle, (long long)t);
  if (!env.enables.empty()) env.check.error("lock on invalid or clipped samples");
  actions.clear();

  // every chain active: four clips in one window on chain 0, then a burst on chain 3
  env.configure([&] { env.write("MODE", mode_of(0xf, 0, 0, 0)); });
  wait_quiet(env, 2560 + us(5), us(200));
  for (int round = 0; round < 2; round++) {
    snapshot(clips, invalid, env_clips, env_invalid);
    uint32_t before = env.counter(CNT_SAT);
    strobes = env.strobes.size();
    t = env.now() + 20;
    if (round == 0)
      for (int k = 0; k < 4; k++) actions.push_back({t + 4 * k, t + 4 * k + 1, 0, AdcAction::CLIP_I_HIGH});
    else
      actions.push_back({t, t + 40, 3, AdcAction::CLIP_Q_LOW});
    env.run(200);
    const char *what = round == 0 ? "four clips on chain 0" : "a burst on chain 3";
    if (env.counter(CNT_SAT) != before + 1) env.check.error("%s: SAT counted %u times", what, env.counter(CNT_SAT) - before);
    std::vector<StrobeGroup> groups = strobe_groups(env, strobes);
    if (groups.empty() || groups[0].chains != 0xf || groups[0].index[0] != 15 || groups[0].lna[0] != 2)
      env.check.error("%s: coarse step 1 not written on every chain in one cycle", what);
    actions.clear();
    compare(what, clips, invalid, env_clips, env_invalid);
    wait_quiet(env, us(6), us(300));
  }

  // valid low inside a packet on chains 0 and 2
  snapshot(clips, invalid, env_clips, env_invalid);
  auto ppdu = legacy(env, -65, env.now() + us(2), 8, false);
  for (int64_t at = ppdu->start + us(25); at < ppdu->start + us(45); at += 97) actions.push_back({at, at + 1, 0, AdcAction::INVALID});
  actions.push_back({ppdu->start + us(30), ppdu->start + us(31), 2, AdcAction::INVALID});
  PacketResult result = receive(env, ppdu, us(10));
  if (!result.rx_start || result.reason != 0) env.check.error("packet with invalid samples in its data not received normally");
  actions.clear();
  compare("packet", clips, invalid, env_clips, env_invalid);

  // a full-scale burst on chain 1 in RX_HOLD: relock is digital, so no strobe and a normal end
  wait_quiet(env, us(6), us(300));
  snapshot(clips, invalid, env_clips, env_invalid);
  auto held = legacy(env, -65, env.now() + us(2), 12, false);
  actions.push_back({held->start + us(40), held->start + us(40) + 40, 1, AdcAction::CLIP_BOTH});
  strobes = env.strobes.size();
  PacketResult hold = receive(env, held, us(10));
  if (!hold.rx_start || hold.reason != 0) env.check.error("packet with a clip burst in RX_HOLD not received normally");
  for (size_t i = strobes; i < env.strobes.size(); i++)
    if (hold.rx && env.strobes[i].cycle >= hold.rx->t0 && env.strobes[i].cycle < held->end)
      env.check.error("gain strobe at cycle %lld inside the reception", (long long)env.strobes[i].cycle);
  actions.clear();
  compare("clip burst in RX_HOLD", clips, invalid, env_clips, env_invalid);
  env.adc_override = nullptr;
  return fail_if_errors(env);
}

// CONFIGURATION FIELDS AT THE ENDS OF THEIR RANGES
uint32_t extreme_value(const Field &field, bool high) {
  static const std::set<std::string> signed_fields = {"CAL", "DET_THRESH", "RISE_THRESH", "LOSS_THRESH", "NBR_MARGIN",
                                                      "TA", "TD", "ED_THRESH", "S20_THRESH", "S40_THRESH",
                                                      "S80_THRESH", "OBSS_THRESH"};
  static const std::map<std::string, std::pair<int, int>> ranges = {
      {"CLIP_WIN", {1, 255}}, {"SHORT_WIN", {4, 32}}, {"LONG_WIN", {8, 63}}};
  const uint32_t ones = field.width == 32 ? 0xffffffffu : (1u << field.width) - 1;
  uint32_t value = high ? ones : 0;
  if (signed_fields.count(field.name)) value = high ? ones >> 1 : (ones >> 1) + 1;
  auto range = ranges.find(field.name);
  if (range != ranges.end()) value = (uint32_t)(high ? range->second.second : range->second.first);
  return value;
}

// Fields with a range in the map take its ends, signed dB fields their most
// negative or most positive code, and every other field all zeros or all ones.
std::string test_port_fields(Env &env, Args &args) {
  const bool high = args.number("high", 0) != 0;
  std::map<std::string, uint32_t> words;
  for (const Register &entry : register_map()) {
    if (!entry.shadowed) continue;
    uint32_t word = 0;
    for (const Field &field : entry.fields)
      if (field.access == Access::RW) word |= (extreme_value(field, high) << field.lsb) & field.mask();
    words[entry.name] = word;
  }
  // MODE stays valid: one chain at 20 MHz in 2.4 GHz, or every chain at 160 MHz primary 7
  words["MODE"] = high ? reg("MODE").mask(Access::RW) : mode_of(0x1, 0, 0, 0) & ~reg("MODE").field("DSSS_EN")->mask();
  env.channel.bw = high ? 3 : 0;
  env.channel.primary = high ? 7 : 0;
  env.reset(4);
  env.run(4);
  for (const auto &word : words) env.write(word.first, word.second);
  env.commit();
  env.enable(true);
  env.run_until([&] { return model_swap_cycle(env) >= 0; }, us(60));
  env.run(us(2));
  if (model_swap_cycle(env) < 0 || !(env.read("STATUS") & 4u)) return fail_if_errors(env, "no swap of the extreme configuration");
  for (const auto &word : words) {
    uint32_t active = env.read(reg(word.first).addr + 0x200);
    if (active != word.second) env.check.error("active %s reads 0x%08x, written 0x%08x", word.first.c_str(), active, word.second);
  }

  // noise, a packet at each end of the range and a DSSS packet, every port against the model
  env.run(us(30));
  for (double dbm : {-70.0, 5.0}) {
    receive(env, legacy(env, dbm, env.now() + us(2), 4, true, env.channel.bw), us(30));
    env.run(us(20));
  }
  PpduSpec spec;
  spec.format = FMT_DSSS;
  spec.power_dbm = -60;
  spec.data_symbols = 4;
  receive(env, std::make_shared<Ppdu>(env.gen.dsss(spec, env.channel, env.now() + us(2))), us(20));
  std::set<int> visited;
  for (const StatusSample &sample : env.trace) visited.insert((int)(sample.value & 15));
  std::string states;
  for (int state : visited) states += std::string(" ") + state_name(state);
  note("states visited:%s", states.c_str());
  note("fields at their %s ends: %zu swaps, %zu locks, %zu rx_start, state %s", high ? "upper" : "lower",
       (size_t)env.counter(CNT_SWAP), env.enables.size(), env.mac.packets.size(), state_name(env.read("RX_STATUS") & 15));
  return fail_if_errors(env);
}


// COMMIT WHILE BUSY: the swap waits for LISTEN or IGNORE with every tlast in its FIFO
std::string test_port_commit_busy(Env &env, Args &) {
  struct Case {
    const char *what;
    int state;
    double dbm;
    bool sig_fail;
  } cases[] = {
      {"COARSE", ST_COARSE, 5, false},
      {"FINE", ST_FINE, -70, false},
      {"OFDM_SIG", ST_OFDM_SIG, -70, false},
      {"IGNORE", ST_IGNORE, -70, true},
  };
  bring_up(env);
  int value = -330;
  for (const Case &c : cases) {
    wait_quiet(env, us(6), us(400));
    const uint32_t swaps = env.counter(CNT_SWAP);
    const uint32_t old_detect = env.read(reg("DETECT").addr + 0x200);
    const uint32_t detect = field_insert("DETECT", "DET_THRESH", reg("DETECT").reset_value(), (uint32_t)value);
    value += 2;
    env.write("DETECT", detect);
    auto ppdu = legacy(env, c.dbm, env.now() + us(2), c.sig_fail ? 30 : 6, false);
    if (c.sig_fail) ppdu->reports[0].ok = false;
    env.transmit(ppdu);
    if (!wait_state(env, [&](int st) { return st == c.state; }, us(80))) {
      env.check.error("%s: state not reached", c.what);
      continue;
    }
    const int64_t before = model_swap_cycle(env);
    env.commit();
    const int64_t commit_cycle = env.now() - 1;
    if (env.read(reg("DETECT").addr + 0x200) != old_detect) env.check.error("%s: active DETECT changed at the commit", c.what);
    const uint32_t status = env.read("STATUS");
    if (!(status & 1u) && model_swap_cycle(env) == before) env.check.error("%s: commit not pending, STATUS 0x%x", c.what, status);
    env.run_until([&] { return model_swap_cycle(env) != before; }, us(400));
    const int64_t swap = model_swap_cycle(env);
    if (swap == before) {
      env.check.error("%s: no swap after the commit", c.what);
      continue;
    }
    // the trace holds every change of RX_STATUS seen by the back-to-back poll
    const int state = env.state_at(swap);
    if (state != ST_LISTEN && state != ST_IGNORE)
      env.check.error("%s: swap at cycle %lld in state %s", c.what, (long long)swap, state_name(state));
    for (auto &stream : env.demod.streams) {
      if (stream.open()) {
        env.check.error("%s: %s reception open at the swap", c.what, stream.name.c_str());
        continue;
      }
      if (!stream.receptions.empty() && stream.receptions.back().last_ts > commit_cycle - us(60) &&
          swap + 1 < stream.receptions.back().last_ts + LATENCY - 1)
        env.check.error("%s: swap at %lld before the %s tlast (TS %lld) entered its FIFO", c.what, (long long)swap,
                        stream.name.c_str(), (long long)stream.receptions.back().last_ts);
    }
    env.run_until([&] { return env.now() > ppdu->end + us(10); }, us(400));
    if (env.read(reg("DETECT").addr + 0x200) != detect) env.check.error("%s: active DETECT not swapped", c.what);
    if (env.counter(CNT_SWAP) != swaps + 1) env.check.error("%s: %u swaps for one commit", c.what, env.counter(CNT_SWAP) - swaps);
    note("%s: commit at %lld, swap at %lld in %s, PPDU end %lld", c.what, (long long)commit_cycle, (long long)swap,
         state_name(state), (long long)ppdu->end);
  }
  return fail_if_errors(env);
}


// One field at a time at an end of its range, the others at reset, with a packet
// at the defaults' working level. The reference model judges every port.
std::string test_port_field_each(Env &env, Args &args) {
  const int count = (int)args.number("count", 10);
  struct Choice {
    const Register *entry;
    const Field *field;
  };
  std::vector<Choice> choices;
  for (const Register &entry : register_map()) {
    if (!entry.shadowed || entry.name == "MODE") continue;
    for (const Field &field : entry.fields)
      if (field.access == Access::RW) choices.push_back({&entry, &field});
  }
  std::shuffle(choices.begin(), choices.end(), env.gen.rng());
  bring_up(env);
  int locked = 0, swapped = 0;
  std::string tried;
  for (int i = 0; i < count && i < (int)choices.size(); i++) {
    const Choice &choice = choices[(size_t)i];
    const bool high = (env.gen.rng()() & 1) != 0;
    const uint32_t value = extreme_value(*choice.field, high);
    const uint32_t word = (choice.entry->reset_value() & ~choice.field->mask()) | ((value << choice.field->lsb) & choice.field->mask());
    char label[96];
    std::snprintf(label, sizeof label, "%s.%s = 0x%x", choice.entry->name.c_str(), choice.field->name.c_str(), value);
    tried += std::string(" ") + label;

    // the swap, and back to the reset word after the packet
    for (int pass = 0; pass < 2; pass++) {
      env.write("STATUS", 0x6);
      env.write(choice.entry->name, pass == 0 ? word : choice.entry->reset_value());
      env.commit();
      const int64_t before = model_swap_cycle(env);
      bool done = env.run_until([&] { return model_swap_cycle(env) != before; }, us(600));
      if (!done) {
        // a field can hold the machine away from LISTEN and IGNORE for longer, so start over from reset
        note("%s: no swap within 600 us (state %s), restarting from reset", label, state_name(env.state()));
        bring_up(env);
        break;
      }
      swapped += pass == 0;
      if (pass == 1) break;
      env.run(us(4));
      if (env.read(choice.entry->addr + 0x200) != word) env.check.error("%s: active copy not swapped", label);
      PacketResult result = receive(env, legacy(env, -65, env.now() + us(4), 3), us(30));
      locked += result.rx != nullptr;
    }
  }
  note("fields tried:%s", tried.c_str());
  note("%d of %d swapped, %d packets locked", swapped, count, locked);
  if (swapped == 0) env.check.error("no field swapped in");
  return fail_if_errors(env);
}


// COMMIT PENDING ACROSS ENABLE LOW at the end of RX_HOLD, with FLUSH 0 so that
// LISTEN comes back on a quiet medium long before the abort tlast has entered
// the FIFOs. In the second round every FIFO is full when that beat arrives, so
// the tlast moves to the first beat accepted after ENABLE is set again.
std::string test_port_enable_commit(Env &env, Args &) {
  bring_up(env);
  env.configure([&] { env.write("FLUSH", 0); });
  int value = -332;
  for (int round = 0; round < 2; round++) {
    wait_quiet(env, us(6), us(400));
    const uint32_t detect = field_insert("DETECT", "DET_THRESH", reg("DETECT").reset_value(), (uint32_t)value);
    value += 4;
    const uint32_t swaps = env.counter(CNT_SWAP);
    auto ppdu = legacy(env, -70, env.now() + us(2), 30, false);
    env.transmit(ppdu);
    if (!wait_state(env, [](int st) { return st == ST_RX_HOLD; }, us(80))) return fail_if_errors(env, "RX_HOLD not reached");
    env.write("DETECT", detect);
    env.commit();
    env.run(ppdu->end - 200 - env.now());
    const int64_t before = model_swap_cycle(env);
    env.enable(false);
    const int64_t d = env.now();
    if (round == 1)
      for (auto &stream : env.demod.streams) stream.pressure.hold_low = {{d + LATENCY - us(2), d + LATENCY + us(3)}};
    env.run(100);
    env.enable(true);
    const int64_t e = env.now();
    int swap_state = -1;
    env.run_until([&] {
      // the model's state in the swap cycle, which can be a single IGNORE cycle the poll does not see
      if (env.scoreboard && env.scoreboard->ready()) swap_state = (int)env.scoreboard->model().state();
      return model_swap_cycle(env) != before;
    }, us(60));
    const int64_t swap = model_swap_cycle(env);
    env.run(us(6));
    clear_pressure(env);
    env.reconcile();
    const char *what = round == 0 ? "ENABLE low in RX_HOLD" : "ENABLE low in RX_HOLD, FIFOs full at the tlast";
    if (swap == before) {
      env.check.error("%s: no swap", what);
      continue;
    }
    if (env.mac.packets.empty() || env.mac.packets.back().reason != 5) env.check.error("%s: no rx_end DISABLE", what);
    for (auto &stream : env.demod.streams) {
      const StreamReception &rx = stream.receptions.back();
      if (!rx.closed || !rx.abort || rx.last_ts < d - 1) {
        env.check.error("%s: %s has no abort tlast at or after %lld", what, stream.name.c_str(), (long long)d);
        continue;
      }
      if (round == 1 && (!rx.last_gap || rx.last_ts < e))
        env.check.error("%s: %s tlast at TS %lld, GAP %d, expected on the first beat accepted after the hold", what,
                        stream.name.c_str(), (long long)rx.last_ts, rx.last_gap);
      if (swap + 1 < rx.last_ts + LATENCY - 1)
        env.check.error("%s: swap at %lld before the %s tlast (TS %lld) entered its FIFO", what, (long long)swap,
                        stream.name.c_str(), (long long)rx.last_ts);
    }
    if (swap_state != ST_LISTEN && swap_state != ST_IGNORE) env.check.error("%s: model swapped in state %s", what, state_name(swap_state));
    const int after = env.state_at(swap + 3);
    if (after != ST_INIT && after != ST_SETTLE) env.check.error("%s: RX_STATUS shows %s after the swap", what, state_name(after));
    if (swap < d + LATENCY - 1) env.check.error("%s: swap at %lld, ENABLE fell at %lld", what, (long long)swap, (long long)d);
    env.run_until([&] { return env.now() > ppdu->end + us(10); }, us(400));
    if (env.read(reg("DETECT").addr + 0x200) != detect) env.check.error("%s: active DETECT not swapped", what);
    if (env.counter(CNT_SWAP) != swaps + 1) env.check.error("%s: %u swaps", what, env.counter(CNT_SWAP) - swaps);
    note("%s: ENABLE low %lld to %lld, PPDU end %lld, swap at %lld in %s, p20 tlast TS %lld", what, (long long)d,
         (long long)e, (long long)ppdu->end, (long long)swap, state_name(swap_state),
         (long long)env.demod.streams[0].receptions.back().last_ts);
  }
  return fail_if_errors(env);
}


// A REPORT MEETING THE EXIT ON ENABLE LOW
// The L-SIG report of an open reception is placed from two cycles before to one
// cycle after the first cycle with ENABLE at 0. The exit takes precedence in its
// own cycle, and a report after it finds no reception open; either way it is
// dropped and counted in STALE. An earlier report is accepted and the reception
// ends with rx_end DISABLE.
std::string test_port_fb_meet(Env &env, Args &) {
  bring_up(env);
  int cases = 0;
  for (int k = -2; k <= 1; k++) {
    wait_quiet(env, us(6), us(400));
    auto ppdu = legacy(env, -70, env.now() + us(2), 12, false);
    ppdu->reports.clear();  // the report is placed by hand
    const size_t packets = env.mac.packets.size();
    const uint32_t stale = env.counter(CNT_STALE);
    env.transmit(ppdu);
    if (!wait_state(env, [](int st) { return st == ST_OFDM_SIG; }, us(60))) {
      env.check.error("report %+d: OFDM_SIG not reached", k);
      continue;
    }
    env.run(us(6));
    if (env.demod.streams[0].receptions.empty() || !env.demod.streams[0].open()) {
      env.check.error("report %+d: no reception open on p20", k);
      continue;
    }
    Report report;
    report.rx_num = env.demod.streams[0].receptions.back().num;
    report.kind = FB_LSIG;
    report.ok = true;
    report.format = FMT_LEGACY;
    report.ppdu_end = ppdu->end;
    report.field_end = ppdu->start + us(20);
    // bus idle, then the ENABLE write and the report each in its own cycle
    env.polling = false;
    env.run(4);
    const int64_t access = env.now() + 8;
    const int64_t fall = access + 1;  // first cycle with ENABLE at 0
    const int64_t report_cycle = fall + k;
    env.on_cycle = [&](Env &e) {
      if (e.now() == report_cycle - 1) e.demod.queue(report);  // driven from the next cycle
    };
    for (auto &stream : env.demod.streams) {
      stream.allow_jump = true;
      stream.jump_until = INT64_MAX;
    }
    transfer_at(env, access, 0x008, true, 0);
    env.run(4);
    env.on_cycle = nullptr;
    env.polling = true;
    if (env.last_fb_cycle != report_cycle)
      env.check.error("report %+d: report driven in cycle %lld, placed for %lld", k, (long long)env.last_fb_cycle, (long long)report_cycle);
    env.run(us(2));
    env.enable(true);
    env.run_until([&] { return env.now() > ppdu->end + us(10); }, us(400));
    const bool accepted = k < 0;
    const bool started = env.mac.packets.size() > packets;
    if (started != accepted) env.check.error("report %+d from the ENABLE fall: rx_start %d, expected %d", k, started, accepted);
    if (started && env.mac.packets[packets].reason != 5)
      env.check.error("report %+d: rx_end reason %d, expected DISABLE", k, env.mac.packets[packets].reason);
    const uint32_t counted = env.counter(CNT_STALE) - stale;
    if (counted != (accepted ? 0u : 1u)) env.check.error("report %+d: STALE counted %u", k, counted);
    cases++;
  }
  note("%d report placements around the ENABLE fall", cases);
  return fail_if_errors(env);
}

TestRegistrar apb("port-apb", 3000000, test_port_apb);
TestRegistrar fb_meet("port-fb-meet", 4000000, test_port_fb_meet);
TestRegistrar enable_commit("port-enable-commit", 4000000, test_port_enable_commit);
TestRegistrar field_each("port-field-each", 8000000, test_port_field_each);
TestRegistrar commit_busy("port-commit-busy", 4000000, test_port_commit_busy);
TestRegistrar rfic("port-rfic", 4000000, test_port_rfic);
TestRegistrar cca("port-cca", 6000000, test_port_cca);
TestRegistrar adc("port-adc", 4000000, test_port_adc);
TestRegistrar fields("port-fields", 4000000, test_port_fields);
TestRegistrar streams("port-streams", 3000000, test_port_streams);
TestRegistrar meet("port-meet", 3000000, test_port_meet);

}  // namespace
