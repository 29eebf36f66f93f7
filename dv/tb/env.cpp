#include "env.h"

#include <algorithm>
#include <chrono>
#include <cmath>
#include <stdexcept>

struct WatchdogExpired : std::runtime_error {
  using std::runtime_error::runtime_error;
};

int64_t us(double micro) { return (int64_t)std::llround(micro * CYCLES_PER_US); }

double Args::number(const std::string &key, double fallback) const {
  auto it = options.find(key);
  return it == options.end() ? fallback : std::stod(it->second);
}

namespace {
double now_seconds() {
  return std::chrono::duration<double>(std::chrono::steady_clock::now().time_since_epoch()).count();
}
}  // namespace

Env::Env(const Args &arguments, int argc, char **argv)
    : args(arguments), gen(arguments.seed * 7919 + 17), noise_rng(arguments.seed * 104729 + 3) {
  context = new VerilatedContext;
  context->commandArgs(argc, argv);
  // Assertions start after the first edge in reset. Before it, flops that power
  // up at 0 have seen no falling edge on the synchronized reset.
  context->assertOn(false);
  dut = new Vgdf_top{context};
  demod.seed(arguments.seed * 31 + 5);
  verbose = arguments.number("verbose", 0) != 0;
  adc_power_.assign(1 << 16, {0, 0, 0, 0});
  polled_.assign(4096, -1);
  if (arguments.number("scoreboard", 1) != 0)
    scoreboard.reset(new Scoreboard(check, arguments.number("scoreboard-all", 0) != 0));
  rfic.reset();
  start_time_ = now_seconds();

  // drive a falling edge on rst_n so the asynchronous reset takes effect at time 0
  dut->clk = 0;
  dut->rst_n = 1;
  dut->psel = dut->penable = dut->pwrite = 0;
  dut->fb_valid = 0;
  dut->adc_valid = 0xf;
  dut->eval();
  dut->rst_n = 0;
  dut->eval();
  rst_n_ = false;
  // One edge in reset before checking starts: flops that power up at 0 see no
  // falling edge on the synchronized reset, so they only take their reset value here.
  dut->clk = 1;
  dut->eval();
  dut->clk = 0;
  dut->eval();
  context->assertOn(true);
}

Env::~Env() {
  dut->final();
  delete dut;
  delete context;
}

double Env::sim_seconds() const { return now_seconds() - start_time_; }

int64_t Env::abs_of_ts(uint32_t value) const {
  return now_ - ts_diff(ts(now_), value);
}

void Env::assert_reset() {
  rst_n_ = false;
  dut->rst_n = 0;
  dut->eval();
  ts0_ = -1;
  rfic.reset();
  // a reception open on a stream is cut with no tlast, so it is closed here and not reconciled
  for (auto &stream : demod.streams) {
    if (stream.open()) {
      stream.receptions.back().closed = true;
      stream.receptions.back().reconciled = true;
    }
    stream.restart();
  }
  prev_ofdm_en_ = prev_dsss_en_ = false;
  // reset closes whatever was open at the ports
  for (auto &rx : enables)
    if (rx.t1 < 0) {
      rx.t1 = now_ - LATENCY;
      rx.cut_by_reset = true;
    }
  if (mac.open()) {
    mac.packets.back().end = now_;
    mac.packets.back().reason = -2;
  }
  for (auto &session : demod.sessions) session.closed = true;
  demod.scheduled_.clear();
  demod.queue_.clear();
  // The status poll is dropped like any master reset with the block, so a test
  // transfer issued during reset owns the first cycle after it.
  if (apb_current_ && apb_current_->poll) {
    apb_current_.reset();
    apb_phase_ = 0;
  }
}

void Env::release_reset() {
  rst_n_ = true;
  release_cycle_ = now_;
  ts0_ = now_ + RELEASE_EDGES;
}

void Env::reset(int cycles) {
  assert_reset();
  run(cycles);
  release_reset();
  run(RELEASE_EDGES);
}

// PER CYCLE
void Env::tick() {
  if (watchdog_cycles > 0 && now_ >= watchdog_cycles && !watchdog_fired) {
    watchdog_fired = true;
    throw WatchdogExpired("cycle watchdog expired at cycle " + std::to_string(now_));
  }
  dut->rst_n = rst_n_;
  drive_adc();
  drive_apb();
  drive_fb();
  for (int s = 0; s < 5; s++) demod.ready_[s] = demod.streams[s].drive_ready(now_, demod.rng_);
  dut->p20_tready = demod.ready_[0];
  dut->s20_tready = demod.ready_[1];
  dut->p40_tready = demod.ready_[2];
  dut->p80_tready = demod.ready_[3];
  dut->w160_tready = demod.ready_[4];
  if (on_cycle) on_cycle(*this);
  dut->clk = 0;
  dut->eval();
  sample_outputs();
  dut->clk = 1;
  dut->eval();
  dut->clk = 0;
  dut->eval();
  now_++;
}

void Env::run(int64_t cycles) {
  for (int64_t i = 0; i < cycles; i++) tick();
}

bool Env::run_until(const std::function<bool()> &done, int64_t limit) {
  for (int64_t i = 0; i < limit; i++) {
    if (done()) return true;
    tick();
  }
  return done();
}

void Env::transmit(const std::shared_ptr<Ppdu> &ppdu) {
  ppdus_.push_back(ppdu);
  demod.air.push_back(ppdu);
  waves_.push_back(ppdu->wave);
  waves_.back().packet = true;
}

void Env::transmit(const Waveform &wave) { waves_.push_back(wave); }

void Env::stop_waves(int64_t cycle) {
  for (Waveform &wave : waves_) {
    if (wave.packet || wave.end() <= cycle) continue;
    for (auto &samples : wave.chain) samples.resize((size_t)std::max<int64_t>(0, cycle - wave.start));
  }
}

void Env::drive_adc() {
  std::normal_distribution<double> normal(0.0, 1.0);
  const double sigma = std::sqrt(rfic.noise_mw() / 2.0);
  uint64_t packed_i = 0, packed_q = 0;
  uint8_t valid = 0;
  auto &power = adc_power_[now_ & 0xffff];
  for (int c = 0; c < 4; c++) {
    cplx x = 0;
    for (const auto &wave : waves_) {
      int64_t n = now_ - wave.start;
      if (n >= 0 && n < wave.length()) {
        auto s = wave.chain[c][n];
        x += cplx(s.real(), s.imag());
      }
    }
    if (noise) x += cplx(normal(noise_rng), normal(noise_rng)) * sigma;
    x *= rfic.scale(c, now_);
    x += rfic.dc(c, now_);
    int i, q;
    adc.convert(c, x, i, q);
    bool ok = !((adc_force_invalid >> c) & 1) && (adc.drop_probability <= 0.0 ||
              std::uniform_real_distribution<double>(0.0, 1.0)(noise_rng) >= adc.drop_probability);
    if (adc_override) adc_override(now_, c, i, q, ok);
    if (ok) valid |= 1 << c;
    if (!ok) adc.invalid[c]++;
    else if (Adc::is_clip(i, q)) adc.clips[c]++;
    packed_i |= (uint64_t)(i & 0xfff) << (12 * c);
    packed_q |= (uint64_t)(q & 0xfff) << (12 * c);
    power[c] = ok ? (float)((double)i * i + (double)q * q) : 0.0f;
  }
  dut->adc_i = packed_i;
  dut->adc_q = packed_q;
  dut->adc_valid = valid;

  if ((now_ & 1023) == 0) {
    waves_.erase(std::remove_if(waves_.begin(), waves_.end(),
                                [&](const Waveform &w) { return w.end() < now_; }),
                 waves_.end());
    ppdus_.erase(std::remove_if(ppdus_.begin(), ppdus_.end(),
                                [&](const std::shared_ptr<Ppdu> &p) { return p->end < now_ - us(400); }),
                 ppdus_.end());
    demod.forget_before(now_ - us(400));
  }
}

double Env::adc_power_db(int chain, int64_t from, int64_t to) const {
  if (to - from > 0xffff || from < now_ - 0xffff) return NAN;
  double sum = 0.0;
  for (int64_t t = from; t < to; t++) sum += adc_power_[t & 0xffff][chain];
  return 10.0 * std::log10(sum / (double)(to - from) / 4194304.0);
}

// APB
void Env::drive_apb() {
  if (apb_phase_ == 0) {
    if (!apb_queue_.empty()) {
      apb_current_.reset(new ApbTransfer(apb_queue_.front()));
      apb_queue_.pop_front();
    } else if (polling && !in_reset()) {
      ApbTransfer poll;
      poll.addr = reg("RX_STATUS").addr;
      poll.poll = true;
      apb_current_.reset(new ApbTransfer(poll));
    } else {
      apb_current_.reset();
    }
    if (apb_current_) apb_phase_ = 1;
  } else if (apb_phase_ == 1) {
    apb_phase_ = 2;
  }
  if (apb_current_ && apb_phase_) {
    dut->psel = 1;
    dut->penable = apb_phase_ == 2;
    dut->pwrite = apb_current_->write;
    dut->paddr = apb_current_->addr & 0xfff;
    dut->pwdata = apb_current_->write ? apb_current_->data : 0;
    dut->pstrb = apb_current_->write ? apb_current_->strb : 0;
    dut->pprot = random_prot ? (uint8_t)(prot_rng_() & 7) : 0;
  } else {
    dut->psel = 0;
    dut->penable = 0;
    dut->pwrite = 0;
    dut->paddr = 0;
    dut->pwdata = 0;
    dut->pstrb = 0;
  }
}

ApbTransfer *Env::issue(const ApbTransfer &transfer) {
  apb_queue_.push_back(transfer);
  apb_done_.done = false;
  for (int i = 0; i < 4096; i++) {
    tick();
    if (apb_done_.done) return &apb_done_;
  }
  check.error("apb: transfer to 0x%03x never completed", transfer.addr);
  throw WatchdogExpired("APB transfer never completed");
}

// A read of RX_STATUS in the access phase of cycle c returns the state of cycle c - 1, so the
// setup phase is placed in the cycle asked for. The poll pauses meanwhile.
int Env::read_state_of(int64_t cycle) {
  const bool was_polling = polling;
  polling = false;
  while (apb_phase_ != 0 && now_ < cycle) tick();
  int state = -1;
  if (apb_phase_ == 0 && apb_queue_.empty() && now_ <= cycle) {
    run(cycle - now_);
    ApbTransfer transfer;
    transfer.addr = reg("RX_STATUS").addr;
    ApbTransfer *done = issue(transfer);
    if (done->access_cycle == cycle + 1) state = (int)(done->rdata & 15);
  }
  polling = was_polling;
  return state;
}

uint32_t Env::read(uint32_t addr, bool *slverr) {
  ApbTransfer transfer;
  transfer.addr = addr;
  ApbTransfer *done = issue(transfer);
  if (slverr) *slverr = done->slverr;
  else if (done->slverr != !reg_mapped(addr))
    check.error("apb: read of 0x%03x gave pslverr %d", addr, done->slverr);
  return done->rdata;
}

void Env::write(uint32_t addr, uint32_t data, uint8_t strb, bool *slverr) {
  ApbTransfer transfer;
  transfer.addr = addr;
  transfer.data = data;
  transfer.write = true;
  transfer.strb = strb;
  ApbTransfer *done = issue(transfer);
  if (slverr) *slverr = done->slverr;
  else if (done->slverr != !reg_mapped(addr))
    check.error("apb: write of 0x%03x gave pslverr %d", addr, done->slverr);
}

void Env::write_field(const std::string &name, const std::string &field, int value) {
  const Register &entry = reg(name);
  uint32_t word = read(entry.addr);
  write(entry.addr, field_insert(name, field, word, (uint32_t)value));
}

void Env::counters(uint32_t out[NUM_COUNTERS]) {
  for (int i = 0; i < NUM_COUNTERS; i++) out[i] = counter(i);
}

void Env::enable(bool on) {
  uint32_t ctrl = read("CTRL") & 1u;
  write("CTRL", on ? (ctrl | 1u) : 0u);
  for (auto &stream : demod.streams) {
    if (!on) {
      stream.allow_jump = true;
      stream.jump_until = INT64_MAX;
    } else if (stream.allow_jump) {
      stream.jump_until = now_;
    }
  }
}

void Env::commit() {
  uint32_t ctrl = read("CTRL") & 1u;
  write("CTRL", ctrl | 2u);
}

bool Env::configure(const std::function<void()> &writes, int64_t limit) {
  write("STATUS", 0x6);
  writes();
  commit();
  uint32_t status = read("STATUS");
  if (status & 2u) {
    check.error("configure: commit refused, STATUS 0x%x", status);
    return false;
  }
  if ((read("CTRL") & 1u) == 0) enable(true);
  int64_t deadline = now_ + limit;
  while (now_ < deadline) {
    if (read("STATUS") & 4u) {
      write("STATUS", 0x4);
      return true;
    }
    run(64);
  }
  check.error("configure: no swap within %lld cycles", (long long)limit);
  return false;
}

void Env::drive_fb() {
  demod.drive(now_);
  const Report &report = demod.fb();
  dut->fb_valid = demod.fb_valid();
  if (demod.fb_valid()) {
    dut->fb_rx_num = report.rx_num & 15;
    dut->fb_kind = report.kind & 7;
    dut->fb_ok = report.ok;
    dut->fb_format = report.format & 7;
    dut->fb_bw = report.bw & 3;
    dut->fb_bss_color = report.color & 63;
    dut->fb_ppdu_end = ts(report.ppdu_end);
    dut->fb_field_end = ts(report.field_end);
    mac.on_report(report);
    last_fb_cycle = now_;
  } else {
    dut->fb_rx_num = 0;
    dut->fb_kind = 0;
    dut->fb_ok = 0;
    dut->fb_format = 0;
    dut->fb_bw = 0;
    dut->fb_bss_color = 0;
    dut->fb_ppdu_end = 0;
    dut->fb_field_end = 0;
  }
}

// STATUS TRACE
uint32_t Env::status_at(int64_t cycle, int64_t *sample_cycle) const {
  auto it = std::upper_bound(trace.begin(), trace.end(), cycle,
                             [](int64_t c, const StatusSample &s) { return c < s.cycle; });
  if (it == trace.begin()) {
    if (sample_cycle) *sample_cycle = -1;
    return 0;
  }
  --it;
  if (sample_cycle) *sample_cycle = it->cycle;
  return it->value;
}

int Env::state_at(int64_t cycle, int64_t *sample_cycle) const {
  return (int)(status_at(cycle, sample_cycle) & 15);
}

// OUTPUT SAMPLING
void Env::check_reset_outputs() {
  const char *bad = nullptr;
  if (dut->p20_tvalid || dut->s20_tvalid || dut->p40_tvalid || dut->p80_tvalid || dut->w160_tvalid)
    bad = "tvalid";
  else if (dut->rfic_gain_strobe) bad = "rfic_gain_strobe";
  else if (dut->rfic_gain_index || dut->rfic_lna_state) bad = "rfic_gain_index or rfic_lna_state";
  else if (dut->rx_start || dut->rx_end || dut->rx_end_reason) bad = "rx_start, rx_end or rx_end_reason";
  else if (dut->cca_primary_busy != 1) bad = "cca_primary_busy";
  else if (dut->cca_ed_bitmap) bad = "cca_ed_bitmap";
  else if (dut->cca_sec20_busy || dut->cca_sec40_busy || dut->cca_sec80_busy) bad = "secondary busy";
  else if (dut->ofdm_en || dut->dsss_en) bad = "ofdm_en or dsss_en";
  else if (dut->pready || dut->pslverr) bad = "pready or pslverr";
  if (bad) check.error("reset: %s not at its reset value in cycle %lld", bad, (long long)now_);
}

void Env::check_lock_window(const EnableReception &rx) {
  for (const Strobe &strobe : strobes) {
    if (strobe.cycle >= rx.t0 && (rx.t1 < 0 || strobe.cycle <= rx.t1)) {
      strobe_in_lock++;
      check.error("rfic: gain strobe on chain %d at cycle %lld inside the lock window %lld..%lld",
                  strobe.chain, (long long)strobe.cycle, (long long)rx.t0, (long long)rx.t1);
    }
  }
}

// Every closed reception on a stream lines up with the enable of the same reception.
void Env::reconcile() {
  for (auto &stream : demod.streams) {
    for (auto &rx : stream.receptions) {
      if (rx.reconciled || !rx.closed) continue;
      rx.reconciled = true;
      const EnableReception *match = nullptr;
      for (const auto &en : enables) {
        if (en.t0 > rx.start_ts) break;
        if (rx.start_ts - en.t0 < stream.spacing || (rx.start_gap && en.t1 >= 0 && rx.start_ts <= en.t1 + stream.spacing))
          match = &en;
      }
      if (!match) {
        if (!enables.empty() && enables.front().t0 > rx.start_ts) continue;  // pruned history
        check.error("%s: START at TS %lld with no enable rise at or up to %d cycles before it", stream.name.c_str(),
                    (long long)rx.start_ts, stream.spacing);
        continue;
      }
      if (match->cut_by_reset) continue;
      if (match->dsss != rx.dsss || (!match->dsss) != rx.ofdm)
        check.error("%s: reception at TS %lld tagged OFDM %d DSSS %d, enable says %s", stream.name.c_str(),
                    (long long)rx.start_ts, rx.ofdm, rx.dsss, match->dsss ? "DSSS" : "OFDM");
      if (match->t1 < 0) {
        rx.reconciled = false;  // enable still high, check again later
        continue;
      }
      int64_t late = rx.last_ts - match->t1;
      if (late < 0 || (late >= stream.spacing && !rx.last_gap))
        check.error("%s: tlast at TS %lld, close time from the enable is %lld", stream.name.c_str(),
                    (long long)rx.last_ts, (long long)match->t1);
    }
  }
}

void Env::sample_outputs() {
  if (in_reset()) check_reset_outputs();
  else if (scoreboard) {
    if (now_ == ts0_) scoreboard->restart();
    scoreboard->cycle(*dut, now_);
  }

  // APB COMPLETION
  if (apb_phase_ == 2 && apb_current_) {
    if (dut->pready) {
      ApbTransfer &transfer = *apb_current_;
      transfer.rdata = dut->prdata;
      transfer.slverr = dut->pslverr;
      transfer.access_cycle = now_;
      transfer.done = true;
      if (transfer.poll) {
        if (trace.empty() || trace.back().value != transfer.rdata || now_ - trace.back().cycle > 64) {
          if (verbose && (trace.empty() || trace.back().value != transfer.rdata))
            note("%lld RX_STATUS 0x%04x %s", (long long)(now_ - 1), transfer.rdata, state_name(transfer.rdata & 15));
          trace.push_back({now_ - 1, transfer.rdata});
        }
        polled_[(now_ - 1) & 4095] = now_ - 1;
        if (on_poll) on_poll(now_ - 1, transfer.rdata);
      } else {
        apb_done_ = transfer;
      }
      apb_phase_ = 0;
      apb_current_.reset();
    } else {
      apb_current_->waits++;
      if (!in_reset() && apb_current_->waits == 1)
        check.error("apb: wait state at cycle %lld on 0x%03x", (long long)now_, apb_current_->addr);
    }
  }
  if (in_reset()) {
    mac.reset_cycle = now_;
    return;
  }

  // RFIC
  for (int c = 0; c < 4; c++) {
    int index = (int)((dut->rfic_gain_index >> (7 * c)) & 0x7f);
    int lna = (int)((dut->rfic_lna_state >> (2 * c)) & 3);
    if ((dut->rfic_gain_strobe >> c) & 1) {
      rfic.strobe(c, index, lna, now_);
      // checked against the lock window once the enable has fallen
      strobes.push_back({now_, c, index, lna});
    } else if (index != rfic.index(c) || lna != rfic.lna(c)) {
      check.error("rfic: chain %d gain changed to %d/%d without a strobe at cycle %lld", c, index, lna,
                  (long long)now_);
      rfic.strobe(c, index, lna, now_);
    }
  }
  if (strobes.size() > 100000) strobes.erase(strobes.begin(), strobes.begin() + 50000);

  // STREAMS
  struct Pins {
    CData valid;
    CData ready;
    const uint32_t *data;
    QData user;
    CData last;
  } pins[5] = {
      {dut->p20_tvalid, dut->p20_tready, dut->p20_tdata.data(), dut->p20_tuser, dut->p20_tlast},
      {dut->s20_tvalid, dut->s20_tready, dut->s20_tdata.data(), dut->s20_tuser, dut->s20_tlast},
      {dut->p40_tvalid, dut->p40_tready, dut->p40_tdata.data(), dut->p40_tuser, dut->p40_tlast},
      {dut->p80_tvalid, dut->p80_tready, dut->p80_tdata.data(), dut->p80_tuser, dut->p80_tlast},
      {dut->w160_tvalid, dut->w160_tready, dut->w160_tdata.data(), dut->w160_tuser, dut->w160_tlast},
  };
  auto to_abs = [this](uint32_t value) { return abs_of_ts(value); };
  for (int s = 0; s < 5; s++) {
    StreamMonitor &stream = demod.streams[s];
    size_t before = stream.beats;
    bool keep = stream.keep;
    stream.keep = keep || s == 0;
    stream.observe(now_, pins[s].valid, pins[s].ready, pins[s].data, pins[s].user, pins[s].last, check,
                   to_abs);
    if (s == 0 && stream.beats != before) {
      Beat beat = stream.history.back();
      if (!keep) stream.history.pop_back();
      demod.observe_p20(beat, now_, to_abs);
    }
    stream.keep = keep;
  }

  // DEMODULATOR ENABLES
  bool ofdm = dut->ofdm_en, dsss = dut->dsss_en;
  if (ofdm && dsss) check.error("ofdm_en and dsss_en both high at cycle %lld", (long long)now_);
  for (int kind = 0; kind < 2; kind++) {
    bool level = kind ? dsss : ofdm;
    bool &prev = kind ? prev_dsss_en_ : prev_ofdm_en_;
    if (verbose && level != prev) note("%lld %s_en %d", (long long)now_, kind ? "dsss" : "ofdm", level);
    if (level && !prev) {
      EnableReception rx;
      rx.dsss = kind;
      rx.rise_cycle = now_;
      rx.t0 = now_ - LATENCY;
      // settled flag at the lock, from the RX_STATUS trace
      bool polled = false;
      for (int64_t c = rx.t0; c <= rx.t0 + 2; c++) polled |= polled_[c & 4095] == c;
      if (polled) {
        settled_checked++;
        if (!((status_at(rx.t0 + 2) >> 9) & 1))
          check.error("lock at %lld (enable rise %lld) without RX_STATUS.SETTLED", (long long)rx.t0,
                      (long long)now_);
      } else {
        settled_unchecked++;
      }
      enables.push_back(rx);
    } else if (!level && prev) {
      for (auto it = enables.rbegin(); it != enables.rend(); ++it)
        if (it->dsss == (bool)kind && it->t1 < 0) {
          it->t1 = now_ - 1 - LATENCY;
          it->fall_cycle = now_;
          check_lock_window(*it);
          break;
        }
    }
    prev = level;
  }
  if (enables.size() > 4096) enables.erase(enables.begin(), enables.begin() + 2048);

  // MAC
  if (verbose && (dut->rx_start || dut->rx_end || ((dut->rfic_gain_strobe) != 0)))
    note("%lld rx_start %d rx_end %d reason %d strobe 0x%x index 0x%07x lna 0x%02x", (long long)now_, dut->rx_start,
         dut->rx_end, dut->rx_end_reason, dut->rfic_gain_strobe, dut->rfic_gain_index, dut->rfic_lna_state);
  if (verbose && demod.fb_valid())
    note("%lld report kind %d ok %d num %d", (long long)now_, demod.fb().kind, demod.fb().ok, demod.fb().rx_num);
  mac.observe(now_, dut->rx_start, dut->rx_end, dut->rx_end_reason, dut->cca_primary_busy,
              dut->cca_ed_bitmap, dut->cca_sec20_busy, dut->cca_sec40_busy, dut->cca_sec80_busy, check);
}

// Every counter is read once at the end, so the scoreboard compares the totals of the run.
void Env::final_checks(bool body_completed) {
  if (!scoreboard) {
    std::printf("scoreboard: off (--scoreboard=0)\n");
    return;
  }
  if (body_completed && !in_reset() && scoreboard->ready()) {
    polling = false;
    uint32_t totals[NUM_COUNTERS];
    counters(totals);
  } else if (body_completed) {
    check.error("scoreboard: final counter read not made, the test ended in reset");
  }
  scoreboard->summary();
  if (scoreboard->ready() && scoreboard->divergences() == 0 && body_completed && now_ > 0 &&
      scoreboard->beats_compared() == 0 && !in_reset())
    check.error("scoreboard: no stream beat was compared");
}
