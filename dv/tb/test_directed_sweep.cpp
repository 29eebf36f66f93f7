#include <algorithm>
#include <cmath>

#include "directed.h"
#include "tests.h"

namespace {

using namespace directed;

struct Combination {
  int bw, band, primary, mask;
};

bool valid(int bw, int band, int primary, int mask) {
  return (mask & 0xF) != 0 && !(band == 0 && bw >= 2) && primary < (1 << bw);
}

// every valid (BW, BAND, PRIMARY) with each chain mask, in a fixed order
std::vector<Combination> valid_combinations() {
  std::vector<Combination> list;
  const int masks[4] = {0xF, 0x1, 0x5, 0x8};
  for (int band = 0; band < 2; band++)
    for (int bw = 0; bw < 4; bw++)
      for (int primary = 0; primary < 8; primary++)
        for (int mask : masks)
          if (valid(bw, band, primary, mask)) list.push_back({bw, band, primary, mask});
  return list;
}

// one legacy packet on the primary 20, duplicated over the width
void check_combination(Env &env, const Combination &combo) {
  char what[96];
  std::snprintf(what, sizeof what, "BW %d MHz BAND %s PRIMARY %d MASK 0x%X", 20 << combo.bw,
                combo.band ? "5" : "2.4", combo.primary, combo.mask);
  env.channel.bw = combo.bw;
  env.channel.primary = combo.primary;
  uint32_t mode = directed_mode(combo.bw, combo.band, combo.primary, 0, combo.mask);
  uint32_t swaps = env.counter(CNT_SWAP);
  if (!env.configure([&] { env.write("MODE", mode); })) {
    env.check.error("%s: configuration not swapped in", what);
    return;
  }
  if (env.counter(CNT_SWAP) != swaps + 1) env.check.error("%s: SWAP counted %u times", what, env.counter(CNT_SWAP) - swaps);
  uint32_t active = env.read(reg("MODE").addr + 0x200);
  if (active != mode) env.check.error("%s: active MODE 0x%08x, written 0x%08x", what, active, mode);
  if (!wait_quiet(env, 2560 + us(5), us(200))) {
    env.check.error("%s: machine not in LISTEN after the swap", what);
    return;
  }

  PpduSpec spec;
  spec.bw = combo.bw;
  spec.power_dbm = -70;
  spec.data_symbols = 1;
  auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, env.now() + us(1) + env.gen.pick(0, 15)));
  std::vector<size_t> marks = reception_marks(env);
  size_t strobes = env.strobes.size();
  StreamMonitor &p20 = env.demod.streams[0];
  p20.keep = true;
  p20.history.clear();
  PacketResult result = receive(env, ppdu, us(6));
  p20.keep = false;

  if (!result.rx) {
    env.check.error("%s: no lock", what);
    return;
  }
  if (!result.rx_start || result.reason != 0) env.check.error("%s: rx_start %d reason %d", what, result.rx_start, result.reason);
  for (size_t i = strobes; i < env.strobes.size(); i++)
    if (!((combo.mask >> env.strobes[i].chain) & 1)) {
      env.check.error("%s: strobe on inactive chain %d", what, env.strobes[i].chain);
      break;
    }

  // p20 tags and lanes
  if (marks[0] >= p20.receptions.size()) {
    env.check.error("%s: no p20 reception", what);
    return;
  }
  const StreamReception &rx = p20.receptions[marks[0]];
  if (rx.start_ts != beat_at_or_after(env, result.rx->t0, 16))
    env.check.error("%s: p20 START at TS %lld, lock at %lld", what, (long long)rx.start_ts, (long long)result.rx->t0);
  if (!rx.ofdm || rx.dsss) env.check.error("%s: p20 reception tagged OFDM %d DSSS %d", what, rx.ofdm, rx.dsss);
  if (((env.status() >> 4) & 15) != (uint32_t)rx.num)
    env.check.error("%s: p20 RX_NUM %d, RX_STATUS.RX_NUM %u", what, rx.num, (env.status() >> 4) & 15);
  expect_closed(env, marks, false, ppdu->end, what);
  int64_t beats = 0, live[4] = {};
  for (const Beat &beat : p20.history) {
    int64_t ts = env.abs_of_ts(beat.ts);
    if (ts < rx.start_ts || ts > rx.last_ts) continue;
    beats++;
    for (int c = 0; c < 4; c++) live[c] += beat.lane[c] != 0;
  }
  for (int c = 0; c < 4; c++) {
    bool on = (combo.mask >> c) & 1;
    if (!on && live[c]) env.check.error("%s: p20 lane %d non-zero on %lld beats with the chain inactive", what, c, (long long)live[c]);
    if (on && live[c] < beats / 2) env.check.error("%s: p20 lane %d zero on most beats", what, c);
  }
  note("%s: lock %.2f us, p20 START TS %lld tlast TS %lld, %lld beats", what, result.lock_us, (long long)rx.start_ts,
       (long long)rx.last_ts, (long long)beats);
}

// --shard and --shards pick every shards-th combination
std::string test_sweep(Env &env, Args &args) {
  std::vector<Combination> list = valid_combinations();
  note("%zu valid combinations, shard %d of %d", list.size(), args.shard, args.shards);
  bring_up(env);
  int done = 0;
  for (size_t i = 0; i < list.size(); i++) {
    if ((int)(i % args.shards) != args.shard) continue;
    uint64_t errors = env.check.count();
    check_combination(env, list[i]);
    done++;
    if (env.check.count() != errors)
      note("combination %zu failed", i);
  }
  note("%d combinations run", done);
  if (!done) return "no combination in this shard";
  return fail_if_errors(env);
}

// every invalid combination is refused and the active copy kept
std::string test_sweep_invalid(Env &env, Args &) {
  bring_up(env);
  const uint32_t mode_addr = reg("MODE").addr;
  uint32_t active = env.read(mode_addr + 0x200);
  std::vector<uint32_t> words;
  for (int band = 0; band < 2; band++)
    for (int bw = 0; bw < 4; bw++)
      for (int primary = 0; primary < 8; primary++)
        if (!valid(bw, band, primary, 0xF)) words.push_back(directed_mode(bw, band, primary));
  words.push_back(directed_mode(0, 0, 0, 0, 0x0));
  uint32_t swaps = env.counter(CNT_SWAP);
  int refused = 0;
  for (uint32_t word : words) {
    uint32_t count = env.counter(CNT_REFUSED);
    env.write("STATUS", 0x6);
    env.write("MODE", word);
    env.commit();
    uint32_t status = env.read("STATUS");
    env.run(us(1));
    bool ok = (status & 2u) && !(status & 1u) && env.counter(CNT_REFUSED) == count + 1 &&
              env.read(mode_addr + 0x200) == active;
    refused += ok;
    if (!ok)
      env.check.error("MODE 0x%08x: STATUS 0x%x, REFUSED +%u, active 0x%08x", word, status,
                      env.counter(CNT_REFUSED) - count, env.read(mode_addr + 0x200));
  }
  env.run(us(20));
  if (env.counter(CNT_SWAP) != swaps) env.check.error("swap after refused commits");
  note("%d of %zu invalid configurations refused with the active copy kept", refused, words.size());

  // a valid commit still goes through afterwards
  env.channel.bw = 1;
  if (!env.configure([&] { env.write("MODE", directed_mode(1, 1, 1)); })) env.check.error("valid commit after refusals failed");
  return fail_if_errors(env);
}

TestRegistrar s1("dir-sweep", 6000000, test_sweep);
TestRegistrar s2("dir-sweep-invalid", 1000000, test_sweep_invalid);

}  // namespace
