#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace gdf {

// FIXED NUMBERS
constexpr int kMaxChains = 4;
constexpr int kLegs = 8;
constexpr int kStreams = 5;
constexpr int kAdcLat = 2;
constexpr int kMeasLat = 130;  // GDF_MEAS_LAT
constexpr int kMeasStampLat = 34;  // GDF_ADC_LAT + GDF_MEAS_TREE_LAT, to the beat timestamp
constexpr int kPwrSpanNew = 0;     // PWR_SPAN_NEW, leg response after the beat timestamp
constexpr int kPwrSpanOld = 191;   // PWR_SPAN_OLD, leg response before the beat timestamp
// E: ADC port to the first leg sample whose oldest tap is at a given ADC time
constexpr int kMeasFillLat = kMeasStampLat + kPwrSpanOld;
constexpr int kMeasLatTarget = 192;  // 0.6 us from the ADC port
constexpr int kDataLat = 1216;
constexpr uint32_t kTsMask = 0xFFFFFF;
constexpr int kFifoDepth = 16;
constexpr size_t kEventDepth = 11;  // reception event queue

enum Stream { kP20 = 0, kS20 = 1, kP40 = 2, kP80 = 3, kW160 = 4 };
constexpr int kSpacing[kStreams] = {16, 16, 8, 4, 2};
constexpr int kThetaOffset[kStreams] = {0, 0, 12, 24, -12};
constexpr int kAFine = 2;  // GDF_CHZ_A_FINE, bits below the ADC LSB on the w160 word
extern const char *const kStreamName[kStreams];

// tuser bits
constexpr int kTuserRxNum = 24;
constexpr uint64_t kTuserStart = 1ull << 28;
constexpr uint64_t kTuserRelock = 1ull << 29;
constexpr uint64_t kTuserGap = 1ull << 30;
constexpr uint64_t kTuserAbort = 1ull << 31;
constexpr uint64_t kTuserOfdm = 1ull << 32;
constexpr uint64_t kTuserDsss = 1ull << 33;

inline int32_t sign_extend(uint64_t value, int bits) {
  uint64_t m = 1ull << (bits - 1);
  value &= (bits == 64) ? ~0ull : ((1ull << bits) - 1);
  return static_cast<int32_t>(static_cast<int64_t>((value ^ m) - m));
}

// Signed 24-bit difference a - b
inline int32_t ts_diff(uint32_t a, uint32_t b) { return sign_extend((a - b) & kTsMask, 24); }

inline int sat(int64_t v, int bits) {
  int64_t hi = (1ll << (bits - 1)) - 1, lo = -(1ll << (bits - 1));
  return static_cast<int>(v > hi ? hi : (v < lo ? lo : v));
}

struct Cplx {
  int32_t i = 0, q = 0;
};

// ADC CONDITIONING

struct AdcConfig {
  bool dc_en = true;
  bool dc_acq = true;
  unsigned dc_shift = 10;
  unsigned clip_win = 32;
  unsigned acq_log2 = 8;  // acquisition of 2^acq_log2 samples, 8 to 10
};

struct AdcOut {
  int cond_i = 0, cond_q = 0;
  bool clip = false;
  unsigned clip_count = 0;
  bool clip_inc = false, invalid_inc = false;
  bool dc_load = false;  // the acquired mean enters the accumulator in this cycle
};

class AdcModel {
 public:
  AdcModel() { reset(); }
  void reset();
  // One clock edge with the inputs of the current cycle.
  void step(const AdcConfig &cfg, bool clear, bool valid, int adc_i, int adc_q, bool dc_freeze,
            bool dc_restore = false, bool settling = false, bool settle_end = false, bool gain_hold = false);
  const AdcOut &out() const { return out_; }
  int64_t accumulator(int rail) const { return acc_[rail]; }
  uint64_t held_samples() const { return held_samples_; }

 private:
  AdcOut out_;
  bool s1_valid_ = false, s1_clip_ = false, s1_invalid_ = false;
  int s1_x_[2] = {0, 0};
  int64_t acc_[2] = {0, 0};
  std::array<int64_t, 2> snap_new_{};  // saved DC estimates, see gdf_adc
  std::array<int64_t, 2> snap_old_{};
  unsigned snap_count_ = 0;
  unsigned acq_count_ = 0;  // samples of the acquisition still to take
  unsigned acq_log2_ = 8;  // log2 of the length of the running acquisition
  std::array<int64_t, 2> acq_sum_{};
  bool acq_load_ = false;
  uint64_t held_samples_ = 0;  // samples the loop would have taken but for the gain hold
  std::array<uint8_t, 256> hist_{};
  unsigned hist_pos_ = 0;
  unsigned count_ = 0;
};

// CHANNELIZER

struct ChzConfig {
  unsigned chain_mask = 0xF;
  unsigned bw = 0;
  unsigned primary = 0;
};

struct ChzIn {
  bool enable = true;
  bool clear = false;
  ChzConfig cfg;
  uint32_t ts_now = 0;
  int adc_i[kMaxChains] = {0, 0, 0, 0};
  int adc_q[kMaxChains] = {0, 0, 0, 0};
  int theta[kMaxChains] = {0, 0, 0, 0};  // signed 10-bit, 0.25 dB
  bool relock_valid = false;
  uint32_t relock_ts = 0;
  bool rx_lock = false;
  bool rx_lock_kind = false;  // 1 DSSS
  uint32_t rx_lock_ts = 0;
  unsigned rx_lock_num = 0;
  bool rx_close = false;
  bool rx_close_abort = false;
  uint32_t rx_close_ts = 0;
  bool tready[kStreams] = {true, true, true, true, true};
};

struct Beat {
  uint32_t lane[kMaxChains] = {0, 0, 0, 0};
  uint64_t tuser = 0;
  bool tlast = false;
  uint32_t ts() const { return static_cast<uint32_t>(tuser & kTsMask); }
};

struct ChzOut {
  bool tvalid[kStreams] = {};
  Beat beat[kStreams];
  bool ofdm_en = false, dsss_en = false;
  unsigned ovf_inc = 0;
  bool meas_valid = false;
  Cplx meas[kMaxChains][kLegs];
  Cplx meas_p20[kMaxChains];
};

// Half-band decimator coefficients of one stage, from the shipped table
struct HalfBand {
  std::string name;
  std::vector<int32_t> side;  // pair i multiplies x[c - 2i - 1] + x[c + 2i + 1]
  int32_t centre = 0;
  int out_shift = 0;
  int taps() const { return 4 * static_cast<int>(side.size()) - 1; }
  int half() const { return 2 * static_cast<int>(side.size()) - 1; }
};

// Measurement filter bank constants: prototype from the shipped table, rotation
// and twiddle tables from their definitions
struct MeasBankCoefficients {
  static constexpr int kTaps = 192;
  static constexpr int kBranches = 16;
  std::vector<int32_t> proto;  // c_n
  int32_t rot_cos[32] = {}, rot_sin[32] = {};
  int32_t twiddle_cos[16] = {}, twiddle_sin[16] = {};
};

struct ChzCoefficients {
  HalfBand stage[4];  // A B C D
  MeasBankCoefficients bank;
  // json_path names the data tree table, the bank table is meas_coef.json beside it
  static ChzCoefficients load(const std::string &json_path);
};

// Rotation codes of one chain: 0 none, +1 multiply by j^n (shift up), -1 by (-j)^n
struct ChzRoute {
  int data_b = 0, data_c = 0, data_dp = 0, data_ds = 0;
  bool data_defined[kStreams] = {true, true, true, true, true};
};
ChzRoute chz_route(unsigned bw, unsigned primary);

// Bin of the bank that leg carries at a width code
int meas_bin(unsigned bw, int leg);

// Theta gain of one rail, bit-exact
int theta_apply(int x, int t);

// Samples of one rate, kept by timestamp in a ring
class ChzLine {
 public:
  explicit ChzLine(int spacing = 1) : spacing_(spacing), buf_(kSize) {}
  void reset() { has_ = false; }
  void add(uint32_t ts, Cplx v);
  Cplx get(uint32_t ts) const;  // zero before the first sample
  bool ready(uint32_t ts) const { return has_ && ts_diff(newest_, ts) >= 0; }
  uint32_t newest() const { return newest_; }
  bool has() const { return has_; }
  int spacing() const { return spacing_; }

 private:
  static constexpr int kSize = 4096;
  int spacing_;
  std::vector<Cplx> buf_;
  bool has_ = false;
  uint32_t first_ = 0, newest_ = 0;
};

// Measurement filter bank of one chain, in ADC time
class MeasBank {
 public:
  explicit MeasBank(const MeasBankCoefficients &coef) : coef_(coef), rotated_(1) {}
  void reset();
  // A clear with sample ts on the input zeroes that sample and every earlier one for the beats
  // valid after it, and leaves the beats valid up to it as they were.
  void clear(uint32_t ts);
  void push(uint32_t ts, int i, int q, unsigned bw, bool zero);
  // Leg of beat tau, mapped at width code bw (the width of the cycle it is valid in)
  bool leg(int leg, uint32_t tau, unsigned bw, Cplx &out) const;

 private:
  void beat(uint32_t tau, Cplx bins[kLegs]) const;
  const MeasBankCoefficients &coef_;
  ChzLine rotated_;
  std::deque<uint32_t> clears_;
  mutable bool cached_ = false;
  mutable uint32_t cached_tau_ = 0;
  mutable uint64_t cached_version_ = 0;
  uint64_t version_ = 0;
  mutable Cplx cached_bins_[kLegs];
};

// Bit-exact data tree and measurement bank of one chain, in ADC time
class ChzTree {
 public:
  explicit ChzTree(const ChzCoefficients &coef);
  void reset();
  void clear_meas(uint32_t ts);
  // Conditioned sample of ADC time ts; route holds the rotations in force, bw the width code
  void push(uint32_t ts, int i, int q, const ChzRoute &route, unsigned bw, bool meas_zero = false);
  bool data_leg(int stream, uint32_t ts, Cplx &out) const;
  bool meas_leg(int leg, uint32_t ts, unsigned bw, Cplx &out) const { return bank_.leg(leg, ts, bw, out); }

 private:
  void run(const HalfBand &hb, const ChzLine &in, ChzLine &out, int rot, ChzLine *fine = nullptr);
  const ChzCoefficients &coef_;
  ChzLine input_;
  ChzLine a_, w160_, b_, c_, dp_, ds_;
  MeasBank bank_;
};

class ChzModel {
 public:
  ChzModel(const ChzCoefficients &coef, int num_chains = 4);
  void reset();
  // Outputs of the current cycle for its inputs, then the clock edge.
  void step(const ChzIn &in, ChzOut &out);
  uint64_t dropped(int stream) const { return dropped_[stream]; }
  // streams_idle from the registers, before rx_lock and rx_close of the cycle are applied
  bool streams_idle_registers() const;
  // Measurement leg of beat ts as the current cycle maps it
  bool meas_sample(int chain, int leg, uint32_t ts, Cplx &out) const {
    return tree_[chain].meas_leg(leg, ts, meas_bw_, out);
  }
  size_t events_queued() const { return queue_.size(); }

 private:
  struct Event {
    bool lock;
    bool kind;
    unsigned num;
    bool abort;
    uint32_t ts;
    uint64_t arrival;
  };
  struct Relock {
    uint64_t cycle;
    uint32_t c_ts, r;
    int new_theta[kMaxChains], old_theta[kMaxChains];
  };
  struct Cursor {
    bool start, last, abort, ofdm, dsss, relock, en, fall;
    unsigned rx_num;
  };
  int theta_at(int chain, uint32_t ts) const;
  void cursor_step(uint32_t T, uint64_t cycle);

  const ChzCoefficients &coef_;
  int num_chains_;
  std::vector<ChzTree> tree_;
  unsigned meas_bw_ = 0;
  uint64_t cycle_ = 0;
  // ADC-time histories of the ports, indexed by ts & (kHist - 1)
  static constexpr int kHist = 4096;
  std::vector<std::array<int, kMaxChains>> theta_hist_;
  std::vector<uint8_t> en_hist_;
  std::vector<uint8_t> valid_hist_;  // port cycle after reset
  std::vector<Relock> relocks_;
  std::deque<Event> queue_;
  bool open_ = false, kind_ = false;
  unsigned num_ = 0;
  bool prev_en_ = false;
  int prev_theta_[kMaxChains] = {0, 0, 0, 0};
  uint64_t relock_tag_time_valid_ = 0;
  uint32_t relock_tag_time_ = 0;
  std::deque<std::pair<uint32_t, Cursor>> cursor_hist_;
  // Lock and close events since the last written beat of a stream, in cursor
  // order, with the reception state of the cursor before the first of them.
  struct StreamEvent {
    bool lock, kind, abort;
  };
  struct Span {
    bool begun = false;
    bool open = false, kind = false;
    std::vector<StreamEvent> events;
    bool relock = false;
  };
  static void span_tags(const Span &span, Beat &b);
  // per stream window accumulation and FIFO
  struct StreamState {
    Span window;
    bool window_fall = false;
    bool have_tag_reg = false;
    Beat tag_reg;
    Span tag_span;
    std::deque<Beat> fifo;
    bool gap = false;
    Span pending;
  } st_[kStreams];
  uint64_t dropped_[kStreams] = {};
  unsigned ovf_next_ = 0;  // a drop is reported in the cycle after its write cycle
  std::deque<std::pair<uint64_t, std::pair<bool, bool>>> en_out_;
};

// POWER

struct PwrConfig {
  unsigned chain_mask = 0xF;
  unsigned bw = 0;
  unsigned primary = 0;
  unsigned short_win = 16;
  unsigned long_win = 40;
  int cal[kMaxChains] = {104, 104, 104, 104};
};

struct PwrIn {
  bool enable = true;
  bool clear = false;
  PwrConfig cfg;
  uint32_t ts_now = 0;
  int adc_i[kMaxChains] = {}, adc_q[kMaxChains] = {};
  bool meas_valid = false;
  Cplx meas[kMaxChains][kLegs];
  unsigned rho[kMaxChains] = {};
  bool settling[kMaxChains] = {};
  bool settle_end[kMaxChains] = {};
  bool gain_write = false;  // an RFIC strobe on any chain
  bool gain_init = false;   // cmd_init, so the write of the next cycle is the INIT restore
  bool hist_req = false;
  unsigned hist_bw = 0;
  uint32_t hist_ts = 0;
};

struct PwrShort {
  int adc_dbfs[kMaxChains];
  int p20_dbfs[kMaxChains];
  int loss_dbfs[kMaxChains];  // per chain, before antenna reference
  int p20_dbm, p20_old_dbm;
  int loss_dbm;
  int sub_dbm[kLegs];
  bool short_full;
  unsigned short_fill;
  int64_t update_cycle;
};

struct PwrLong {
  int ed_dbm[kLegs];
  int s40_dbm, s80_dbm;
  bool long_full;  // final only from the step of the long_valid cycle, block_cycle + 37
  bool emptied;    // a whole window left out for INIT settles only, final like long_full
  bool counted;    // an active chain has a counted block
  bool stepped;    // an active chain has a block left out for an acquisition step
  int64_t block_cycle;
};

struct PwrHist {
  int dbfs[kMaxChains];
  int blocks;  // counted blocks, hist_done comes 19 + blocks cycles after the request
};

int pwr_log(uint64_t x, int64_t off_q10);
int pwr_la(int a, bool az, int b, bool bz, bool &zero);

class PwrModel {
 public:
  explicit PwrModel(int num_chains = 4);
  void reset();
  void step(const PwrIn &in);
  std::deque<PwrShort> short_out;
  bool settle_restart = false;  // settle end of an active chain in the last step
  std::deque<PwrLong> long_out;
  std::deque<PwrHist> hist_out;

 private:
  struct Word {
    uint64_t m;
    int s;
    bool live;  // false for a dropped block
    bool step;  // dropped for the settle of an acquisition step
  };
  int num_chains_;
  uint64_t cycle_ = 0;
  // short window
  std::deque<uint32_t> adc_blk_samples_[kMaxChains];
  int64_t restart_cycle_[kMaxChains];
  std::deque<uint64_t> adc_win_[kMaxChains];
  std::deque<uint64_t> leg_win_[kMaxChains][kLegs];
  uint64_t adc_sum_[kMaxChains], leg_sum_[kMaxChains][kLegs];
  // loss window: primary leg samples with their sign, and their complex sum
  std::deque<Cplx> loss_win_[kMaxChains];
  int64_t loss_sum_i_[kMaxChains], loss_sum_q_[kMaxChains];
  bool loss_odd_ = false;  // sign of the next update when cfg_bw is not 0
  std::deque<std::pair<int, bool>> p20_hist_;  // p20_dbm and short_full of each committed update
  unsigned updates_since_clear_ = 0;
  std::deque<std::array<uint64_t, kMaxChains>> adc_hist_;
  std::deque<std::array<bool, kMaxChains>> settle_recent_;
  // long window
  int64_t long_restart_ = 0;
  bool prev_enable_ = false;
  bool half_ = false;
  uint64_t first_p_[kMaxChains][kLegs];
  std::deque<std::array<bool, kMaxChains>> taint_;
  std::deque<std::array<unsigned, kMaxChains>> rho_hist_;
  std::array<bool, kMaxChains> settle_or_{};
  bool init_d_ = false;
  bool step_write_ = true;  // the latest gain write was an acquisition step
  std::deque<std::array<bool, kMaxChains>> step_recent_;
  std::deque<std::array<bool, kMaxChains>> step_taint_;
  std::deque<Word> ring_[kMaxChains][kLegs];
  unsigned long_count_ = 0;
  std::deque<std::pair<int64_t, bool>> long_full_due_;  // block cycle, n = R
  // history
  struct PendingShort {
    int64_t m;
    PwrShort so;
    int leg_db[kMaxChains][kLegs];
    unsigned meas_fill[kMaxChains];
    unsigned mask, primary;
    int term_rho[kLegs][kMaxChains], term_cal[kLegs][kMaxChains];
    int loss_cal[kMaxChains];  // CAL of the tenth combiner slot, m + 18
    bool loss_full;            // an active chain has a full window
  };
  std::deque<PendingShort> pending_short_;
  struct HistWord {
    uint32_t centre;
    int64_t cycle;
    uint64_t g[kMaxChains][4];
  };
  std::deque<HistWord> hist_;
  unsigned hist_written_ = 0;
};

}  // namespace gdf
