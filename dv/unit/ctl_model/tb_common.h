#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "verilated.h"

#ifndef CTLM_CHAINS
#define CTLM_CHAINS 4
#endif

// NUM_CHAINS of the build under test
constexpr int kChainsBuilt = CTLM_CHAINS;

namespace tb {

// WIDE PORT ACCESS
template <typename W>
inline void put_field(W &word, int lsb, int bits, uint32_t value) {
  for (int i = 0; i < bits; ++i) {
    int b = lsb + i;
    uint32_t bit = (value >> i) & 1u;
    word[b / 32] = (word[b / 32] & ~(1u << (b % 32))) | (bit << (b % 32));
  }
}

template <typename W>
inline uint32_t get_field(const W &word, int lsb, int bits) {
  uint32_t value = 0;
  for (int i = 0; i < bits; ++i) {
    int b = lsb + i;
    value |= ((word[b / 32] >> (b % 32)) & 1u) << i;
  }
  return value;
}

// Keeps the bits of a packed per-chain port that the build has.
inline uint64_t chains_only(uint64_t value, int bits_per_chain) {
  const int bits = kChainsBuilt * bits_per_chain;
  return bits >= 64 ? value : (value & ((1ull << bits) - 1));
}

inline uint64_t put64(uint64_t word, int lsb, int bits, uint64_t value) {
  uint64_t mask = ((bits >= 64) ? ~0ull : ((1ull << bits) - 1)) << lsb;
  return (word & ~mask) | ((value << lsb) & mask);
}

inline uint32_t get64(uint64_t word, int lsb, int bits) {
  return static_cast<uint32_t>((word >> lsb) & ((1ull << bits) - 1));
}

// RESULT
class Result {
 public:
  // Tests of the one-chain build are named ctlm1_*.
  explicit Result(const std::string &name)
      : name_(kChainsBuilt == 1 && name.rfind("ctlm_", 0) == 0 ? "ctlm1_" + name.substr(5) : name) {}

  void error(uint64_t cycle, const std::string &what) {
    if (errors_ < 20) std::printf("cycle %llu: %s\n", static_cast<unsigned long long>(cycle), what.c_str());
    if (errors_ == 0) first_ = what;
    ++errors_;
  }

  template <typename T>
  void compare(uint64_t cycle, const char *signal, T seen, T expected) {
    if (seen != expected)
      error(cycle, std::string(signal) + " seen " + std::to_string(static_cast<long long>(seen)) + " expected " +
                       std::to_string(static_cast<long long>(expected)));
  }

  void require(bool condition, const std::string &what) {
    if (!condition) error(0, "coverage: " + what);
  }

  int finish() const {
    if (errors_ == 0) {
      std::printf("PASS %s\n", name_.c_str());
      return 0;
    }
    std::printf("FAIL %s: %d mismatches, first: %s\n", name_.c_str(), errors_, first_.c_str());
    return 1;
  }

  bool failed() const { return errors_ != 0; }
  int errors() const { return errors_; }
  const std::string &name() const { return name_; }

 private:
  std::string name_;
  int errors_ = 0;
  std::string first_;
};

// RESET
// Reset asserted with the clock low and held over three rising edges. The reset stays asserted,
// so that the caller can compare the reset values before release_reset().
template <typename Dut>
inline void hold_reset(Dut &dut) {
  dut.clk = 0;
  dut.rst_n = 1;
  dut.eval();
  dut.rst_n = 0;
  dut.eval();
  for (int i = 0; i < 3; ++i) {
    dut.clk = 0;
    dut.eval();
    dut.clk = 1;
    dut.eval();
  }
  dut.clk = 0;
  dut.eval();
}

template <typename Dut>
inline void release_reset(Dut &dut) {
  dut.rst_n = 1;
  dut.eval();
}

inline int rand_int(std::mt19937_64 &rng, int lo, int hi) {
  return std::uniform_int_distribution<int>(lo, hi)(rng);
}

inline bool chance(std::mt19937_64 &rng, double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }

inline int clamp12(int v) { return v > 2047 ? 2047 : (v < -2048 ? -2048 : v); }

}  // namespace tb
