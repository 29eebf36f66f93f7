#pragma once

#include <array>
#include <cstdint>

#include "ctl/gdf_ctl_model.h"
#include "gdf_model.h"

namespace gdf {

constexpr int kCounters = 37;
constexpr uint32_t kConfigBase = 0x100;
constexpr int kConfigWords = 42;  // 0x100 to 0x1A4

struct TopIn {
  uint8_t adc_valid = 0;
  int adc_i[kMaxChains] = {0, 0, 0, 0};  // 12-bit words as on the port
  int adc_q[kMaxChains] = {0, 0, 0, 0};
  bool psel = false, penable = false, pwrite = false;
  uint32_t paddr = 0, pwdata = 0;
  uint8_t pstrb = 0;
  bool fb_valid = false;
  uint32_t fb_rx_num = 0, fb_kind = 0;
  bool fb_ok = false;
  uint32_t fb_format = 0, fb_bw = 0, fb_bss_color = 0, fb_ppdu_end = 0, fb_field_end = 0;
  bool tready[kStreams] = {true, true, true, true, true};
};

struct TopOut {
  bool tvalid[kStreams] = {};
  Beat beat[kStreams];
  bool lanes_defined[kStreams] = {};  // leg inside the operating channel and past the filter start-up
  uint32_t rfic_index[kMaxChains] = {}, rfic_lna[kMaxChains] = {};
  uint8_t rfic_strobe = 0;
  bool rx_start = false, rx_end = false;
  uint32_t rx_end_reason = 0;
  bool cca_primary_busy = true;
  uint32_t cca_ed_bitmap = 0;
  bool cca_sec20_busy = false, cca_sec40_busy = false, cca_sec80_busy = false;
  bool ofdm_en = false, dsss_en = false;
  bool pready = false, pslverr = false;
  uint32_t prdata = 0;
};

// Register shape of one configuration word, typed from the register map
struct ConfigWord {
  uint32_t writable = 0;
  uint32_t reset = 0;
};

class TopModel {
 public:
  TopModel(const ChzCoefficients &coefficients, const std::array<ConfigWord, kConfigWords> &shape,
           int num_chains = kMaxChains);
  // First cycle after reset: every unit at its reset state, timestamp 0.
  void reset();
  // Outputs of the current cycle for its inputs, then the clock edge.
  void step(const TopIn &in, TopOut &out);

  // STATE FOR REPORTS
  uint32_t state() const { return fsm_state_; }
  uint32_t mode() const { return active_[0]; }
  uint32_t active(uint32_t addr) const { return active_[(addr - kConfigBase) >> 2]; }
  uint32_t counter(int index) const { return counter_[index]; }
  bool enabled() const { return enable_; }
  uint64_t cycle() const { return cycle_; }
  int64_t last_swap() const { return last_swap_; }
  // short-window and long-window powers as the event and CCA units see them
  const PwrShort &short_power() const { return short_; }
  const PwrLong &long_power() const { return long_; }
  const ctl::FsmModel &fsm() const { return fsm_; }
  // event outputs as the state machine reads them in the next cycle
  const ctl::EvtModel &evt() const { return evt_; }
  const ctl::OfdModel &ofd() const { return ofd_; }
  // DC-offset accumulator of a chain, 16 fraction bits
  int64_t dc_accumulator(int chain, int rail) const { return adc_[chain].accumulator(rail); }

 private:
  // CONFIGURATION DECODE
  uint32_t field(uint32_t addr, int lsb, int width) const;
  int signed_field(uint32_t addr, int lsb, int width) const;
  void decode();
  bool commit_valid(uint32_t mode) const;

  // REGISTERS
  bool mapped(uint32_t word_addr) const;
  uint32_t read(uint32_t word_addr) const;

  int num_chains_;
  std::array<ConfigWord, kConfigWords> shape_;
  ChzModel chz_;
  PwrModel pwr_;
  std::array<AdcModel, kMaxChains> adc_;
  ctl::EvtModel evt_;
  ctl::CcaModel cca_;
  ctl::GclModel gcl_;
  ctl::FsmModel fsm_;
  ctl::OfdModel ofd_;
  ctl::DssModel dss_;

  uint64_t cycle_ = 0;
  uint32_t ts_ = 0;

  // REGISTER BLOCK
  std::array<uint32_t, kConfigWords> program_{}, active_{};
  bool enable_ = false;
  bool commit_pending_ = false;
  bool refused_ = false, swapped_ = false;
  uint32_t ovf_status_ = 0;
  std::array<uint32_t, kCounters> counter_{};

  // status sources of the previous cycle, read by the status registers
  struct Status {
    uint32_t rx_status = 0, cca_status = 1, p20_power = 0;
    uint32_t chain_gain[kMaxChains] = {}, chain_power[kMaxChains] = {}, ed_power[kLegs] = {};
  } status_;

  // decoded active configuration
  AdcConfig adc_cfg_;
  ChzConfig chz_cfg_;
  PwrConfig pwr_cfg_;
  ctl::EvtConfig evt_cfg_;
  ctl::CcaConfig cca_cfg_;
  ctl::GclConfig gcl_cfg_;
  ctl::FsmConfig fsm_cfg_;
  ctl::DetIn det_cfg_;

  // power levels, held between their valid pulses
  PwrShort short_{};
  bool short_drop_ = false;  // short_full held low from the cycle after a clear or settle end
  PwrLong long_{};
  bool hist_pending_ = false;
  uint64_t hist_due_ = 0;
  PwrHist hist_{};
  bool prev_enable_ = false;

  uint32_t fsm_state_ = ctl::kInit;
  bool drop_long_full_ = false;
  int64_t last_swap_ = -1;

  // Lanes are compared from this many cycles after a reset or a new route, because the
  // filter memory before it is not specified, and up to this many cycles before a new route.
  static constexpr int kLanesSettle = 1300;
  ChzRoute route_now_, route_before_;
  uint32_t route_change_ts_ = 0;
};

}  // namespace gdf
