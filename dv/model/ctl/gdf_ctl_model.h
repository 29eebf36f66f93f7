#pragma once

#include <array>
#include <cstdint>

namespace gdf {
namespace ctl {

// FIXED NUMBERS
constexpr int kChains = 4;
constexpr int kLegs = 8;
constexpr int kDataLat = 1216;
constexpr uint32_t kTsMask = 0xFFFFFF;

inline int sx(uint32_t value, int bits) {
  uint32_t m = 1u << (bits - 1);
  value &= (bits >= 32) ? ~0u : ((1u << bits) - 1);
  return static_cast<int>(value ^ m) - static_cast<int>(m);
}

inline int ts_diff(uint32_t a, uint32_t b) { return sx((a - b) & kTsMask, 24); }

inline int sat10(int value) { return value > 511 ? 511 : (value < -512 ? -512 : value); }

// EVENTS

struct EvtConfig {
  uint32_t chain_mask = 0xF;
  uint32_t bw = 0;
  uint32_t primary = 0;
  uint32_t sat_thresh = 0;
  uint32_t clip_win = 0;
  int det_thresh = 0;
  int rise_thresh = 0;
  uint32_t rise_one = 0;  // added to rise_thresh with one active chain
  int loss_thresh = 0;
  uint32_t loss_hold = 0;
  int nbr_margin = 0;
  uint32_t short_win = 16;
  uint32_t nbr_hold = 24;  // short updates after the last one over the margin
  uint32_t nbr_quiet = 8;  // short updates below the margin before nbr_quiet
  uint32_t onset_wait = 4;  // near updates a rise waits out
  uint32_t rise_wait = 82;  // short updates after a settle before a rise can be taken
  int onset_drop = 44;  // q-dB under the margin at which a neighbour is near an onset
};

struct EvtIn {
  bool enable = false;
  bool clear = false;
  EvtConfig cfg;
  std::array<uint32_t, kChains> clip_count{};
  bool gain_write = false;
  bool settling = false;
  bool dc_load = false;  // a DC load of any chain
  bool short_valid = false;
  int p20_dbm = 0;
  int p20_old_dbm = 0;
  int loss_dbm = 0;  // primary power less its component at the ADC's zero frequency
  std::array<int, kLegs> sub_dbm{};
  bool short_full = false;
  bool ign_loss_en = false;  // IGNORE loss level in force
  int ign_loss_dbm = -2048;
};

struct EvtOut {
  bool sat = false;
  bool detect = false;
  bool rise = false;
  bool loss = false;
  bool nbr_block = false;
  bool nbr_quiet = false;
  int nbr_level = -2048;  // highest other subchannel of the last update
  bool nbr_take = false;  // the level rule acts on that update, outside the write blank
  uint32_t cnt_inc = 0;
};

class EvtModel {
 public:
  explicit EvtModel(int num_chains = kChains) : num_chains_(num_chains) { reset(); }
  void reset();
  void step(const EvtIn &in);
  const EvtOut &out() const { return out_; }

 private:
  int num_chains_;
  EvtOut out_;
  uint32_t mask_count_ = 0;
  bool sat1_ = false;
  bool valid1_ = false;
  bool qual1_ = false;
  bool ready1_ = false;  // rise wait over for the sample in stage 1
  bool det1_ = false;
  bool full1_ = false;
  bool fresh1_ = false;  // stage 1 sample outside the write blank
  int level1_ = -2048;  // highest other subchannel, with the channel of the stage 1 cycle
  bool low1_ = false;
  int diff1_ = 0;
  int ref1_ = 0;
  int old_ref1_ = 0;   // p20_old_dbm plus the margin
  int near_ref1_ = 0;  // the same, 15 dB lower
  std::array<int, kLegs> sub1_{};
  bool below_ = false;
  uint32_t hold_count_ = 0;
  uint32_t nbr_hold_ = 0;  // short updates the neighbour block still holds
  uint32_t rise_wait_ = 0;  // short updates before the 4 us reference follows the last settle
  uint32_t onset_count_ = 0;  // near updates without a guard hit, up to the onset wait
  uint32_t flight_count_ = 0;  // cycles after a write or settle while old updates can arrive
  uint32_t load_count_ = 0;  // short updates whose window can still hold a DC load
};

// CLEAR-CHANNEL ASSESSMENT

struct CcaConfig {
  uint32_t bw = 0;
  uint32_t primary = 0;
  int ed_thresh = 0;
  uint32_t hyst = 0;
  int s20_thresh = 0;
  int s40_thresh = 0;
  int s80_thresh = 0;
};

struct CcaIn {
  bool enable = false;
  bool clear = false;
  CcaConfig cfg;
  bool long_valid = false;
  std::array<int, kLegs> ed_dbm{};
  int s40_dbm = 0;
  int s80_dbm = 0;
  bool long_full = false;
  bool pd_busy = false;
};

struct CcaOut {
  bool primary_busy = true;
  uint32_t ed_bitmap = 0;
  bool sec20_busy = false;
  bool sec40_busy = false;
  bool sec80_busy = false;
};

class CcaModel {
 public:
  CcaModel() { reset(); }
  void reset();
  void step(const CcaIn &in);
  const CcaOut &out() const { return out_; }

 private:
  static constexpr int kStates = kLegs + 3;  // ed[0..7], s20, s40, s80
  CcaOut out_;
  bool valid1_ = false;
  std::array<int, kStates> diff1_{};
  std::array<bool, kStates> busy_{};
  bool fresh_ = false;
};

// GAIN CONTROL

struct GclConfig {
  uint32_t chain_mask = 0xF;
  uint32_t bw = 0;
  uint32_t settle = 64;
  std::array<uint32_t, 4> lna_gain{};  // whole dB per LNA state
  std::array<uint32_t, 4> step_index{};
  std::array<uint32_t, 4> step_lna{};
  int ta = 0;
  int td = 0;
  uint32_t loop_n = 16;
  uint32_t loop_dev = 4;
  uint32_t loop_large = 1;
  uint32_t loop_small = 3;
  bool track_en = false;
  uint32_t hist_wait = 255;  // cycles a relock waits for its history after hist_req
};

struct GclIn {
  bool enable = false;
  bool clear = false;
  GclConfig cfg;
  uint32_t ts_now = 0;
  bool cmd_init = false;
  bool cmd_coarse = false;
  bool cmd_fine = false;
  bool cmd_hold = false;
  bool cmd_relock = false;
  uint32_t cmd_relock_bw = 0;
  uint32_t cmd_stf_ts = 0;
  uint32_t cmd_ltf_ts = 0;
  bool short_valid = false;
  std::array<int, kChains> adc_dbfs{};
  std::array<int, kChains> p20_dbfs{};
  std::array<bool, kChains> short_fill{};
  bool hist_done = false;
  std::array<int, kChains> hist_dbfs{};
};

struct GclOut {
  bool hist_req = false;
  uint32_t hist_bw = 0;
  uint32_t hist_ts = 0;
  std::array<uint32_t, kChains> rfic_index{};
  std::array<uint32_t, kChains> rfic_lna{};
  std::array<bool, kChains> rfic_strobe{};
  std::array<bool, kChains> dc_freeze{};
  std::array<bool, kChains> settling{};
  std::array<bool, kChains> settle_end{};
  std::array<uint32_t, kChains> rho{};
  std::array<int, kChains> theta{};
  bool relock_valid = false;
  uint32_t relock_ts = 0;
  uint32_t step = 0;
  bool settle_busy = false;
  bool settle_done = false;
  bool settled = false;
  bool relock_done = false;
  bool relock_late = false;
};

class GclModel {
 public:
  explicit GclModel(int num_chains = kChains) : num_chains_(num_chains) { reset(); }
  void reset();
  void step(const GclIn &in);
  // settled is formed from the chain mask of the cycle it is read in.
  GclOut out(const GclIn &in) const;
  uint32_t settle_count() const { return settle_count_; }
  bool relock_pending() const { return relock_pending_; }
  uint64_t fine_lna_moves() const { return fine_lna_moves_; }
  uint64_t relock_drops() const { return relock_drops_; }

 private:
  uint64_t fine_lna_moves_ = 0;  // fine writes that changed the LNA state, for coverage
  struct LoopSample {
    bool valid = false;
    int step = 0;
    bool within = false;
  };

  bool active(const GclConfig &cfg, int n) const { return n < num_chains_ && ((cfg.chain_mask >> n) & 1); }
  void stop_loops();

  int num_chains_;
  GclOut out_;

  // settle counter, one for every chain
  uint32_t settle_count_ = 0;
  std::array<bool, kChains> written_{};

  // fine write pipeline, stage 0 is the command cycle
  bool fine_valid_[2] = {false, false};
  std::array<int, kChains> fine_ca_{};
  std::array<int, kChains> fine_cd_{};

  // loop per chain
  std::array<bool, kChains> loop_on_{};
  std::array<bool, kChains> loop_wait_settle_{};
  std::array<bool, kChains> chain_settled_{};
  std::array<uint32_t, kChains> run_{};
  std::array<std::array<LoopSample, 2>, kChains> loop_pipe_{};

  // relock
  bool relock_pending_ = false;
  uint32_t relock_age_ = 0;  // cycles since cmd_relock
  uint32_t relock_ltf_ts_ = 0;
  uint64_t relock_drops_ = 0;
};

// RECEIVE STATE MACHINE

enum FsmState {
  kInit = 0,
  kSettle = 1,
  kListen = 2,
  kCoarse = 3,
  kFine = 4,
  kClassify = 5,
  kOfdmSig = 6,
  kRxHold = 7,
  kDsssSfd = 8,
  kDsssHdr = 9,
  kRifs = 10,
  kIgnore = 11
};

enum Reason { kEnd = 0, kLoss = 1, kObss = 2, kSigErr = 3, kTimeout = 4, kDisable = 5 };

enum FbKind { kLsig = 0, kHtSig = 1, kVhtSigA = 2, kHeSigA = 3, kHeSigB = 4, kSfd = 5, kHdr = 6 };

enum Format { kLegacy = 0, kHtMf = 1, kHtGf = 2, kVht = 3, kHeSu = 4, kHeErSu = 5, kHeMu = 6, kDsss = 7 };

// cnt_inc bit = counter index - 4
enum FsmCount {
  kCntLegacy = 0,
  kCntHt = 1,
  kCntVht = 2,
  kCntHe = 3,
  kCntDsss = 4,
  kCntDsss5g = 5,
  kCntWatchdog = 6,
  kCntSigFail = 7,
  kCntTimeout = 8,
  kCntObss = 9,
  kCntStale = 10,
  kCntLateRelock = 11,
  kCntSatStep3 = 12,
  kCntRxStart = 13,
  kCntRxAbort = 14,
  kCntRifs = 15
};

struct FsmConfig {
  uint32_t band = 0;
  uint32_t bw = 0;
  bool dsss_en = true;
  bool rifs_en = false;
  bool color_en = false;
  bool obss_en = false;
  uint32_t bss_color = 0;
  uint32_t wdog = 4000;
  uint32_t sig_to = 4000;
  uint32_t sfd_to = 4000;
  uint32_t hdr_to = 4000;
  uint32_t ign_max = 10000;
  uint32_t rifs_range = 40;
  uint32_t rifs_wait = 640;
  uint32_t flush = 100;
  uint32_t decode_max = 960;
  uint32_t loss_hold = 1280;  // LOSS_HOLD, bounds the loss that ends OFDM_SIG before a report
  int obss_thresh = 0;
  int ign_drop = 80;  // q-dB, IGNORE loss level below the packet reference
  int cap_margin = 24;  // q-dB, IGNORE capture above the capture reference
  int nbr_margin = 64;  // q-dB, NBR_MARGIN
  uint32_t lock_deadline = 2047;  // OFDM lock deadline less one, cycles
  uint32_t fine_wait = 16;  // short updates after a detect before the fine measurement
  uint32_t rifs_win = 28;  // short updates of the RIFS power match
};

struct FsmIn {
  bool enable = false;
  uint32_t ts_now = 0;
  FsmConfig cfg;
  bool evt_sat = false;
  bool evt_detect = false;
  bool evt_rise = false;
  bool evt_loss = false;
  bool evt_nbr_block = false;
  bool evt_nbr_quiet = false;
  int evt_nbr_level = -2048;
  bool evt_nbr_take = false;
  bool ofd_detect = false;
  bool dss_detect = false;
  bool short_valid = false;
  bool short_full = false;
  int p20_dbm = 0;
  uint32_t short_win = 16;  // SHORT_WIN as it acts, 4 to 32
  uint32_t gcl_step = 0;
  bool gcl_settle_busy = false;
  bool gcl_settle_done = false;
  bool gcl_settled = false;
  bool gcl_relock_done = false;
  bool gcl_relock_late = false;
  bool fb_valid = false;
  uint32_t fb_rx_num = 0;
  uint32_t fb_kind = 0;
  bool fb_ok = false;
  uint32_t fb_format = 0;
  uint32_t fb_bw = 0;
  uint32_t fb_bss_color = 0;
  uint32_t fb_ppdu_end = 0;
  uint32_t fb_field_end = 0;
  bool streams_idle = true;
  bool commit_pending = false;
  bool evq_room = true;
};

struct FsmOut {
  bool cmd_init = false;
  bool cmd_coarse = false;
  bool cmd_fine = false;
  bool cmd_hold = false;
  bool cmd_relock = false;
  uint32_t cmd_relock_bw = 0;
  uint32_t cmd_stf_ts = 0;
  uint32_t cmd_ltf_ts = 0;
  bool corr_restart = false;
  bool rx_lock = false;
  bool rx_lock_kind = false;
  uint32_t rx_lock_ts = 0;
  uint32_t rx_lock_num = 0;
  bool rx_close = false;
  bool rx_close_abort = false;
  uint32_t rx_close_ts = 0;
  bool rx_start = false;
  bool rx_end = false;
  uint32_t rx_end_reason = 0;
  bool pd_busy = false;
  bool swap = false;
  bool flushing = false;
  uint32_t state = kInit;
  uint32_t rx_num = 0;
  bool rx_open = false;
  uint32_t cnt_inc = 0;
  bool dc_hold = false;
  bool dc_restore = false;
  int ign_loss_dbm = -2048;
  bool lock_defer_inc = false;
  bool lock_late_inc = false;
};

class FsmModel {
 public:
  FsmModel() = default;
  void reset();
  // Registered outputs plus the combinational swap of this cycle.
  FsmOut out(const FsmIn &in) const;
  void step(const FsmIn &in);
  bool end_stored() const { return end_valid_; }
  int stored_p20() const { return stored_p20_; }  // p20_dbm taken at the lock, for RIFS and OBSS-PD

 private:
  enum FineMode { kCount, kFull, kLoop };

  bool swap_now(const FsmIn &in) const;
  void go(uint32_t state);
  void count(int bit) { next_.cnt_inc |= 1u << bit; }
  void enter_coarse(const FsmIn &in, bool after_coarse);
  void enter_fine(FineMode mode);
  void load_watchdog(const FsmIn &in);
  void exit_reception(const FsmIn &in, uint32_t reason, uint32_t state);
  void normal_end(const FsmIn &in);
  void lock_rules(const FsmIn &in);
  bool relock_report(const FsmIn &in);
  void relock(const FsmIn &in, uint32_t bw);
  void store_end(uint32_t end);
  bool end_reached(const FsmIn &in) const;

  FsmOut reg_;
  FsmOut next_;

  bool stream_open_ = false;
  bool prev_enable_ = false;
  bool prev_sat_ = false;
  bool prev_cap_rise_ = false;
  uint32_t flush_ = 0;
  bool flush_load_ = false;
  uint32_t age_ = 0;  // cycles since entry, saturating
  bool done_seen_ = false;
  uint32_t timer_ = 0;
  bool timer_load_ = false;
  uint32_t timer_value_ = 0;
  uint32_t wdog_ = 0;
  bool wdog_load_ = false;
  uint32_t wdog_value_ = 0;
  uint32_t acquire_ts_ = 0;  // timestamp of the decision that began the acquisition
  FineMode fine_mode_ = kCount;
  bool fine_tail_ = false;  // cmd_fine was high in the previous cycle
  uint32_t sv_count_ = 0;
  uint32_t hold_off_ = 0;
  bool hold_off_load_ = false;
  uint32_t since_lock_ = 0;  // cycles from the lock time, saturating
  uint32_t early_loss_ = 0;  // a loss this many cycles after the lock cannot follow an L-SIG
  bool report_seen_ = false;
  bool end_valid_ = false;
  uint32_t end_minus1_ = 0;
  bool is_ofdm_ = false;
  bool relock_done_ = false;
  bool sigb_wait_ = false;
  uint32_t stored_bw_ = 0;
  int stored_p20_ = 0;
  uint32_t rifs_samples_ = 0;
  uint32_t rifs_run_ = 0;  // consecutive updates within RANGE of the stored level, saturating at 63
  bool report_used_ = false;
  bool entered_ = false;
  bool loss_armed_ = false;  // evt_loss seen low since it was last high outside COARSE, FINE and CLASSIFY
  bool nbr_entry_ = false;  // this step enters IGNORE on the neighbour block
  bool nbr_ignore_ = false;  // IGNORE entered on the neighbour block
  int nbr_level_ = -2048;  // neighbour level of the acquisition
  bool nbr_over_ = false;  // level over the packet reference by more than the margin, one cycle back
  std::array<bool, 2> nbr_after_{};  // updates one and two cycles back that came after the start
  int ign_ref_ = -2048;  // highest full, unsettled p20_dbm since the acquisition began
  int cap_ref_ = -2048;  // ign_ref_ as it stood at the IGNORE entry
  bool defer_ = false;  // this step defers a lock
  bool defer_run_ = false;  // the last lock decision was deferred
  bool past_deadline(const FsmIn &in) const;
};

// DETECTORS

struct DetIn {
  bool enable = false;
  bool clear = false;
  bool restart = false;
  uint32_t chain_mask = 0xF;
  // OFDM registers
  uint32_t ofd_win = 16;
  uint32_t ofd_plateau = 8;
  uint32_t ofd_peaks = 2;
  uint32_t ofd_thresh = 64;
  uint32_t ofd_xthresh = 64;
  uint32_t ofd_thresh_one = 128;  // plateau threshold with one active chain
  uint32_t ofd_miss = 4;  // tainted samples allowed in a template window
  std::array<uint8_t, 16> ofd_tmpl{};  // tap k: I in bits 3:0, Q in bits 7:4
  // DSSS registers
  uint32_t dss_thresh = 48;
  uint32_t dss_syms = 4;
  bool meas_valid = false;
  std::array<int, kChains> meas_i{};
  std::array<int, kChains> meas_q{};
  std::array<uint32_t, kChains> rho{};
  std::array<bool, kChains> settling{};
};

// Per-chain settle mask, which runs every cycle and is cleared only by reset.
class SettleMask {
 public:
  struct Result {
    bool tainted = false;
    uint32_t gain = 0;  // rho the sample is referred with
  };
  void reset();
  Result update(bool settling, uint32_t rho, bool flush);

 private:
  uint32_t prev_rho_ = 0;
  uint32_t lead_ = 0;
  uint32_t tail_ = 0;
  uint32_t old_rho_ = 0;
  uint32_t since_flush_ = 15;
  bool fresh_ = false;
};

class OfdModel {
 public:
  explicit OfdModel(int num_chains = kChains) : num_chains_(num_chains) { reset(); }
  void reset();
  void step(const DetIn &in);
  bool detect() const { return detect_; }
  uint64_t samples() const { return processed_; }

  // internal values of the last processed sample, for traces
  struct Trace {
    uint64_t n = 0;
    bool plateau_eval = false, plateau = false, template_eval = false, peak = false;
    uint32_t run = 0, entry = 0, age = 0, valid_terms = 0, chain_run0 = 0;
    double plateau_margin = 0, peak_margin = 0;  // left side over right side
    int64_t cs_i = 0, cs_q = 0;
    uint64_t p1s = 0, p2s = 0;
  };
  Trace trace;

 private:
  struct Captured {
    uint64_t due;
    std::array<int, kChains> x_i, x_q;
    std::array<uint32_t, kChains> gain;
    std::array<bool, kChains> tainted;
  };
  struct Chain {
    uint32_t run = 0;
    bool ref_valid = false;
    uint32_t ref = 0;
    std::array<int, 64> s_i{}, s_q{};          // referred samples by n mod 64
    std::array<int64_t, 64> c_i{}, c_q{}, p1{}, p2{};
    std::array<bool, 64> valid{};
    std::array<bool, 64> clean{};
  };

  void clear_state();
  void process(const Captured &sample, const DetIn &in);

  int num_chains_;
  uint64_t cycle_ = 0;
  uint64_t processed_ = 0;
  std::array<SettleMask, kChains> mask_;
  std::array<Chain, kChains> chain_;
  std::array<Captured, 4> pending_{};
  int pending_count_ = 0;
  uint64_t n_ = 0;  // samples since restart
  uint32_t plateau_run_ = 0;
  std::array<uint32_t, 16> peak_chain_{};
  uint32_t peak_age_ = 31;
  bool detect_ = false;
};

class DssModel {
 public:
  explicit DssModel(int num_chains = kChains) : num_chains_(num_chains) { reset(); }
  void reset();
  void step(const DetIn &in);
  bool detect() const { return detect_; }

  // last symbol end, for traces
  struct Trace {
    uint64_t n = 0;
    bool evaluated = false, pass = false;
    uint32_t index = 0, symbols = 0;
    uint64_t sum = 0, peak = 0;
  };
  Trace trace;
  uint64_t symbol_ends = 0;

 private:
  struct Captured {
    uint64_t due;
    std::array<int, kChains> x_i, x_q;
    std::array<uint32_t, kChains> gain;
    std::array<bool, kChains> tainted;
  };
  struct Chain {
    uint32_t run = 0;
    bool ref_valid = false;
    uint32_t ref = 0;
    std::array<int, 20> x_i{}, x_q{};    // referred samples by n mod 20
    std::array<int, 20> yt_i{}, yt_q{};  // filter outputs by n mod 20
  };

  void clear_state();
  void process(const Captured &sample, const DetIn &in);

  int num_chains_;
  uint64_t cycle_ = 0;
  std::array<SettleMask, kChains> mask_;
  std::array<Chain, kChains> chain_;
  std::array<Captured, 4> pending_{};
  int pending_count_ = 0;
  uint64_t n_ = 0;
  std::array<uint64_t, 20> bin_{};
  uint64_t sum_ = 0;
  uint64_t peak_ = 0;
  uint32_t peak_index_ = 0;
  bool symbol_ok_ = true;
  bool prev_valid_ = false;
  uint32_t prev_index_ = 0;
  uint32_t symbols_ = 0;
  bool detect_ = false;
};

}  // namespace ctl
}  // namespace gdf
