#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgdf_top.h"
#include "adc.h"
#include "check.h"
#include "demod.h"
#include "mac.h"
#include "regs.h"
#include "rfic.h"
#include "scoreboard.h"
#include "stim.h"
#include "verilated.h"

struct Args {
  std::string test;
  uint64_t seed = 1;
  int packets = 0;
  int64_t cycles = 0;
  int shard = 0, shards = 1;
  std::string merge;
  std::map<std::string, std::string> options;
  double number(const std::string &key, double fallback) const;
};

// APB4 master with a background poll of RX_STATUS between test transfers.
struct ApbTransfer {
  uint32_t addr = 0, data = 0;
  bool write = false;
  uint8_t strb = 0xf;
  bool poll = false;
  bool done = false;
  uint32_t rdata = 0;
  bool slverr = false;
  int64_t access_cycle = 0;
  int waits = 0;
};

struct StatusSample {
  int64_t cycle;  // the cycle the value belongs to (access cycle - 1)
  uint32_t value;
};

// A reception seen through ofdm_en / dsss_en, in ADC time.
struct EnableReception {
  bool dsss = false;
  int64_t t0 = -1, t1 = -1;
  int64_t rise_cycle = -1, fall_cycle = -1;
  bool cut_by_reset = false;
};

struct Strobe {
  int64_t cycle;
  int chain, index, lna;
};

class Env {
 public:
  explicit Env(const Args &args, int argc, char **argv);
  ~Env();

  // CLOCK
  void tick();
  void run(int64_t cycles);
  bool run_until(const std::function<bool()> &done, int64_t limit);
  int64_t now() const { return now_; }

  // RESET (rst_n low for `cycles`, then the block leaves reset RELEASE_EDGES edges later)
  static constexpr int RELEASE_EDGES = 3;
  void reset(int cycles = 4);
  void assert_reset();
  void release_reset();
  bool in_reset() const { return ts0_ < 0 || now_ < ts0_; }
  int64_t ts0() const { return ts0_; }
  uint32_t ts(int64_t cycle) const { return (uint32_t)((cycle - ts0_) & TS_MASK); }
  int64_t abs_of_ts(uint32_t ts) const;

  // APB
  uint32_t read(uint32_t addr, bool *slverr = nullptr);
  void write(uint32_t addr, uint32_t data, uint8_t strb = 0xf, bool *slverr = nullptr);
  uint32_t read(const std::string &name) { return read(reg(name).addr); }
  void write(const std::string &name, uint32_t data, uint8_t strb = 0xf) { write(reg(name).addr, data, strb); }
  void write_field(const std::string &name, const std::string &field, int value);
  uint32_t counter(int index) { return read(counter_addr(index)); }
  void counters(uint32_t out[NUM_COUNTERS]);
  void enable(bool on);
  void commit();
  // program a configuration and swap it in while the machine is idle
  bool configure(const std::function<void()> &writes, int64_t limit = 200000);
  bool polling = true;
  bool verbose = false;
  bool random_prot = false;  // drive a random pprot on every transfer, the block must ignore it
  ApbTransfer *issue(const ApbTransfer &transfer);

  // STATUS TRACE from the RX_STATUS poll
  std::vector<StatusSample> trace;
  int state_at(int64_t cycle, int64_t *sample_cycle = nullptr) const;
  uint32_t status_at(int64_t cycle, int64_t *sample_cycle = nullptr) const;
  int state() const { return trace.empty() ? -1 : (int)(trace.back().value & 15); }
  // exact state of a later cycle, read with the access phase in the cycle after it; -1 once it has passed
  int read_state_of(int64_t cycle);
  uint32_t status() const { return trace.empty() ? 0 : trace.back().value; }

  // AIR
  void transmit(const std::shared_ptr<Ppdu> &ppdu);
  void transmit(const Waveform &wave);
  // cut every waveform sent without a PPDU at `cycle`, PPDUs run on
  void stop_waves(int64_t cycle);
  bool noise = true;
  uint8_t adc_force_invalid = 0;  // chains held at adc_valid low
  // last word on the ADC pins of a chain, after the converter and the forced invalids
  std::function<void(int64_t now, int chain, int &i, int &q, bool &valid)> adc_override;
  int active_chains = 4;
  OperatingChannel channel;

  // ADC POWER HISTORY, |x|^2 per chain per cycle
  double adc_power_db(int chain, int64_t from, int64_t to) const;

  // MODELS
  Vgdf_top *dut;
  VerilatedContext *context;
  Args args;
  Checker check;
  Generator gen;
  Rfic rfic;
  Adc adc;
  Demod demod;
  Mac mac;
  std::mt19937_64 noise_rng;

  // RECORDS
  std::vector<EnableReception> enables;
  std::vector<Strobe> strobes;
  uint64_t strobe_in_lock = 0;
  uint64_t settled_checked = 0, settled_unchecked = 0;
  int64_t watchdog_cycles = 0;  // 0 = none
  bool watchdog_fired = false;
  int64_t last_fb_cycle = -1;
  std::function<void(Env &)> on_cycle;  // test hook, called before each edge
  std::function<void(int64_t cycle, uint32_t value)> on_poll;  // every RX_STATUS poll, with the cycle it reads

  void reconcile();

  // REFERENCE MODEL, on unless the run gives --scoreboard=0
  std::unique_ptr<Scoreboard> scoreboard;
  void final_checks(bool body_completed);

  // FIGURES
  double sim_seconds() const;
  uint64_t cycles_run() const { return (uint64_t)now_; }

 private:
  void drive_adc();
  void drive_apb();
  void drive_fb();
  void sample_outputs();
  void check_reset_outputs();
  void check_lock_window(const EnableReception &rx);

  int64_t now_ = 0;
  int64_t ts0_ = -1;
  int64_t release_cycle_ = -1;
  bool rst_n_ = false;
  std::deque<ApbTransfer> apb_queue_;
  std::unique_ptr<ApbTransfer> apb_current_;
  int apb_phase_ = 0;  // 0 idle, 1 setup, 2 access
  ApbTransfer apb_done_;
  std::vector<std::shared_ptr<Ppdu>> ppdus_;
  std::vector<Waveform> waves_;
  std::vector<std::array<float, 4>> adc_power_;  // ring
  bool prev_ofdm_en_ = false, prev_dsss_en_ = false;
  double start_time_;
  std::vector<int64_t> polled_;
  std::mt19937_64 prot_rng_{0x9e37};
};

int64_t us(double micro);
