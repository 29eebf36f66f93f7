#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "tests.h"

namespace {

uint32_t neighbour_mode(int bw, int primary) {
  uint32_t mode = reg("MODE").reset_value();
  mode = field_insert("MODE", "BW", mode, bw);
  mode = field_insert("MODE", "BAND", mode, 1);
  mode = field_insert("MODE", "PRIMARY", mode, primary);
  return mode;
}

const std::vector<double> kLevels = {-82.0, -72.0, -62.0, -52.0, -42.0, -32.0, -20.0};

// ED BITMAP AGAINST THE MODEL POWER
// The threshold and hysteresis rule applied to the long-window powers of the reference model, block by
// block, and compared with the design's ED bitmap one block later. A subchannel is compared once a
// reading has decided its state and while the window is full.
struct EdFollow {
  double threshold = 0, hysteresis = 0;
  int width = 1;
  int64_t last_block = -1;
  std::array<int, 8> state{};
  std::array<int, 8> decided{};
  bool full_before = false;
  uint64_t compared = 0, mismatches = 0;
  std::vector<double> primary_dbm;
  int primary = 0;

  void start(double thresh, double hyst, int bw, int primary_sub) {
    threshold = thresh;
    hysteresis = hyst;
    width = 1 << bw;
    primary = primary_sub;
    last_block = -1;
    state.fill(0);
    decided.fill(0);
    full_before = false;
  }

  // Called every cycle; `sample` marks cycles whose primary readings are kept as a figure.
  void cycle(Env &env, bool sample) {
    if (!env.scoreboard || !env.scoreboard->ready()) return;
    const gdf::PwrLong &power = env.scoreboard->model().long_power();
    if (power.block_cycle == last_block) return;
    last_block = power.block_cycle;
    const uint32_t bitmap = env.dut->cca_ed_bitmap;
    for (int k = 0; k < width; k++) {
      if (full_before && decided[k]) {
        compared++;
        if ((int)((bitmap >> k) & 1) != state[k]) {
          mismatches++;
          if (mismatches <= 5)
            env.check.error("ED bit %d is %d where the model power gives %d", k, (int)((bitmap >> k) & 1), state[k]);
        }
      }
    }
    full_before = power.long_full;
    if (!power.long_full) {
      decided.fill(0);
      return;
    }
    for (int k = 0; k < width; k++) {
      const double dbm = power.ed_dbm[k] / 4.0;
      if (dbm >= threshold) {
        state[k] = 1;
        decided[k] = 1;
      } else if (dbm < threshold - hysteresis) {
        state[k] = 0;
        decided[k] = 1;
      }
    }
    if (sample) primary_dbm.push_back(power.ed_dbm[primary] / 4.0);
  }
};

// A legacy packet on every other subchannel in turn, at every level. None may
// lock, set PD or count a primary DETECT or RISE. With `at_mask` each packet
// carries splatter at the limit of the transmit spectrum mask, and the ED
// bitmap is checked against the reference model's powers.
std::string run_neighbours(Env &env, int bw, int primary, std::vector<std::string> *records = nullptr,
                           int ignore_max = 0, const std::vector<double> &levels = kLevels, int repeats = 1,
                           int only_sub = -1, bool at_mask = false) {
  // ED_THRESH is 12-bit two's complement in 0.25 dB
  int ed_raw = static_cast<int>(field_value("CCA_ED", "ED_THRESH", reg("CCA_ED").reset_value()));
  const double ed_thresh = (ed_raw >= 2048 ? ed_raw - 4096 : ed_raw) / 4.0;
  const double ed_hyst = field_value("CCA_ED", "HYST", reg("CCA_ED").reset_value()) / 4.0;
  EdFollow follow;
  uint64_t ed_compared = 0, ed_mismatches = 0;
  env.channel.bw = bw;
  bring_up(env, [&] {
    env.write("MODE", neighbour_mode(bw, primary));
    if (ignore_max > 0) env.write_field("IGNORE_MAX", "IGN_MAX", ignore_max);
  });
  int packets = 0, ed_missing = 0;
  for (int sub = 0; sub < (1 << bw); sub++) {
    if (sub == primary || (only_sub >= 0 && sub != only_sub)) continue;
    for (int pass = 0; pass < repeats * (int)levels.size(); pass++) {
      const double dbm = levels[pass % levels.size()];
      if (env.state() == ST_IGNORE) {
        const uint32_t p20_word = env.read("P20_POWER"), gain = env.read("CHAIN_GAIN0");
        const int raw = static_cast<int>(field_value("P20_POWER", "P20_DBM", p20_word));
        note("W=%d primary %d sub %d: IGNORE before the %.0f dBm packet, primary %.2f dBm, chain 0 index %u LNA %u",
             20 << bw, primary, sub, dbm, (raw >= 2048 ? raw - 4096 : raw) / 4.0,
             field_value("CHAIN_GAIN0", "INDEX", gain), field_value("CHAIN_GAIN0", "LNA", gain));
      }
      if (!wait_quiet(env, us(5), us(600))) {
        env.check.error("W=%d sub %d %.0f dBm: no quiet LISTEN before the packet, state %s", 20 << bw, sub, dbm,
                        state_name(env.state()));
        return fail_if_errors(env);
      }
      PpduSpec spec;
      spec.power_dbm = dbm;
      spec.data_symbols = 6;
      spec.subchannel = sub;
      spec.at_mask = at_mask;
      auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, env.now() + us(2)));
      size_t from = env.trace.size(), locks = env.enables.size();
      uint32_t detects = env.counter(CNT_DETECT), rises = env.counter(CNT_RISE);
      env.transmit(ppdu);
      bool ed = false;
      follow.start(ed_thresh, ed_hyst, bw, primary);
      follow.primary_dbm.clear();
      auto watch = [&] {
        if (env.now() > ppdu->start && env.now() < ppdu->end + us(4)) ed |= (env.dut->cca_ed_bitmap >> sub) & 1;
        if (at_mask) follow.cycle(env, env.now() > ppdu->start + us(5) && env.now() < ppdu->end);
      };
      env.run_until([&] {
        watch();
        return env.now() > ppdu->start + us(20);
      }, us(600));
      uint32_t p20_word = env.read("P20_POWER");
      int p20_raw = static_cast<int>(field_value("P20_POWER", "P20_DBM", p20_word));
      double p20 = (p20_raw >= 2048 ? p20_raw - 4096 : p20_raw) / 4.0;
      env.run_until([&] {
        watch();
        return env.now() > ppdu->end + us(10);
      }, us(600));
      if (at_mask) {
        std::vector<double> readings = follow.primary_dbm;
        std::sort(readings.begin(), readings.end());
        const double median = readings.empty() ? -999.0 : readings[readings.size() / 2];
        note("W=%d primary %d sub %d %.0f dBm at the mask: primary long-window power %.2f dBm (model, median over "
             "the packet), %.2f dB under the neighbour; ED bits compared with the model power %llu times, %llu differ",
             20 << bw, primary, sub, dbm, median, dbm - median, (unsigned long long)follow.compared,
             (unsigned long long)follow.mismatches);
        ed_compared += follow.compared;
        ed_mismatches += follow.mismatches;
        follow.compared = follow.mismatches = 0;
      }
      int pd = 0, last_state = -1;
      std::string states;
      for (size_t i = from; i < env.trace.size(); i++) {
        pd |= (env.trace[i].value >> 12) & 1;
        int state = env.trace[i].value & 15;
        if (state != last_state && states.size() < 300)
          states += std::to_string((env.trace[i].cycle - ppdu->start) / 320.0).substr(0, 5) + "us:" + state_name(state) + " ";
        last_state = state;
      }
      uint32_t detect_inc = env.counter(CNT_DETECT) - detects, rise_inc = env.counter(CNT_RISE) - rises;
      size_t lock_inc = env.enables.size() - locks;
      note("W=%d primary %d sub %d %.0f dBm: DETECT +%u RISE +%u locks %zu PD %d ED %d, primary %.2f dBm 20 us in;"
           " states %s", 20 << bw, primary, sub, dbm, detect_inc, rise_inc, lock_inc, pd, ed, p20, states.c_str());
      if (lock_inc) env.check.error("W=%d sub %d %.0f dBm: lock on a neighbour-only packet", 20 << bw, sub, dbm);
      if (pd) env.check.error("W=%d sub %d %.0f dBm: PD busy on the primary", 20 << bw, sub, dbm);
      if (detect_inc || rise_inc)
        env.check.error("W=%d sub %d %.0f dBm: primary DETECT +%u RISE +%u", 20 << bw, sub, dbm, detect_inc, rise_inc);
      // a packet 3 dB over the ED threshold must show on its own subchannel, or it never reached the block
      const bool ed_wanted = dbm >= ed_thresh + 3.0;
      if (ed_wanted && !ed) {
        env.check.error("W=%d sub %d %.0f dBm: ED bit of the subchannel never set", 20 << bw, sub, dbm);
        ed_missing++;
      }
      if (records) {
        char line[160];
        std::snprintf(line, sizeof line, "nbr %d %d %d %.0f %u %u %zu %d %d %d", 20 << bw, primary, sub, dbm, detect_inc,
                      rise_inc, lock_inc, pd, (int)ed_wanted, (int)ed);
        record(*records, line);
      }
      packets++;
    }
  }
  note("%d packets, %d without their ED bit", packets, ed_missing);
  if (at_mask) {
    note("ED bits compared with the model power %llu times, %llu differ", (unsigned long long)ed_compared,
         (unsigned long long)ed_mismatches);
    if (ed_compared == 0) env.check.error("no ED bit compared with the model power");
  }
  return fail_if_errors(env);
}

std::string test_neighbour_40(Env &env, Args &) { return run_neighbours(env, 1, 0); }
std::string test_neighbour_80(Env &env, Args &) { return run_neighbours(env, 2, 2); }
std::string test_neighbour_160(Env &env, Args &) { return run_neighbours(env, 3, 5); }

// ABRUPT TURN-ON
// The adjacent subchannel of a 40 MHz channel starts a packet from noise, again
// and again at levels that do not saturate at the first gain step. Both legs
// share one prototype, so they read alike for the first samples of the turn-on.
std::string test_neighbour_onset(Env &env, Args &args) {
  return run_neighbours(env, 1, 0, nullptr, 0, {-65.0, -60.0, -55.0}, (int)args.number("repeats", 12), 1);
}

// NEIGHBOUR AT THE TRANSMIT MASK
// Every other subchannel in turn at -62 to -20 dBm with its splatter at the mask limit, which puts
// the most power into the subchannels next to it.
const std::vector<double> kMaskLevels = {-62.0, -52.0, -42.0, -32.0, -20.0};

std::string test_neighbour_mask_40(Env &env, Args &) { return run_neighbours(env, 1, 0, nullptr, 0, kMaskLevels, 1, -1, true); }
std::string test_neighbour_mask_80(Env &env, Args &) { return run_neighbours(env, 2, 1, nullptr, 0, kMaskLevels, 1, -1, true); }
std::string test_neighbour_mask_160(Env &env, Args &) { return run_neighbours(env, 3, 6, nullptr, 0, kMaskLevels, 1, -1, true); }

// WIDE NEIGHBOUR AT THE TRANSMIT MASK
// A 20, 40 or 80 MHz PPDU next to the primary, at one level per 20 MHz part, with its splatter at
// the mask of its own width. It lasts about 1 ms, so that the short-window spread of the primary
// against the neighbour is sampled some 20,000 times. The primary must see no DETECT, RISE, lock
// or PD busy, and the ED bitmap must follow the rule on the model's long-window powers.
struct WideCase {
  int bw, primary, subs, block;
};

// Every aligned block of 20, 40 or 80 MHz that borders the primary, for one placement.
std::vector<WideCase> wide_cases(int bw, int primary) {
  std::vector<WideCase> cases;
  for (int subs = 1; subs < (1 << bw); subs *= 2)
    for (int block = 0; block < (1 << bw); block += subs) {
      const bool contains = primary >= block && primary < block + subs;
      if (!contains && (block == primary + 1 || block + subs == primary)) cases.push_back({bw, primary, subs, block});
    }
  return cases;
}

std::string run_wide_neighbours(Env &env, const std::vector<WideCase> &cases, double dbm_per_20, int symbols,
                                std::vector<std::string> *records = nullptr) {
  int ed_raw = static_cast<int>(field_value("CCA_ED", "ED_THRESH", reg("CCA_ED").reset_value()));
  const double ed_thresh = (ed_raw >= 2048 ? ed_raw - 4096 : ed_raw) / 4.0;
  const double ed_hyst = field_value("CCA_ED", "HYST", reg("CCA_ED").reset_value()) / 4.0;
  EdFollow follow;
  for (const WideCase &c : cases) {
    env.channel.bw = c.bw;
    bring_up(env, [&] { env.write("MODE", neighbour_mode(c.bw, c.primary)); });
    const int width = 20 * c.subs, block_end = c.block + c.subs - 1;
    if (!wait_quiet(env, us(5), us(600))) {
      env.check.error("W=%d primary %d: no quiet LISTEN before the %d MHz neighbour", 20 << c.bw, c.primary, width);
      return fail_if_errors(env);
    }
    PpduSpec spec;
    spec.bw = __builtin_ctz(c.subs);
    spec.power_dbm = dbm_per_20 + 10.0 * std::log10((double)c.subs);
    spec.data_symbols = symbols;
    spec.subchannel = c.block;
    spec.at_mask = true;
    auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, env.now() + us(2)));
    size_t from = env.trace.size(), locks = env.enables.size();
    uint32_t detects = env.counter(CNT_DETECT), rises = env.counter(CNT_RISE);
    env.transmit(ppdu);
    follow.start(ed_thresh, ed_hyst, c.bw, c.primary);
    follow.primary_dbm.clear();
    uint32_t ed_seen = 0;
    env.run_until([&] {
      if (env.now() > ppdu->start && env.now() < ppdu->end + us(4)) ed_seen |= env.dut->cca_ed_bitmap;
      follow.cycle(env, env.now() > ppdu->start + us(5) && env.now() < ppdu->end);
      return env.now() > ppdu->end + us(10);
    }, ppdu->end - env.now() + us(600));
    std::vector<double> readings = follow.primary_dbm;
    std::sort(readings.begin(), readings.end());
    const double median = readings.empty() ? -999.0 : readings[readings.size() / 2];
    int pd = 0;
    for (size_t i = from; i < env.trace.size(); i++) pd |= (env.trace[i].value >> 12) & 1;
    const uint32_t detect_inc = env.counter(CNT_DETECT) - detects, rise_inc = env.counter(CNT_RISE) - rises;
    const size_t lock_inc = env.enables.size() - locks;
    note("W=%d primary %d, %d MHz neighbour on %d-%d at %.0f dBm per 20 MHz, %.0f us: DETECT +%u RISE +%u locks %zu "
         "PD %d, ED bits seen 0x%02x; primary long-window power %.2f dBm (model, median), %.2f dB under one part; "
         "ED bits compared with the model power %llu times, %llu differ",
         20 << c.bw, c.primary, width, c.block, block_end, dbm_per_20, (ppdu->end - ppdu->start) / 320.0, detect_inc,
         rise_inc, lock_inc, pd, ed_seen, median, dbm_per_20 - median, (unsigned long long)follow.compared,
         (unsigned long long)follow.mismatches);
    if (lock_inc || pd || detect_inc || rise_inc)
      env.check.error("W=%d primary %d, %d MHz neighbour on %d-%d: primary DETECT +%u RISE +%u locks %zu PD %d",
                      20 << c.bw, c.primary, width, c.block, block_end, detect_inc, rise_inc, lock_inc, pd);
    if (follow.compared == 0) env.check.error("W=%d primary %d: no ED bit compared with the model power", 20 << c.bw, c.primary);
    if (records) {
      char line[160];
      std::snprintf(line, sizeof line, "wide %d %d %d %d %u %u %zu %d %llu %llu", 20 << c.bw, c.primary, width, c.block,
                    detect_inc, rise_inc, lock_inc, pd, (unsigned long long)follow.compared,
                    (unsigned long long)follow.mismatches);
      record(*records, line);
    }
    follow.compared = follow.mismatches = 0;
  }
  return fail_if_errors(env);
}

// One primary per width with a neighbour of every width next to it. The full run covers every
// primary (make top-neighbour-wide-full).
std::string test_neighbour_wide_40(Env &env, Args &args) {
  return run_wide_neighbours(env, wide_cases(1, 0), args.number("dbm", -55.0), (int)args.number("symbols", 245));
}
std::string test_neighbour_wide_80(Env &env, Args &args) {
  return run_wide_neighbours(env, wide_cases(2, 1), args.number("dbm", -55.0), (int)args.number("symbols", 245));
}
std::string test_neighbour_wide_160(Env &env, Args &args) {
  std::vector<WideCase> cases;
  for (const WideCase &c : wide_cases(3, 3))
    if (c.block > c.primary) cases.push_back(c);
  return run_wide_neighbours(env, cases, args.number("dbm", -55.0), (int)args.number("symbols", 245));
}

std::string neighbour_wide_merge(const std::vector<std::string> &records, Args &) {
  int expected = 0, seen = 0, reached = 0;
  uint64_t compared = 0, differ = 0;
  for (int bw = 1; bw <= 3; bw++)
    for (int primary = 0; primary < (1 << bw); primary++) expected += (int)wide_cases(bw, primary).size();
  std::map<int, std::array<int, 2>> by_width;
  for (const auto &line : records) {
    auto w = split(line);
    if (w.size() < 11 || w[0] != "wide") continue;
    seen++;
    const bool hit = std::stoi(w[5]) || std::stoi(w[6]) || std::stoi(w[7]) || std::stoi(w[8]);
    by_width[std::stoi(w[3])][0]++;
    by_width[std::stoi(w[3])][1] += hit;
    reached += hit;
    compared += std::stoull(w[9]);
    differ += std::stoull(w[10]);
    if (hit)
      std::printf("MISS W=%s primary %s, %s MHz neighbour at %s: DETECT +%s RISE +%s locks %s PD %s\n", w[1].c_str(),
                  w[2].c_str(), w[3].c_str(), w[4].c_str(), w[5].c_str(), w[6].c_str(), w[7].c_str(), w[8].c_str());
  }
  for (auto &entry : by_width)
    std::printf("%d MHz neighbours: %d cases, %d reached the primary\n", entry.first, entry.second[0], entry.second[1]);
  std::printf("ED bits compared with the model power %llu times, %llu differ\n", (unsigned long long)compared,
              (unsigned long long)differ);
  if (seen != expected) return std::to_string(seen) + " case records of " + std::to_string(expected);
  if (reached) return std::to_string(reached) + " of " + std::to_string(seen) + " wide neighbours reached the primary";
  if (differ || compared == 0) return "ED bitmap differs from the model power";
  return "";
}

std::string test_neighbour_wide_all(Env &env, Args &args) {
  std::vector<std::string> records;
  std::vector<WideCase> mine;
  int index = 0;
  for (int bw = 1; bw <= 3; bw++)
    for (int primary = 0; primary < (1 << bw); primary++)
      for (const WideCase &c : wide_cases(bw, primary))
        if (index++ % args.shards == args.shard) mine.push_back(c);
  std::string reason = run_wide_neighbours(env, mine, args.number("dbm", -55.0), (int)args.number("symbols", 245),
                                           &records);
  if (!reason.empty() || args.shards > 1) return reason;
  return neighbour_wide_merge(records, args);
}

// EVERY PRIMARY
// Every width with a non-primary subchannel (40, 80 and 160 MHz) and every
// primary index, one configuration per shard in turn. A 20 MHz channel has no
// other subchannel, so the guard has nothing to act on there. IGNORE_MAX stays
// at its reset value, because IGNORE now ends on loss against the packet
// reference; --ignore_max=<cycles> programs it for a run that needs it.
struct Placement {
  int bw, primary;
};

std::vector<Placement> placements() {
  std::vector<Placement> all;
  for (int bw = 1; bw <= 3; bw++)
    for (int primary = 0; primary < (1 << bw); primary++) all.push_back({bw, primary});
  return all;
}

std::string neighbour_all_merge(const std::vector<std::string> &records, Args &) {
  struct Tally {
    int packets = 0, locks = 0, pd = 0, detect = 0, rise = 0, ed_missing = 0;
    std::map<int, int> primaries;
  };
  std::map<int, Tally> tally;
  std::vector<std::string> misses;
  for (const auto &line : records) {
    auto w = split(line);
    if (w.size() < 11 || w[0] != "nbr") continue;
    const int width = std::stoi(w[1]), primary = std::stoi(w[2]);
    const int detect = std::stoi(w[5]), rise = std::stoi(w[6]), locks = std::stoi(w[7]), pd = std::stoi(w[8]);
    const bool ed_missing = w[9] == "1" && w[10] == "0";
    Tally &t = tally[width];
    t.packets++;
    t.primaries[primary]++;
    t.locks += locks > 0;
    t.pd += pd;
    t.detect += detect > 0;
    t.rise += rise > 0;
    t.ed_missing += ed_missing;
    if (locks || pd || detect || rise || ed_missing)
      misses.push_back("W=" + w[1] + " primary " + w[2] + " sub " + w[3] + " at " + w[4] + " dBm: DETECT +" + w[5] +
                       " RISE +" + w[6] + " locks " + w[7] + " PD " + w[8] + (ed_missing ? " ED bit never set" : ""));
  }
  int expected = 0, seen = 0;
  for (const Placement &place : placements()) expected += ((1 << place.bw) - 1) * 7;
  for (auto &entry : tally) {
    const Tally &t = entry.second;
    seen += t.packets;
    std::printf("W=%d: %d packets over %zu primaries, with a lock %d, PD %d, DETECT %d, RISE %d, ED bit missing %d\n",
                entry.first, t.packets, t.primaries.size(), t.locks, t.pd, t.detect, t.rise, t.ed_missing);
  }
  for (const auto &miss : misses) std::printf("MISS %s\n", miss.c_str());
  if (seen != expected) return std::to_string(seen) + " packet records of " + std::to_string(expected);
  if (!misses.empty()) return std::to_string(misses.size()) + " of " + std::to_string(seen) + " packets reached the primary";
  return "";
}

std::string test_neighbour_all(Env &env, Args &args) {
  std::vector<std::string> records;
  const std::vector<Placement> all = placements();
  for (size_t i = 0; i < all.size(); i++) {
    if ((int)(i % args.shards) != args.shard) continue;
    run_neighbours(env, all[i].bw, all[i].primary, &records, (int)args.number("ignore_max", 0));
  }
  std::string reason = fail_if_errors(env);
  if (!reason.empty() || args.shards > 1) return reason;
  return neighbour_all_merge(records, args);
}

TestRegistrar r1("neighbour-40", 4000000, test_neighbour_40);
TestRegistrar r2("neighbour-80", 8000000, test_neighbour_80);
TestRegistrar r3("neighbour-160", 16000000, test_neighbour_160);
TestRegistrar r5("neighbour-onset", 40000000, test_neighbour_onset);
TestRegistrar r6("neighbour-mask-40", 4000000, test_neighbour_mask_40);
TestRegistrar r7("neighbour-mask-80", 8000000, test_neighbour_mask_80);
TestRegistrar r8("neighbour-mask-160", 16000000, test_neighbour_mask_160);
TestRegistrar r9("neighbour-wide-40", 8000000, test_neighbour_wide_40);
TestRegistrar r10("neighbour-wide-80", 16000000, test_neighbour_wide_80);
TestRegistrar r11("neighbour-wide-160", 24000000, test_neighbour_wide_160);
TestRegistrar r12("neighbour-wide-all", 200000000, test_neighbour_wide_all, neighbour_wide_merge);
TestRegistrar r4("neighbour-all", 200000000, test_neighbour_all, neighbour_all_merge);

}  // namespace
