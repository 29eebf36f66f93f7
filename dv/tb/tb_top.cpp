#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <sstream>

#include "tests.h"

std::vector<TestEntry> &test_registry() {
  static std::vector<TestEntry> registry;
  return registry;
}

double Stats::mean() const {
  double sum = 0;
  for (double v : values) sum += v;
  return values.empty() ? NAN : sum / values.size();
}
double Stats::max() const { return values.empty() ? NAN : *std::max_element(values.begin(), values.end()); }
double Stats::min() const { return values.empty() ? NAN : *std::min_element(values.begin(), values.end()); }
double Stats::quantile(double q) const {
  if (values.empty()) return NAN;
  std::vector<double> sorted = values;
  std::sort(sorted.begin(), sorted.end());
  size_t index = std::min(sorted.size() - 1, (size_t)std::ceil(q * sorted.size()) - (q > 0 ? 1 : 0));
  return sorted[index];
}
double Stats::fraction_at_most(double limit) const {
  if (values.empty()) return NAN;
  size_t count = 0;
  for (double v : values) count += v <= limit;
  return (double)count / values.size();
}

void record(std::vector<std::string> &records, const std::string &line) {
  records.push_back(line);
  std::printf("REC %s\n", line.c_str());
}

std::vector<std::string> split(const std::string &line) {
  std::istringstream stream(line);
  std::vector<std::string> words;
  std::string word;
  while (stream >> word) words.push_back(word);
  return words;
}

// COMMON SEQUENCES
bool wait_state(Env &env, const std::function<bool(int)> &accept, int64_t limit) {
  return env.run_until([&] { return accept(env.state()); }, limit);
}

bool wait_listen(Env &env, int64_t limit) {
  return wait_state(env, [](int s) { return s == ST_LISTEN; }, limit);
}

// LISTEN held for `listen_cycles` with no reception open
bool wait_quiet(Env &env, int64_t listen_cycles, int64_t limit) {
  int64_t deadline = env.now() + limit;
  while (env.now() < deadline) {
    if (!wait_listen(env, deadline - env.now())) return false;
    int64_t since = env.now();
    bool held = env.run_until([&] { return env.state() != ST_LISTEN || env.now() - since >= listen_cycles; },
                              deadline - env.now());
    if (held && env.state() == ST_LISTEN && !env.mac.open()) return true;
  }
  return false;
}

void bring_up(Env &env, const std::function<void()> &writes) {
  env.reset(4);
  env.run(4);
  if (writes) {
    if (!env.configure(writes)) return;
  } else {
    env.enable(true);
  }
  // flush after enable or swap, then the 4 us history of the rise detector
  wait_quiet(env, 2560 + us(5), us(200));
}

std::shared_ptr<Ppdu> send(Env &env, const std::shared_ptr<Ppdu> &ppdu) {
  env.transmit(ppdu);
  return ppdu;
}

const EnableReception *lock_in(Env &env, int64_t from, int64_t to, bool dsss) {
  for (const auto &rx : env.enables)
    if (rx.dsss == dsss && rx.t0 >= from && rx.t0 < to) return &rx;
  return nullptr;
}

std::string fail_if_errors(Env &env, const std::string &reason) {
  if (!reason.empty()) return reason;
  if (env.check.count()) return std::to_string(env.check.count()) + " errors, first: " + env.check.first();
  return "";
}

double noise_dbm_20mhz(const Env &env) { return -174.0 + env.rfic.nf_db + 10.0 * std::log10(20e6); }

// MAIN
int main(int argc, char **argv) {
  Args args;
  std::string name;
  for (int i = 1; i < argc; i++) {
    std::string word = argv[i];
    auto value = [&]() -> std::string { return i + 1 < argc ? argv[++i] : ""; };
    if (word == "--test") args.test = value();
    else if (word == "--name") name = value();
    else if (word == "--seed") args.seed = std::stoull(value());
    else if (word == "--packets") args.packets = std::stoi(value());
    else if (word == "--cycles") args.cycles = std::stoll(value());
    else if (word == "--shard") args.shard = std::stoi(value());
    else if (word == "--shards") args.shards = std::stoi(value());
    else if (word == "--merge") args.merge = value();
    else if (word.rfind("--", 0) == 0 && word.find('=') != std::string::npos)
      args.options[word.substr(2, word.find('=') - 2)] = word.substr(word.find('=') + 1);
    else if (word == "--list") {
      for (auto &entry : test_registry()) std::printf("%s\n", entry.name.c_str());
      return 0;
    } else if (word[0] != '+' && args.test.empty()) args.test = word;
  }
  if (name.empty()) name = args.test;

  const TestEntry *entry = nullptr;
  for (auto &candidate : test_registry())
    if (candidate.name == args.test) entry = &candidate;
  if (!entry) {
    std::printf("FAIL %s: no such test in the registry\n", name.c_str());
    return 1;
  }

  // MERGE OF SHARD RECORDS
  if (!args.merge.empty()) {
    if (!entry->merge) {
      std::printf("FAIL %s: test has no merge step\n", name.c_str());
      return 1;
    }
    std::ifstream file(args.merge);
    if (!file) {
      std::printf("FAIL %s: cannot read %s\n", name.c_str(), args.merge.c_str());
      return 1;
    }
    std::vector<std::string> records;
    std::string line;
    while (std::getline(file, line))
      if (line.rfind("REC ", 0) == 0) records.push_back(line.substr(4));
    std::string reason = entry->merge(records, args);
    if (reason.empty()) std::printf("PASS %s\n", name.c_str());
    else std::printf("FAIL %s: %s\n", name.c_str(), reason.c_str());
    return reason.empty() ? 0 : 1;
  }

  std::printf("test %s seed %llu shard %d of %d\n", args.test.c_str(), (unsigned long long)args.seed,
              args.shard, args.shards);
  Env env(args, argc, argv);
  env.watchdog_cycles = args.cycles > 0 ? args.cycles * 2 + 2000000 : entry->watchdog;
  std::string reason;
  bool completed = false;
  try {
    reason = entry->body(env, args);
    completed = true;
    env.final_checks(true);
  } catch (const std::exception &error) {
    if (reason.empty()) reason = error.what();
    if (!completed) env.final_checks(false);
  }
  if (reason.empty()) env.reconcile();
  reason = fail_if_errors(env, reason);
  double seconds = env.sim_seconds();
  std::printf("cycles %llu in %.1f s, %.0f cycles/s\n", (unsigned long long)env.cycles_run(), seconds,
              env.cycles_run() / std::max(seconds, 1e-9));
  std::printf("lock settled checks %llu, unchecked %llu, strobes in lock windows %llu\n",
              (unsigned long long)env.settled_checked, (unsigned long long)env.settled_unchecked,
              (unsigned long long)env.strobe_in_lock);
  if (reason.empty()) std::printf("PASS %s\n", name.c_str());
  else std::printf("FAIL %s: %s\n", name.c_str(), reason.c_str());
  return reason.empty() ? 0 : 1;
}

PacketResult receive(Env &env, const std::shared_ptr<Ppdu> &ppdu, int64_t after_end,
                     const std::function<void()> &each_cycle) {
  PacketResult result;
  result.ppdu = ppdu;
  size_t packets = env.mac.packets.size();
  env.transmit(ppdu);
  env.run_until(
      [&] {
        if (each_cycle) each_cycle();
        return env.now() >= ppdu->end + after_end;
      },
      ppdu->end + after_end - env.now() + 1);
  env.reconcile();
  bool dsss = ppdu->spec.format == FMT_DSSS;
  result.rx = lock_in(env, ppdu->start - us(1), ppdu->end, dsss);
  if (result.rx) result.lock_us = (double)(result.rx->t0 - ppdu->start) / CYCLES_PER_US;
  for (size_t i = packets; i < env.mac.packets.size(); i++) {
    result.rx_start = true;
    result.reason = env.mac.packets[i].reason;
    result.rx_end = env.mac.packets[i].end;
  }
  return result;
}

std::shared_ptr<Ppdu> legacy(Env &env, double dbm, int64_t start, int data_symbols, bool impair, int bw) {
  PpduSpec spec;
  spec.bw = bw;
  spec.power_dbm = dbm;
  spec.data_symbols = data_symbols;
  if (impair) {
    spec.channel.taps = 4;
    spec.channel.spread_ns = 40;
    spec.channel.tap_spacing_ns = 25;
    spec.channel.cfo_hz = env.gen.uniform(-100e3, 100e3);
  }
  return std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, start));
}
