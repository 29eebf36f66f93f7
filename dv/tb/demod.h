#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "check.h"
#include "stim.h"

constexpr int LATENCY = 1216;  // common latency L
constexpr uint32_t TS_MASK = 0xffffff;

inline int32_t ts_diff(uint32_t a, uint32_t b) {
  int32_t d = (int32_t)((a - b) & TS_MASK);
  return d >= (1 << 23) ? d - (1 << 24) : d;
}

struct Beat {
  uint32_t ts;
  int rx_num;
  bool start, relock, gap, abort, ofdm, dsss, last;
  uint32_t lane[4];
  int64_t cycle;  // cycle taken by the demodulator
};

// One reception as seen on one stream, START to tlast.
struct StreamReception {
  int num = -1;
  bool ofdm = false, dsss = false;
  int64_t start_ts = -1, last_ts = -1;  // absolute ADC time
  bool start_gap = false, last_gap = false, abort = false;
  int64_t relock_ts = -1;
  int beats = 0;
  bool closed = false;
  bool reconciled = false;
};

struct Backpressure {
  double ready_probability = 1.0;
  std::vector<std::pair<int64_t, int64_t>> hold_low;  // absolute cycle windows with tready low
  // from cycle `pattern_from` on, tready high in `pattern_high` cycles of every `pattern_period`
  int pattern_period = 0, pattern_high = 1, pattern_phase = 0;
  int64_t pattern_from = 0;
};

// A reception whose number passed on a stream without a START beat.
struct LostReception {
  int num;
  int64_t ts;  // absolute ADC time of the beat that showed it
  bool gap;
};

class StreamMonitor {
 public:
  std::string name;
  int spacing = 16;
  int index = 0;
  Backpressure pressure;
  std::vector<StreamReception> receptions;
  std::vector<LostReception> lost;
  std::vector<Beat> history;  // accepted beats, kept when `keep` is set
  bool keep = false;
  uint64_t beats = 0, gaps = 0;
  bool exact_latency = true;  // tready never low so far: every beat offered at TS + L
  bool allow_jump = false;    // next beat may skip TS (ENABLE toggled or reset)
  int64_t jump_until = -1;    // the skip may come up to the first beat at or after this ADC time, -1 the next beat
  void restart() { held_ = false; last_ts_ = -1; current_num_ = 0; any_ = false; exact_latency = true; }

  bool drive_ready(int64_t now, std::mt19937_64 &rng);
  void observe(int64_t now, bool valid, bool ready, const uint32_t *data, uint64_t user, bool last,
               Checker &check, const std::function<int64_t(uint32_t)> &abs_of_ts);
  bool open() const { return !receptions.empty() && !receptions.back().closed; }

 private:
  bool held_ = false;
  uint32_t held_data_[4] = {};
  uint64_t held_user_ = 0;
  bool held_last_ = false;
  int64_t last_ts_ = -1;
  int current_num_ = 0;
  bool any_ = false;
};

// Report as sent on the feedback port.
struct Report {
  int64_t cycle = 0;
  int rx_num = 0, kind = 0, format = 0, bw = 0, color = 0;
  bool ok = true;
  int64_t ppdu_end = 0, field_end = 0;  // absolute ADC time
};

struct DemodSession {
  int rx_num = 0;
  bool ofdm = true;
  std::shared_ptr<Ppdu> ppdu;
  int64_t start = 0;
  std::vector<FieldReport> pending;
  bool closed = false;
};

class Demod {
 public:
  StreamMonitor streams[5];
  int decode_latency = 640;  // cycles after the field's last beat is taken
  bool report_false_ofdm = true;
  // An OFDM lock must leave this much of the 8 us L-STF for the coarse CFO and timing
  // estimate (two periods for the lag-16 autocorrelation). A later lock loses its L-SIG.
  int64_t min_stf_cycles = 512;
  std::vector<std::shared_ptr<Ppdu>> air;
  std::vector<Report> sent;
  std::vector<DemodSession> sessions;
  std::function<void(const Report &)> on_report;

  Demod();
  void seed(uint64_t value) { rng_.seed(value); }
  void set_pressure(double probability);
  void forget_before(int64_t cycle);

  // per cycle
  bool ready(int stream, int64_t now) { return ready_[stream]; }
  void drive(int64_t now);
  void observe_p20(const Beat &beat, int64_t now, const std::function<int64_t(uint32_t)> &abs_of_ts);
  bool fb_valid() const { return out_valid_; }
  const Report &fb() const { return out_; }
  void queue(const Report &report) { queue_.push_back(report); }

 private:
  std::mt19937_64 rng_{1};
  bool ready_[5] = {true, true, true, true, true};
  std::deque<Report> queue_;
  bool out_valid_ = false;
  Report out_;
  std::vector<std::pair<int64_t, Report>> scheduled_;
  friend class Env;
};
