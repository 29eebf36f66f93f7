// Unit testbench of the counter bank at a 4-bit width, where saturation is reachable.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>

#include "Vgdf_csr_cnt.h"
#include "verilated.h"

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  const int kCount = 8;
  const uint32_t kMax = 15;
  Vgdf_csr_cnt *dut = new Vgdf_csr_cnt;
  std::mt19937 rng(777);
  uint32_t model[kCount] = {};
  int errors = 0;
  bool saw_saturation = false;
  bool saw_clear_with_inc = false;

  dut->clk = 0;
  dut->rst_n = 0;
  dut->clear = 0;
  dut->inc = 0;
  dut->eval();
  dut->clk = 1;
  dut->eval();
  dut->clk = 0;
  dut->rst_n = 1;
  dut->eval();

  for (int cycle = 0; cycle < 20000; ++cycle) {
    uint32_t inc = rng() & ((1u << kCount) - 1u);
    if (cycle % 7 == 0) inc = 0xFF;
    bool clear = (rng() % 97) == 0;
    dut->inc = inc;
    dut->clear = clear;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    for (int i = 0; i < kCount; ++i) {
      if (clear) {
        if (inc & (1u << i)) saw_clear_with_inc = true;
        model[i] = 0;
      } else if ((inc >> i) & 1u) {
        if (model[i] == kMax) saw_saturation = true;
        if (model[i] < kMax) ++model[i];
      }
      uint32_t got = (uint32_t)((dut->count >> (4 * i)) & 0xF);
      if (got != model[i]) {
        if (errors < 10) std::printf("ERROR cycle %d counter %d read %u expected %u\n", cycle, i, got, model[i]);
        ++errors;
      }
    }
  }
  if (!saw_saturation || !saw_clear_with_inc) {
    std::printf("FAIL csr_counter_saturation: stimulus missed saturation or clear with increment\n");
    return 1;
  }
  delete dut;
  if (errors) {
    std::printf("FAIL csr_counter_saturation: %d errors\n", errors);
    return 1;
  }
  std::printf("PASS csr_counter_saturation\n");
  return 0;
}
