#pragma once
#include <functional>
#include <string>
#include <vector>

#include "env.h"

// A test returns an empty string on pass, or the reason of its failure.
using TestBody = std::function<std::string(Env &, Args &)>;
using MergeBody = std::function<std::string(const std::vector<std::string> &, Args &)>;

struct TestEntry {
  std::string name;
  TestBody body;
  MergeBody merge;  // evaluates the records of every shard, for sharded tests
  int64_t watchdog;
};

std::vector<TestEntry> &test_registry();

struct TestRegistrar {
  TestRegistrar(const char *name, int64_t watchdog, TestBody body, MergeBody merge = nullptr) {
    test_registry().push_back({name, body, merge, watchdog});
  }
};

// RECORDS shared between a shard and the merge step
void record(std::vector<std::string> &records, const std::string &line);
std::vector<std::string> split(const std::string &line);

// COMMON SEQUENCES
void bring_up(Env &env, const std::function<void()> &writes = nullptr);
bool wait_listen(Env &env, int64_t limit);
bool wait_quiet(Env &env, int64_t listen_cycles, int64_t limit);
bool wait_state(Env &env, const std::function<bool(int)> &accept, int64_t limit);
std::shared_ptr<Ppdu> send(Env &env, const std::shared_ptr<Ppdu> &ppdu);
const EnableReception *lock_in(Env &env, int64_t from, int64_t to, bool dsss);
std::string fail_if_errors(Env &env, const std::string &reason = "");
double noise_dbm_20mhz(const Env &env);

// One packet on air, run until it is over and collect what the ports showed.
struct PacketResult {
  std::shared_ptr<Ppdu> ppdu;
  const EnableReception *rx = nullptr;
  double lock_us = -1;
  bool rx_start = false;
  int reason = -1;
  int64_t rx_end = -1;
};
PacketResult receive(Env &env, const std::shared_ptr<Ppdu> &ppdu, int64_t after_end,
                     const std::function<void()> &each_cycle = nullptr);
// A PPDU wider than 20 MHz is a non-HT duplicate over the block holding the
// primary, at `dbm` in total.
std::shared_ptr<Ppdu> legacy(Env &env, double dbm, int64_t start, int data_symbols = 2, bool impair = true,
                             int bw = 0);
