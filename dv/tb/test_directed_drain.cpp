#include <algorithm>

#include "directed.h"
#include "tests.h"

namespace {

using namespace directed;

constexpr int FIFO_DEPTH = 16;
constexpr int SWAP_SLACK = 40;  // cycles from the last tlast entry to SWAPPED read back

struct DrainCase {
  const char *name;
  int bw;
  int from_primary, from_mask;
  int to_primary, to_mask;
  bool in_drain;       // commit after the reception, with every FIFO full
  double drain_ready;  // tready probability after the hold
};

const DrainCase kCases[] = {
    {"20 MHz, mask 0xF to 0xD, commit in RX_HOLD", 0, 0, 0xF, 0, 0xD, false, 1.0},
    {"40 MHz, primary 0 to 1, commit in RX_HOLD", 1, 0, 0xF, 1, 0xF, false, 0.3},
    {"80 MHz, primary 1 to 2, commit in RX_HOLD", 2, 1, 0xF, 2, 0xF, false, 1.0},
    {"160 MHz, primary 5 to 2, commit in RX_HOLD", 3, 5, 0xF, 2, 0xF, false, 0.3},
    {"20 MHz, mask 0xF to 0xD, commit in the drain", 0, 0, 0xF, 0, 0xD, true, 0.3},
    {"160 MHz, primary 2 to 7, commit in the drain", 3, 2, 0xF, 7, 0xF, true, 1.0},
};

// What one stream delivered from the end of the hold on.
struct Release {
  int held = 0;         // beats without GAP before the first GAP beat
  const Beat *first_gap = nullptr;
  int64_t dropped = 0;  // beats missing from the TS sequence over the whole case
};

Release release_view(Env &env, const StreamMonitor &stream, int64_t release) {
  Release view;
  int64_t previous = -1;
  bool counting = true;
  for (const Beat &beat : stream.history) {
    const int64_t ts = env.abs_of_ts(beat.ts);
    if (beat.gap && previous >= 0) view.dropped += (ts - previous) / stream.spacing - 1;
    previous = ts;
    if (beat.cycle < release || !counting) continue;
    if (beat.gap) {
      view.first_gap = &beat;
      counting = false;
    } else {
      view.held++;
    }
  }
  return view;
}

// STATUS read back to back until SWAPPED, or until `stop`
bool poll_swap(Env &env, int64_t stop, int64_t &clear_at, int64_t &set_at) {
  while (env.now() < stop) {
    const uint32_t status = env.read("STATUS");
    const int64_t sampled = env.now() - 1;
    if (status & 4u) {
      set_at = sampled;
      return true;
    }
    clear_at = sampled;
    env.run(3);
  }
  return false;
}

void drain_case(Env &env, const DrainCase &c) {
  const char *what = c.name;

  // STARTING CONFIGURATION, swapped in from LISTEN
  env.channel.bw = c.bw;
  env.channel.primary = c.from_primary;
  if (!env.configure([&] { env.write("MODE", directed_mode(c.bw, 1, c.from_primary, 0, c.from_mask)); })) return;
  wait_quiet(env, 2560 + us(5), us(200));
  env.write("STATUS", 0xf8);
  for (auto &stream : env.demod.streams) {
    stream.keep = true;
    stream.history.clear();
    stream.pressure.hold_low.clear();
    stream.pressure.ready_probability = 1.0;
  }
  uint32_t ovf_before[5];
  for (int s = 0; s < 5; s++) ovf_before[s] = env.counter(CNT_OVF0 + s);
  const uint32_t swaps_before = env.counter(CNT_SWAP);
  const std::vector<size_t> marks = reception_marks(env);
  const size_t packets = env.mac.packets.size();
  const uint32_t new_mode = directed_mode(c.bw, 1, c.to_primary, 0, c.to_mask);

  // FIRST PACKET, with tready low over its tlast or after it
  auto first = legacy(env, -68, env.now() + us(2), 4, false, c.bw);
  const int64_t tlast_offer = first->end + LATENCY;
  const int64_t hold_from = c.in_drain ? tlast_offer + us(1) : tlast_offer - us(3);
  const int64_t hold_to = c.in_drain ? hold_from + us(8) : tlast_offer + us(10);
  for (auto &stream : env.demod.streams) stream.pressure.hold_low = {{hold_from, hold_to}};
  env.transmit(first);

  int64_t commit_at = -1, clear_at = -1, set_at = -1;
  if (!c.in_drain) {
    if (!wait_state(env, [](int s) { return s == ST_RX_HOLD; }, us(60))) {
      env.check.error("%s: first packet never reached RX_HOLD", what);
      return;
    }
  } else {
    // every FIFO full, the machine back in LISTEN with nothing open
    env.run_until([&] { return env.now() >= hold_from + us(2); }, us(200));
    if (!wait_listen(env, hold_to - us(2) - env.now()))
      env.check.error("%s: machine not in LISTEN during the hold (state %s)", what, state_name(env.state()));
  }
  env.write("MODE", new_mode);
  env.commit();
  commit_at = env.now();
  // the commit is checked first, so a request taken at once reads as swapped
  uint32_t status = env.read("STATUS");
  if ((status & 2u) || !(status & 5u))
    env.check.error("%s: commit neither pending nor swapped, STATUS 0x%x", what, status);

  // SWAP AGAINST THE HOLD
  bool swapped = false;
  if (!c.in_drain) {
    // no swap while the tlast beat waits for room in a FIFO
    swapped = poll_swap(env, hold_to, clear_at, set_at);
    if (swapped) {
      env.check.error("%s: swap by cycle %lld, %lld cycles after the tlast beat met a full FIFO and inside the hold "
                      "that ends at %lld", what, (long long)set_at, (long long)(set_at - tlast_offer),
                      (long long)hold_to);
    } else {
      const int state = env.state_at(hold_to - 8);
      if (state != ST_LISTEN && state != ST_IGNORE)
        env.check.error("%s: machine in %s at the end of the hold, the case is not exercised", what,
                        state_name(state));
    }
    if (env.mac.packets.size() != packets + 1 || env.mac.open())
      env.check.error("%s: first packet not closed at the MAC before the end of the hold", what);
  }
  for (auto &stream : env.demod.streams) stream.pressure.ready_probability = c.drain_ready;
  if (!swapped) swapped = poll_swap(env, env.now() + us(20), clear_at, set_at);
  if (!swapped) {
    env.check.error("%s: no swap within 20 us after the commit window", what);
    return;
  }
  env.run_until([&] { return env.now() >= hold_to + us(8); }, us(200));
  for (auto &stream : env.demod.streams) stream.pressure.ready_probability = 1.0;
  env.run(us(2));
  env.reconcile();

  // FIRST RECEPTION AND THE SWAP CYCLE
  expect_closed(env, marks, false, first->end, what);
  if (env.mac.packets.size() <= packets || env.mac.packets[packets].reason != 0)
    env.check.error("%s: first packet without a normal rx_start and rx_end", what);
  int64_t entry = -1;
  for (int s = 0; s < 5; s++) {
    const StreamMonitor &stream = env.demod.streams[s];
    if (marks[s] < stream.receptions.size()) entry = std::max(entry, stream.receptions[marks[s]].last_ts + LATENCY);
  }
  if (c.in_drain) {
    note("%s: commit at %lld, swap between %lld and %lld, hold %lld..%lld", what, (long long)commit_at,
         (long long)clear_at, (long long)set_at, (long long)hold_from, (long long)hold_to);
    if (set_at >= hold_to) env.check.error("%s: swap waited for the FIFOs to drain (by %lld, hold ends %lld)", what,
                                           (long long)set_at, (long long)hold_to);
    if (clear_at > commit_at + SWAP_SLACK)
      env.check.error("%s: swap still pending %lld cycles after the commit", what, (long long)(clear_at - commit_at));
  } else {
    note("%s: last tlast entry %lld, swap between %lld and %lld (%+lld cycles from the entry), hold ends %lld", what,
         (long long)entry, (long long)clear_at, (long long)set_at, (long long)(set_at - entry), (long long)hold_to);
    if (set_at < entry)
      env.check.error("%s: swap by %lld, before the last tlast entered its FIFO at %lld", what, (long long)set_at,
                      (long long)entry);
    if (clear_at > entry + SWAP_SLACK)
      env.check.error("%s: swap still pending %lld cycles after the last tlast entry", what,
                      (long long)(clear_at - entry));
  }
  if (env.read(reg("MODE").addr + 0x200) != new_mode) env.check.error("%s: active MODE not the committed one", what);
  status = env.read("STATUS");
  if (status & 1u) env.check.error("%s: COMMIT_PENDING still set after the swap", what);
  if (((status >> 3) & 31) != 31)
    env.check.error("%s: STATUS.OVF 0x%x, expected every stream", what, (status >> 3) & 31);
  env.write("STATUS", 0xfc);
  if ((env.read("STATUS") >> 3) & 31) env.check.error("%s: STATUS.OVF not cleared by W1C", what);
  if (env.counter(CNT_SWAP) != swaps_before + 1)
    env.check.error("%s: SWAP counted %u times", what, env.counter(CNT_SWAP) - swaps_before);

  // WHAT EACH STREAM DELIVERED AFTER THE HOLD
  for (int s = 0; s < 5; s++) {
    const StreamMonitor &stream = env.demod.streams[s];
    const char *name = stream.name.c_str();
    const Release view = release_view(env, stream, hold_to);
    const uint32_t ovf = env.counter(CNT_OVF0 + s) - ovf_before[s];
    note("%s: %s %d beats held over the hold, %lld dropped, OVF +%u", what, name, view.held, (long long)view.dropped,
         ovf);
    if (view.held != FIFO_DEPTH)
      env.check.error("%s: %s delivered %d beats before the first GAP beat after the hold, the FIFO holds %d", what,
                      name, view.held, FIFO_DEPTH);
    if (ovf != view.dropped)
      env.check.error("%s: %s OVF counted %u, %lld beats missing from the TS sequence", what, name, ovf,
                      (long long)view.dropped);
    if (!view.first_gap) {
      env.check.error("%s: %s no GAP beat after the hold", what, name);
      continue;
    }
    const Beat &gap = *view.first_gap;
    const int64_t gap_ts = env.abs_of_ts(gap.ts);
    if (gap_ts + LATENCY < hold_to - 1)
      env.check.error("%s: %s GAP beat TS %lld came in before the end of the hold at %lld", what, name,
                      (long long)gap_ts, (long long)hold_to);
    if (!c.in_drain) {
      // the tlast and OFDM_EN of the dropped beats move to this beat
      if (!gap.last || gap.abort || !gap.ofdm)
        env.check.error("%s: %s first beat after the drops has tlast %d ABORT %d OFDM_EN %d, expected 1 0 1", what,
                        name, gap.last, gap.abort, gap.ofdm);
    } else if (gap.last || gap.start || gap.ofdm || gap.dsss) {
      env.check.error("%s: %s tags on the first beat after the drops, outside a reception", what, name);
    }

    // lanes of the held beats as written, the masked chain zero once written under the new mask
    if (c.from_mask == c.to_mask) continue;
    const int64_t swap_low = clear_at >= 0 ? clear_at : commit_at - 2;
    int held_zero = 0, held_seen = 0, new_live = 0;
    for (const Beat &beat : stream.history) {
      const int64_t ts = env.abs_of_ts(beat.ts);
      for (int chain = 0; chain < 4; chain++) {
        const bool was_on = (c.from_mask >> chain) & 1, now_on = (c.to_mask >> chain) & 1;
        if (was_on == now_on) continue;
        if (s == 0 && beat.cycle > set_at && ts + LATENCY < swap_low) {
          held_seen++;
          held_zero += beat.lane[chain] == 0;
        }
        if (ts >= set_at && !now_on) new_live += beat.lane[chain] != 0;
      }
    }
    // the swap waits for the tlast beat, so that beat is written under the old mask
    if (s == 0 && !c.in_drain) {
      for (int chain = 0; chain < 4; chain++)
        if (((c.from_mask & ~c.to_mask) >> chain) & 1 && gap.lane[chain] == 0)
          env.check.error("%s: p20 tlast beat TS %lld reads zero on chain %d, masked by the swap", what,
                          (long long)gap_ts, chain);
    }
    if (s == 0 && c.in_drain && held_seen == 0)
      env.check.error("%s: p20 took no beat written before the swap after it", what);
    if (held_zero)
      env.check.error("%s: p20 %d of %d beats written before the swap read zero on the chain the swap masks", what,
                      held_zero, held_seen);
    if (new_live)
      env.check.error("%s: %s %d beats written after the swap non-zero on the masked chain", what, name, new_live);
  }

  // A PACKET ON THE NEW CONFIGURATION
  env.channel.primary = c.to_primary;
  if (!wait_quiet(env, 2560 + us(5), us(200))) {
    env.check.error("%s: machine not back in LISTEN after the swap", what);
    return;
  }
  const std::vector<size_t> second_marks = reception_marks(env);
  PacketResult result = receive(env, legacy(env, -68, env.now() + us(2), 2, false, c.bw), us(8));
  if (!result.rx || !result.rx_start || result.reason != 0)
    env.check.error("%s: packet after the swap not received normally (lock %d, rx_start %d, reason %d)", what,
                    result.rx != nullptr, result.rx_start, result.reason);
  expect_closed(env, second_marks, false, result.ppdu->end, what);
  for (int s = 0; s < 5; s++) {
    const StreamMonitor &stream = env.demod.streams[s];
    if (second_marks[s] >= stream.receptions.size() || marks[s] >= stream.receptions.size()) continue;
    const StreamReception &before = stream.receptions[marks[s]], &after = stream.receptions[second_marks[s]];
    if (after.num != ((before.num + 1) & 15))
      env.check.error("%s: %s RX_NUM %d after %d", what, stream.name.c_str(), after.num, before.num);
  }
}

std::string test_swap_drain(Env &env, Args &) {
  bring_up(env);
  for (const DrainCase &c : kCases) drain_case(env, c);
  for (auto &stream : env.demod.streams) {
    stream.keep = false;
    stream.history.clear();
  }
  return fail_if_errors(env);
}

TestRegistrar r1("dir-swap-drain", 1500000, test_swap_drain);

}  // namespace
