#include "demod.h"

#include <algorithm>

namespace {
const char *STREAM_NAMES[5] = {"p20", "s20", "p40", "p80", "w160"};
const int STREAM_SPACING[5] = {16, 16, 8, 4, 2};
}  // namespace

Demod::Demod() {
  for (int s = 0; s < 5; s++) {
    streams[s].name = STREAM_NAMES[s];
    streams[s].spacing = STREAM_SPACING[s];
    streams[s].index = s;
  }
}

void Demod::set_pressure(double probability) {
  for (auto &stream : streams) stream.pressure.ready_probability = probability;
}

void Demod::forget_before(int64_t cycle) {
  air.erase(std::remove_if(air.begin(), air.end(),
                           [&](const std::shared_ptr<Ppdu> &p) { return p->end < cycle; }),
            air.end());
  if (sessions.size() > 64) sessions.erase(sessions.begin(), sessions.end() - 32);
}

bool StreamMonitor::drive_ready(int64_t now, std::mt19937_64 &rng) {
  for (auto &window : pressure.hold_low)
    if (now >= window.first && now < window.second) return false;
  if (pressure.pattern_period > 0 && now >= pressure.pattern_from)
    return (now + pressure.pattern_phase) % pressure.pattern_period < pressure.pattern_high;
  if (pressure.ready_probability >= 1.0) return true;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < pressure.ready_probability;
}

void StreamMonitor::observe(int64_t now, bool valid, bool ready, const uint32_t *data,
                            uint64_t user, bool last, Checker &check,
                            const std::function<int64_t(uint32_t)> &abs_of_ts) {
  const char *n = name.c_str();
  if (!ready) exact_latency = false;

  // HANDSHAKE STABILITY
  if (held_) {
    bool same = valid && user == held_user_ && last == held_last_ &&
                std::equal(data, data + 4, held_data_);
    if (!valid) check.error("%s: tvalid dropped before tready at cycle %lld", n, (long long)now);
    else if (!same) check.error("%s: beat changed while waiting for tready at cycle %lld", n, (long long)now);
  } else if (valid && exact_latency) {
    int64_t ts_abs = abs_of_ts((uint32_t)(user & TS_MASK));
    if (now != ts_abs + LATENCY)
      check.error("%s: beat TS %lld offered at cycle %lld, expected TS + L = %lld", n,
                  (long long)ts_abs, (long long)now, (long long)(ts_abs + LATENCY));
  }
  held_ = valid && !ready;
  if (held_) {
    std::copy(data, data + 4, held_data_);
    held_user_ = user;
    held_last_ = last;
  }
  if (!(valid && ready)) return;

  // ACCEPTED BEAT
  Beat beat;
  beat.ts = (uint32_t)(user & TS_MASK);
  beat.rx_num = (int)((user >> 24) & 15);
  beat.start = (user >> 28) & 1;
  beat.relock = (user >> 29) & 1;
  beat.gap = (user >> 30) & 1;
  beat.abort = (user >> 31) & 1;
  beat.ofdm = (user >> 32) & 1;
  beat.dsss = (user >> 33) & 1;
  beat.last = last;
  beat.cycle = now;
  std::copy(data, data + 4, beat.lane);
  beats++;
  if (beat.gap) gaps++;
  if (keep) history.push_back(beat);
  const int64_t ts_abs = abs_of_ts(beat.ts);

  if (beat.ts % spacing) check.error("%s: TS %u not a multiple of %d", n, beat.ts, spacing);
  // Beats taken before ENABLE fell still drain after it, so the skip is allowed
  // on every beat up to the first one at or after the rise.
  if (last_ts_ >= 0 && !allow_jump) {
    int64_t step = ts_abs - last_ts_;
    if (!beat.gap && step != spacing)
      check.error("%s: TS step %lld without GAP at TS %u", n, (long long)step, beat.ts);
    if (beat.gap && (step <= spacing || step % spacing))
      check.error("%s: GAP beat with TS step %lld at TS %u", n, (long long)step, beat.ts);
  }
  if (allow_jump && (jump_until < 0 || ts_abs >= jump_until)) allow_jump = false;
  last_ts_ = ts_abs;

  // RECEPTION TAGS
  // Read in order: tlast closes the reception open before the beat, START opens
  // reception RX_NUM with it. A number passed over without a START is a
  // reception lost whole on this stream.
  if (beat.abort && !beat.last) check.error("%s: ABORT without tlast at TS %u", n, beat.ts);
  if (beat.last) {
    if (open()) {
      StreamReception &rx = receptions.back();
      rx.beats++;
      if (beat.ofdm != rx.ofdm || beat.dsss != rx.dsss)
        if (!beat.start)
          check.error("%s: enable bits OFDM %d DSSS %d on the tlast beat of reception %d at TS %u", n, beat.ofdm,
                      beat.dsss, rx.num, beat.ts);
      if (beat.relock && rx.relock_ts < 0 && !beat.start) rx.relock_ts = ts_abs;
      rx.closed = true;
      rx.last_ts = ts_abs;
      rx.last_gap = beat.gap;
      rx.abort = beat.abort;
    } else {
      check.error("%s: tlast at TS %u with no reception open", n, beat.ts);
    }
  }
  const int passed = (beat.rx_num - current_num_ - (beat.start ? 1 : 0)) & 15;
  for (int k = 1; k <= passed; k++) lost.push_back({(current_num_ + k) & 15, ts_abs, beat.gap});
  if (passed && !beat.gap && passed > 1)
    check.error("%s: %d receptions lost at TS %u without GAP", n, passed, beat.ts);
  current_num_ = beat.rx_num;
  if (beat.start) {
    if (open()) check.error("%s: START at TS %u while reception %d is open", n, beat.ts, receptions.back().num);
    StreamReception rx;
    rx.num = beat.rx_num;
    rx.ofdm = beat.ofdm;
    rx.dsss = beat.dsss;
    rx.start_ts = ts_abs;
    rx.start_gap = beat.gap;
    rx.beats = 1;
    if (beat.relock) rx.relock_ts = ts_abs;
    receptions.push_back(rx);
    any_ = true;
    if (beat.ofdm == beat.dsss)
      check.error("%s: START beat at TS %u with OFDM_EN %d DSSS_EN %d", n, beat.ts, beat.ofdm, beat.dsss);
  } else if (!beat.last) {
    if (open()) {
      StreamReception &rx = receptions.back();
      rx.beats++;
      if (beat.ofdm != rx.ofdm || beat.dsss != rx.dsss)
        check.error("%s: enable bits OFDM %d DSSS %d inside reception %d at TS %u", n, beat.ofdm, beat.dsss, rx.num,
                    beat.ts);
      if (beat.relock && rx.relock_ts < 0) rx.relock_ts = ts_abs;
    } else if (beat.ofdm || beat.dsss) {
      check.error("%s: enable bits set outside a reception at TS %u", n, beat.ts);
    }
  }
}

void Demod::drive(int64_t now) {
  for (auto it = scheduled_.begin(); it != scheduled_.end();) {
    if (it->first <= now) {
      queue_.push_back(it->second);
      it = scheduled_.erase(it);
    } else {
      ++it;
    }
  }
  out_valid_ = false;
  if (!queue_.empty()) {
    out_ = queue_.front();
    queue_.pop_front();
    out_.cycle = now;
    out_valid_ = true;
    sent.push_back(out_);
    if (on_report) on_report(out_);
  }
}

void Demod::observe_p20(const Beat &beat, int64_t now,
                        const std::function<int64_t(uint32_t)> &abs_of_ts) {
  const int64_t ts_abs = abs_of_ts(beat.ts);
  if (beat.start) {
    if (!sessions.empty()) sessions.back().closed = true;
    DemodSession session;
    session.rx_num = beat.rx_num;
    session.ofdm = beat.ofdm;
    session.start = ts_abs;
    for (auto &ppdu : air) {
      if (ts_abs < ppdu->start || ts_abs >= ppdu->end) continue;
      bool dsss = ppdu->spec.format == FMT_DSSS;
      if (dsss != beat.dsss) continue;
      int64_t limit = dsss ? ppdu->start + 128LL * CYCLES_PER_US
                           : ppdu->start + 8LL * CYCLES_PER_US - min_stf_cycles;
      if (ts_abs > limit) continue;
      session.ppdu = ppdu;
    }
    if (session.ppdu) {
      session.pending = session.ppdu->reports;
    } else if (beat.ofdm && report_false_ofdm) {
      FieldReport miss{FB_LSIG, ts_abs + 16LL * CYCLES_PER_US, false, false};
      session.pending.push_back(miss);
    }
    sessions.push_back(session);
  }
  if (sessions.empty() || sessions.back().closed) return;
  DemodSession &session = sessions.back();
  for (auto it = session.pending.begin(); it != session.pending.end();) {
    if (ts_abs >= it->end - 16) {
      Report report;
      report.rx_num = session.rx_num;
      report.kind = it->kind;
      report.ok = it->ok;
      report.field_end = it->end;
      if (session.ppdu) {
        report.format = session.ppdu->spec.format;
        report.bw = session.ppdu->spec.bw;
        report.color = session.ppdu->spec.color;
        report.ppdu_end = session.ppdu->end;
      } else {
        report.format = beat.dsss ? FMT_DSSS : FMT_LEGACY;
        report.ppdu_end = it->end;
      }
      scheduled_.push_back({now + decode_latency, report});
      it = session.pending.erase(it);
    } else {
      ++it;
    }
  }
  // on a beat with tlast and START the tlast closed the session before this one
  if (beat.last && !beat.start) session.closed = true;
}
