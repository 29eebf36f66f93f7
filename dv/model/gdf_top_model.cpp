#include "gdf_top_model.h"

#include <algorithm>

namespace gdf {

namespace {

constexpr uint32_t kId = 0x47444645;
constexpr uint32_t kVersion = 0x00010000;
constexpr uint32_t kCountMax = 0xFFFFFFFFu;
constexpr int kCntRefused = 33;
constexpr int kCntSwap = 34;
constexpr int kCntLockDefer = 35;
constexpr int kCntLockLate = 36;
constexpr size_t kEventRoom = 9;  // queued entries plus the lock and close being written

// REGISTER ADDRESSES
constexpr uint32_t kCtrl = 0x008, kStatus = 0x00C, kRxStatus = 0x010, kTimestamp = 0x014;
constexpr uint32_t kCcaStatus = 0x018, kP20Power = 0x01C, kChainGain = 0x020, kChainPower = 0x030;
constexpr uint32_t kEdPower = 0x040, kCounterBase = 0x200, kActiveBase = 0x300;
constexpr uint32_t kMode = 0x100, kAdc = 0x104, kRfic = 0x108, kLnaGain = 0x10C, kStep = 0x110;
constexpr uint32_t kCal = 0x120, kWindow = 0x130, kDetect = 0x134, kLoss = 0x138, kNeighbor = 0x13C;
constexpr uint32_t kTarget = 0x140, kLoop = 0x144, kOfdm = 0x148, kOfdmX = 0x14C, kTemplate = 0x150;
constexpr uint32_t kDsss = 0x160, kWatchdog = 0x164, kSigTimeout = 0x168, kSfdTimeout = 0x16C;
constexpr uint32_t kHdrTimeout = 0x170, kIgnoreMax = 0x174, kRifs = 0x178, kFlush = 0x17C;
constexpr uint32_t kDecode = 0x180, kCcaEd = 0x184, kCcaSec = 0x188, kCcaSec80 = 0x18C, kObssPd = 0x190;
constexpr uint32_t kGuard = 0x194, kMargin = 0x198, kLockTime = 0x19C, kDcAcqLen = 0x1A0, kSamples = 0x1A4;
constexpr uint32_t kConfigLast = kConfigBase + 4 * (kConfigWords - 1);

uint32_t bits_of(uint32_t word, int lsb, int width) { return (word >> lsb) & ((1u << width) - 1); }

uint32_t q12(int value) { return static_cast<uint32_t>(value) & 0xFFF; }

}  // namespace

TopModel::TopModel(const ChzCoefficients &coefficients, const std::array<ConfigWord, kConfigWords> &shape,
                   int num_chains)
    : num_chains_(num_chains),
      shape_(shape),
      chz_(coefficients, num_chains),
      pwr_(num_chains),
      evt_(num_chains),
      gcl_(num_chains),
      ofd_(num_chains),
      dss_(num_chains) {
  reset();
}

void TopModel::reset() {
  chz_.reset();
  pwr_.reset();
  for (auto &unit : adc_) unit.reset();
  evt_.reset();
  cca_.reset();
  gcl_.reset();
  fsm_.reset();
  ofd_.reset();
  dss_.reset();
  cycle_ = 0;
  ts_ = 0;
  for (int w = 0; w < kConfigWords; ++w) program_[w] = active_[w] = shape_[w].reset;
  enable_ = false;
  commit_pending_ = false;
  refused_ = swapped_ = false;
  ovf_status_ = 0;
  counter_.fill(0);
  status_ = Status();
  short_ = PwrShort();
  for (int n = 0; n < kMaxChains; ++n) short_.adc_dbfs[n] = short_.p20_dbfs[n] = -2048;
  for (int k = 0; k < kLegs; ++k) short_.sub_dbm[k] = -2048;
  short_.p20_dbm = -2048;
  short_.loss_dbm = -2048;
  for (int n = 0; n < kMaxChains; ++n) short_.loss_dbfs[n] = -2048;
  short_.p20_old_dbm = 2047;
  short_.short_full = false;
  short_.short_fill = 0;
  short_drop_ = false;
  long_ = PwrLong();
  for (int k = 0; k < kLegs; ++k) long_.ed_dbm[k] = -2048;
  long_.s40_dbm = long_.s80_dbm = -2048;
  long_.long_full = false;
  long_.emptied = false;
  long_.counted = false;
  long_.stepped = false;
  hist_pending_ = false;
  prev_enable_ = false;
  fsm_state_ = ctl::kInit;
  drop_long_full_ = false;
  last_swap_ = -1;
  decode();
  route_now_ = chz_route(chz_cfg_.bw, chz_cfg_.primary);
  for (bool &defined : route_before_.data_defined) defined = false;
  route_change_ts_ = 0;
}

// CONFIGURATION DECODE
uint32_t TopModel::field(uint32_t addr, int lsb, int width) const {
  return bits_of(active_[(addr - kConfigBase) >> 2], lsb, width);
}

int TopModel::signed_field(uint32_t addr, int lsb, int width) const {
  return sign_extend(field(addr, lsb, width), width);
}

void TopModel::decode() {
  const uint32_t mask = field(kMode, 0, 4), bw = field(kMode, 4, 2), primary = field(kMode, 8, 3);

  adc_cfg_.dc_en = field(kAdc, 0, 1);
  adc_cfg_.dc_acq = field(kAdc, 1, 1);
  adc_cfg_.dc_shift = field(kAdc, 4, 4);
  adc_cfg_.clip_win = field(kAdc, 8, 8);
  adc_cfg_.acq_log2 = field(kDcAcqLen, 0, 4);

  chz_cfg_.chain_mask = mask;
  chz_cfg_.bw = bw;
  chz_cfg_.primary = primary;

  pwr_cfg_.chain_mask = mask;
  pwr_cfg_.bw = bw;
  pwr_cfg_.primary = primary;
  pwr_cfg_.short_win = field(kWindow, 0, 6);
  pwr_cfg_.long_win = field(kWindow, 8, 6);
  for (int n = 0; n < kMaxChains; ++n) pwr_cfg_.cal[n] = static_cast<int>(field(kCal + 4 * n, 0, 12));

  evt_cfg_.chain_mask = mask;
  evt_cfg_.bw = bw;
  evt_cfg_.primary = primary;
  evt_cfg_.sat_thresh = field(kAdc, 16, 8);
  evt_cfg_.clip_win = field(kAdc, 8, 8);
  evt_cfg_.det_thresh = signed_field(kDetect, 0, 12);
  evt_cfg_.rise_thresh = signed_field(kDetect, 16, 12);
  evt_cfg_.rise_one = field(kDetect, 28, 4);
  evt_cfg_.loss_thresh = signed_field(kLoss, 0, 12);
  evt_cfg_.loss_hold = field(kLoss, 16, 16);
  evt_cfg_.nbr_margin = signed_field(kNeighbor, 0, 12);
  evt_cfg_.short_win = field(kWindow, 0, 6);
  evt_cfg_.nbr_hold = field(kGuard, 0, 5);
  evt_cfg_.nbr_quiet = field(kGuard, 8, 5);
  evt_cfg_.onset_wait = field(kGuard, 16, 3);
  evt_cfg_.rise_wait = field(kGuard, 24, 7);
  evt_cfg_.onset_drop = static_cast<int>(field(kMargin, 0, 8));

  cca_cfg_.bw = bw;
  cca_cfg_.primary = primary;
  cca_cfg_.ed_thresh = signed_field(kCcaEd, 0, 12);
  cca_cfg_.hyst = field(kCcaEd, 16, 8);
  cca_cfg_.s20_thresh = signed_field(kCcaSec, 0, 12);
  cca_cfg_.s40_thresh = signed_field(kCcaSec, 16, 12);
  cca_cfg_.s80_thresh = signed_field(kCcaSec80, 0, 12);

  gcl_cfg_.chain_mask = mask;
  gcl_cfg_.bw = bw;
  gcl_cfg_.settle = field(kRfic, 0, 10);
  for (int s = 0; s < 4; ++s) {
    gcl_cfg_.lna_gain[s] = field(kLnaGain, 8 * s, 8);
    gcl_cfg_.step_index[s] = field(kStep + 4 * s, 0, 7);
    gcl_cfg_.step_lna[s] = field(kStep + 4 * s, 8, 2);
  }
  gcl_cfg_.ta = signed_field(kTarget, 0, 12);
  gcl_cfg_.td = signed_field(kTarget, 16, 12);
  gcl_cfg_.loop_n = field(kLoop, 0, 6);
  gcl_cfg_.loop_dev = field(kLoop, 8, 8);
  gcl_cfg_.loop_large = field(kLoop, 16, 4);
  gcl_cfg_.loop_small = field(kLoop, 20, 4);
  gcl_cfg_.track_en = field(kMode, 13, 1);
  gcl_cfg_.hist_wait = field(kLockTime, 16, 8);

  fsm_cfg_.band = field(kMode, 6, 1);
  fsm_cfg_.bw = bw;
  fsm_cfg_.dsss_en = field(kMode, 11, 1);
  fsm_cfg_.rifs_en = field(kMode, 12, 1);
  fsm_cfg_.color_en = field(kMode, 14, 1);
  fsm_cfg_.obss_en = field(kMode, 15, 1);
  fsm_cfg_.bss_color = field(kMode, 16, 6);
  fsm_cfg_.wdog = field(kWatchdog, 0, 20);
  fsm_cfg_.sig_to = field(kSigTimeout, 0, 20);
  fsm_cfg_.sfd_to = field(kSfdTimeout, 0, 20);
  fsm_cfg_.hdr_to = field(kHdrTimeout, 0, 20);
  fsm_cfg_.ign_max = field(kIgnoreMax, 0, 24);
  fsm_cfg_.rifs_range = field(kRifs, 0, 12);
  fsm_cfg_.rifs_wait = field(kRifs, 16, 12);
  fsm_cfg_.flush = field(kFlush, 0, 16);
  fsm_cfg_.decode_max = field(kDecode, 0, 16);
  fsm_cfg_.loss_hold = evt_cfg_.loss_hold;
  fsm_cfg_.obss_thresh = signed_field(kObssPd, 0, 12);
  fsm_cfg_.ign_drop = static_cast<int>(field(kMargin, 8, 8));
  fsm_cfg_.cap_margin = static_cast<int>(field(kMargin, 16, 8));
  fsm_cfg_.nbr_margin = evt_cfg_.nbr_margin;
  fsm_cfg_.lock_deadline = field(kLockTime, 0, 12);
  fsm_cfg_.fine_wait = field(kSamples, 0, 5);
  fsm_cfg_.rifs_win = field(kSamples, 8, 5);

  det_cfg_.chain_mask = mask;
  det_cfg_.ofd_win = field(kOfdm, 0, 6);
  det_cfg_.ofd_plateau = field(kOfdm, 8, 6);
  det_cfg_.ofd_peaks = field(kOfdm, 16, 4);
  det_cfg_.ofd_thresh = field(kOfdm, 24, 8);
  det_cfg_.ofd_xthresh = field(kOfdmX, 0, 8);
  det_cfg_.ofd_thresh_one = field(kOfdmX, 8, 8);
  det_cfg_.ofd_miss = field(kSamples, 16, 5);
  for (int t = 0; t < 16; ++t) det_cfg_.ofd_tmpl[t] = static_cast<uint8_t>(field(kTemplate + 4 * (t / 4), 8 * (t % 4), 8));
  det_cfg_.dss_thresh = field(kDsss, 0, 8);
  det_cfg_.dss_syms = field(kDsss, 8, 4);
}

bool TopModel::commit_valid(uint32_t mode) const {
  const uint32_t chains = mode & 0xF & ((1u << num_chains_) - 1);
  const uint32_t bw = bits_of(mode, 4, 2), band = bits_of(mode, 6, 1), primary = bits_of(mode, 8, 3);
  if (chains == 0) return false;
  if (bw >= 2 && band == 0) return false;
  return primary < (1u << bw);
}

// REGISTERS
bool TopModel::mapped(uint32_t a) const {
  return a <= 0x05C || (a >= kConfigBase && a <= kConfigLast) ||
         (a >= kCounterBase && a < kCounterBase + 4 * kCounters) ||
         (a >= kActiveBase && a <= kConfigLast + 0x200);
}

uint32_t TopModel::read(uint32_t a) const {
  if (a == 0x000) return kId;
  if (a == 0x004) return kVersion;
  if (a == kCtrl) return (enable_ ? 1u : 0u) | (commit_pending_ ? 2u : 0u);
  if (a == kStatus) return (commit_pending_ ? 1u : 0u) | (refused_ ? 2u : 0u) | (swapped_ ? 4u : 0u) | (ovf_status_ << 3);
  if (a == kRxStatus) return status_.rx_status;
  if (a == kTimestamp) return ts_;
  if (a == kCcaStatus) return status_.cca_status;
  if (a == kP20Power) return status_.p20_power;
  if (a >= kChainGain && a < kChainGain + 16) return status_.chain_gain[(a - kChainGain) >> 2];
  if (a >= kChainPower && a < kChainPower + 16) return status_.chain_power[(a - kChainPower) >> 2];
  if (a >= kEdPower && a < kEdPower + 32) return status_.ed_power[(a - kEdPower) >> 2];
  if (a >= kConfigBase && a <= kConfigLast) return program_[(a - kConfigBase) >> 2];
  if (a >= kActiveBase && a <= kConfigLast + 0x200) return active_[(a - kActiveBase) >> 2];
  if (a >= kCounterBase && a < kCounterBase + 4 * kCounters) return counter_[(a - kCounterBase) >> 2];
  return 0;
}

// STEP
void TopModel::step(const TopIn &in, TopOut &out) {
  out = TopOut();
  const uint64_t c = cycle_;

  // APB READ SIDE
  const bool access = in.psel && in.penable;
  const uint32_t word_addr = in.paddr & 0xFFC;
  out.pready = access;
  out.pslverr = access && !mapped(word_addr);
  if (access && !in.pwrite) out.prdata = read(word_addr);

  // REGISTERED UNIT OUTPUTS
  std::array<AdcOut, kMaxChains> adc_out;
  for (int n = 0; n < kMaxChains; ++n) adc_out[n] = adc_[n].out();
  const ctl::EvtOut evt_out = evt_.out();
  const ctl::CcaOut cca_out = cca_.out();
  const bool ofd_detect = ofd_.detect(), dss_detect = dss_.detect();

  // POWER LEVELS OF THIS CYCLE
  bool short_valid = false;
  while (!pwr_.short_out.empty() && pwr_.short_out.front().update_cycle + 27 <= static_cast<int64_t>(c)) {
    if (pwr_.short_out.front().update_cycle + 27 == static_cast<int64_t>(c)) {
      short_ = pwr_.short_out.front();
      short_valid = true;
    }
    pwr_.short_out.pop_front();
  }
  if (short_drop_) short_.short_full = false;
  bool hist_done = false;
  if (hist_pending_ && hist_due_ == c) {
    hist_done = true;
    hist_pending_ = false;
  }

  // STATE MACHINE AND GAIN CONTROL
  ctl::FsmIn fsm_in;
  fsm_in.enable = enable_;
  fsm_in.ts_now = ts_;
  fsm_in.cfg = fsm_cfg_;
  fsm_in.evt_sat = evt_out.sat;
  fsm_in.evt_detect = evt_out.detect;
  fsm_in.evt_rise = evt_out.rise;
  fsm_in.evt_loss = evt_out.loss;
  fsm_in.evt_nbr_block = evt_out.nbr_block;
  fsm_in.evt_nbr_quiet = evt_out.nbr_quiet;
  fsm_in.evt_nbr_level = evt_out.nbr_level;
  fsm_in.evt_nbr_take = evt_out.nbr_take;
  fsm_in.ofd_detect = ofd_detect;
  fsm_in.dss_detect = dss_detect;
  fsm_in.short_valid = short_valid;
  fsm_in.short_full = short_.short_full;
  fsm_in.p20_dbm = short_.p20_dbm;
  fsm_in.short_win = std::min(std::max(evt_cfg_.short_win, 4u), 32u);
  fsm_in.fb_valid = in.fb_valid;
  fsm_in.fb_rx_num = in.fb_rx_num & 15;
  fsm_in.fb_kind = in.fb_kind & 7;
  fsm_in.fb_ok = in.fb_ok;
  fsm_in.fb_format = in.fb_format & 7;
  fsm_in.fb_bw = in.fb_bw & 3;
  fsm_in.fb_bss_color = in.fb_bss_color & 63;
  fsm_in.fb_ppdu_end = in.fb_ppdu_end & kTsMask;
  fsm_in.fb_field_end = in.fb_field_end & kTsMask;
  fsm_in.commit_pending = commit_pending_;
  const ctl::FsmOut fsm_reg = fsm_.out(fsm_in);
  fsm_in.streams_idle = chz_.streams_idle_registers() && !fsm_reg.rx_lock && !fsm_reg.rx_close;
  fsm_in.evq_room = chz_.events_queued() + (fsm_reg.rx_lock ? 1 : 0) + (fsm_reg.rx_close ? 1 : 0) <= kEventRoom;
  // Every unit takes the swap as its clear in the swap cycle, one cycle before the new active copy.
  const bool swap = fsm_.out(fsm_in).swap;
  const bool clear = swap;

  ctl::GclIn gcl_in;
  gcl_in.enable = enable_;
  gcl_in.clear = clear;
  gcl_in.cfg = gcl_cfg_;
  gcl_in.ts_now = ts_;
  gcl_in.cmd_init = fsm_reg.cmd_init;
  gcl_in.cmd_coarse = fsm_reg.cmd_coarse;
  gcl_in.cmd_fine = fsm_reg.cmd_fine;
  gcl_in.cmd_hold = fsm_reg.cmd_hold;
  gcl_in.cmd_relock = fsm_reg.cmd_relock;
  gcl_in.cmd_relock_bw = fsm_reg.cmd_relock_bw;
  gcl_in.cmd_stf_ts = fsm_reg.cmd_stf_ts;
  gcl_in.cmd_ltf_ts = fsm_reg.cmd_ltf_ts;
  gcl_in.short_valid = short_valid;
  for (int n = 0; n < kMaxChains; ++n) {
    gcl_in.adc_dbfs[n] = short_.adc_dbfs[n];
    gcl_in.p20_dbfs[n] = short_.p20_dbfs[n];
    gcl_in.short_fill[n] = (short_.short_fill >> n) & 1;
    gcl_in.hist_dbfs[n] = hist_.dbfs[n];
  }
  gcl_in.hist_done = hist_done;
  const ctl::GclOut gcl_out = gcl_.out(gcl_in);

  fsm_in.gcl_step = gcl_out.step;
  fsm_in.gcl_settle_busy = gcl_out.settle_busy;
  fsm_in.gcl_settle_done = gcl_out.settle_done;
  fsm_in.gcl_settled = gcl_out.settled;
  fsm_in.gcl_relock_done = gcl_out.relock_done;
  fsm_in.gcl_relock_late = gcl_out.relock_late;
  const ctl::FsmOut fsm_out = fsm_.out(fsm_in);

  // CHANNELIZER AND STREAMS
  ChzIn chz_in;
  chz_in.enable = enable_;
  chz_in.clear = clear;
  chz_in.cfg = chz_cfg_;
  chz_in.ts_now = ts_;
  for (int n = 0; n < kMaxChains; ++n) {
    chz_in.adc_i[n] = adc_out[n].cond_i;
    chz_in.adc_q[n] = adc_out[n].cond_q;
    chz_in.theta[n] = gcl_out.theta[n];
  }
  chz_in.relock_valid = gcl_out.relock_valid;
  chz_in.relock_ts = gcl_out.relock_ts;
  chz_in.rx_lock = fsm_out.rx_lock;
  chz_in.rx_lock_kind = fsm_out.rx_lock_kind;
  chz_in.rx_lock_ts = fsm_out.rx_lock_ts;
  chz_in.rx_lock_num = fsm_out.rx_lock_num;
  chz_in.rx_close = fsm_out.rx_close;
  chz_in.rx_close_abort = fsm_out.rx_close_abort;
  chz_in.rx_close_ts = fsm_out.rx_close_ts;
  for (int s = 0; s < kStreams; ++s) chz_in.tready[s] = in.tready[s];
  ChzOut chz_out;
  chz_.step(chz_in, chz_out);

  // POWER
  PwrIn pwr_in;
  pwr_in.enable = enable_;
  pwr_in.clear = clear;
  pwr_in.cfg = pwr_cfg_;
  pwr_in.ts_now = ts_;
  for (int n = 0; n < kMaxChains; ++n) {
    pwr_in.adc_i[n] = adc_out[n].cond_i;
    pwr_in.adc_q[n] = adc_out[n].cond_q;
    pwr_in.rho[n] = gcl_out.rho[n];
    pwr_in.settling[n] = gcl_out.settling[n];
    pwr_in.settle_end[n] = gcl_out.settle_end[n];
    pwr_in.gain_write = pwr_in.gain_write || (n < num_chains_ && gcl_out.rfic_strobe[n]);
    for (int k = 0; k < kLegs; ++k) pwr_in.meas[n][k] = chz_out.meas[n][k];
  }
  pwr_in.gain_init = fsm_reg.cmd_init;
  pwr_in.meas_valid = chz_out.meas_valid;
  pwr_in.hist_req = gcl_out.hist_req;
  pwr_in.hist_bw = gcl_out.hist_bw;
  pwr_in.hist_ts = gcl_out.hist_ts;
  const size_t hist_before = pwr_.hist_out.size();
  pwr_.step(pwr_in);
  short_drop_ = pwr_in.clear || pwr_.settle_restart;

  // A long restart abandons the history read, and a new request replaces the one in progress.
  const bool enable_before = prev_enable_;
  if (clear || (enable_ && !prev_enable_)) hist_pending_ = false;
  prev_enable_ = enable_;
  if (pwr_.hist_out.size() > hist_before) {
    hist_ = pwr_.hist_out.back();
    hist_pending_ = true;
    hist_due_ = c + 19 + static_cast<uint64_t>(hist_.blocks);
  }
  pwr_.hist_out.clear();

  bool long_valid = false;
  if (drop_long_full_) long_.long_full = false;
  while (!pwr_.long_out.empty() && pwr_.long_out.front().block_cycle + 37 <= static_cast<int64_t>(c)) {
    if (pwr_.long_out.front().block_cycle + 37 == static_cast<int64_t>(c)) {
      // A window emptied by INIT settles after a full one keeps the powers and the full flag.
      const PwrLong &next = pwr_.long_out.front();
      if (next.emptied && long_.long_full) {
        long_.block_cycle = next.block_cycle;
      } else {
        long_ = next;
      }
      long_valid = true;
    }
    pwr_.long_out.pop_front();
  }
  drop_long_full_ = !enable_ || clear || (enable_ && !enable_before);

  // PORT OUTPUTS
  for (int s = 0; s < kStreams; ++s) {
    out.tvalid[s] = chz_out.tvalid[s];
    out.beat[s] = chz_out.beat[s];
    const uint32_t beat_ts = chz_out.beat[s].ts();
    if (ts_diff(beat_ts, route_change_ts_) >= kLanesSettle) out.lanes_defined[s] = route_now_.data_defined[s];
    else if (ts_diff(route_change_ts_, beat_ts) >= kLanesSettle) out.lanes_defined[s] = route_before_.data_defined[s];
  }
  out.ofdm_en = chz_out.ofdm_en;
  out.dsss_en = chz_out.dsss_en;
  for (int n = 0; n < num_chains_; ++n) {
    out.rfic_index[n] = gcl_out.rfic_index[n];
    out.rfic_lna[n] = gcl_out.rfic_lna[n];
    if (gcl_out.rfic_strobe[n]) out.rfic_strobe |= 1u << n;
  }
  out.rx_start = fsm_out.rx_start;
  out.rx_end = fsm_out.rx_end;
  out.rx_end_reason = fsm_out.rx_end_reason;
  out.cca_primary_busy = cca_out.primary_busy;
  out.cca_ed_bitmap = cca_out.ed_bitmap;
  out.cca_sec20_busy = cca_out.sec20_busy;
  out.cca_sec40_busy = cca_out.sec40_busy;
  out.cca_sec80_busy = cca_out.sec80_busy;

  // NEXT STATUS CAPTURE
  Status next;
  next.rx_status = (fsm_out.state & 15) | ((fsm_out.rx_num & 15) << 4) | (fsm_out.rx_open ? 1u << 8 : 0) |
                   (gcl_out.settled ? 1u << 9 : 0) | (chz_out.ofdm_en ? 1u << 10 : 0) |
                   (chz_out.dsss_en ? 1u << 11 : 0) | (fsm_out.pd_busy ? 1u << 12 : 0);
  next.cca_status = (cca_out.primary_busy ? 1u : 0) | (cca_out.sec20_busy ? 2u : 0) | (cca_out.sec40_busy ? 4u : 0) |
                    (cca_out.sec80_busy ? 8u : 0) | ((cca_out.ed_bitmap & 0xFF) << 8);
  next.p20_power = q12(short_.p20_dbm);
  for (int n = 0; n < num_chains_; ++n) {
    next.chain_gain[n] = (gcl_out.rfic_index[n] & 0x7F) | ((gcl_out.rfic_lna[n] & 3) << 8) |
                         ((static_cast<uint32_t>(gcl_out.theta[n]) & 0x3FF) << 16);
    next.chain_power[n] = q12(short_.adc_dbfs[n]) | (q12(short_.p20_dbfs[n]) << 16);
  }
  for (int k = 0; k < kLegs; ++k) next.ed_power[k] = q12(long_.ed_dbm[k]);
  fsm_state_ = fsm_out.state;

  // EVENTS, DETECTORS AND CCA INPUTS
  ctl::EvtIn evt_in;
  evt_in.enable = enable_ && !fsm_out.flushing;
  evt_in.clear = clear;
  evt_in.cfg = evt_cfg_;
  for (int n = 0; n < kMaxChains; ++n) evt_in.clip_count[n] = adc_out[n].clip_count;
  evt_in.gain_write = out.rfic_strobe != 0;
  evt_in.settling = gcl_out.settle_busy;
  for (int n = 0; n < kMaxChains; ++n) evt_in.dc_load = evt_in.dc_load || adc_out[n].dc_load;
  evt_in.short_valid = short_valid;
  evt_in.p20_dbm = short_.p20_dbm;
  evt_in.p20_old_dbm = short_.p20_old_dbm;
  evt_in.loss_dbm = short_.loss_dbm;
  for (int k = 0; k < kLegs; ++k) evt_in.sub_dbm[k] = short_.sub_dbm[k];
  evt_in.short_full = short_.short_full;
  evt_in.ign_loss_en = fsm_in.enable && fsm_out.state == ctl::kIgnore;
  evt_in.ign_loss_dbm = fsm_out.ign_loss_dbm;

  ctl::DetIn det_in = det_cfg_;
  det_in.enable = enable_;
  det_in.clear = clear;
  det_in.restart = fsm_out.corr_restart;
  det_in.meas_valid = chz_out.meas_valid;
  for (int n = 0; n < kMaxChains; ++n) {
    det_in.meas_i[n] = chz_out.meas_p20[n].i;
    det_in.meas_q[n] = chz_out.meas_p20[n].q;
    det_in.rho[n] = gcl_out.rho[n];
    det_in.settling[n] = gcl_out.settling[n];
  }

  ctl::CcaIn cca_in;
  cca_in.enable = enable_;
  cca_in.clear = clear;
  cca_in.cfg = cca_cfg_;
  cca_in.long_valid = long_valid;
  for (int k = 0; k < kLegs; ++k) cca_in.ed_dbm[k] = long_.ed_dbm[k];
  cca_in.s40_dbm = long_.s40_dbm;
  cca_in.s80_dbm = long_.s80_dbm;
  cca_in.long_full = long_.long_full;
  cca_in.pd_busy = fsm_out.pd_busy;

  // COUNTER PULSES
  std::array<bool, kCounters> pulse{};
  for (int i = 0; i < 4; ++i) pulse[i] = (evt_out.cnt_inc >> i) & 1;
  for (int j = 0; j < 16; ++j) pulse[4 + j] = (fsm_out.cnt_inc >> j) & 1;
  pulse[kCntLockDefer] = fsm_out.lock_defer_inc;
  pulse[kCntLockLate] = fsm_out.lock_late_inc;
  for (int s = 0; s < kStreams; ++s) pulse[20 + s] = (chz_out.ovf_inc >> s) & 1;
  for (int n = 0; n < num_chains_; ++n) {
    pulse[25 + n] = adc_out[n].clip_inc;
    pulse[29 + n] = adc_out[n].invalid_inc;
  }

  // REGISTER WRITES AND SWAP
  bool count_clear = false;
  bool refuse = false, set_pending = false, withdraw = false;
  bool clear_refused = false, clear_swapped = false;
  uint32_t clear_ovf = 0;
  std::array<uint32_t, kConfigWords> program_next = program_;
  bool enable_next = enable_;
  if (access && in.pwrite && mapped(word_addr)) {
    if (word_addr == kCtrl && (in.pstrb & 1)) {
      enable_next = in.pwdata & 1;
      if (in.pwdata & 2) {
        if (commit_valid(program_[0])) set_pending = true;
        else refuse = true;
      }
      count_clear = in.pwdata & 4;
    } else if (word_addr == kStatus && (in.pstrb & 1)) {
      clear_refused = in.pwdata & 2;
      clear_swapped = in.pwdata & 4;
      clear_ovf = (in.pwdata >> 3) & 0x1F;
    } else if (word_addr >= kConfigBase && word_addr <= kConfigLast) {
      const int w = (word_addr - kConfigBase) >> 2;
      uint32_t strobe_mask = 0;
      for (int b = 0; b < 4; ++b)
        if ((in.pstrb >> b) & 1) strobe_mask |= 0xFFu << (8 * b);
      const uint32_t keep = ~(strobe_mask & shape_[w].writable);
      program_next[w] = (program_[w] & keep) | (in.pwdata & strobe_mask & shape_[w].writable);
      if (w == 0 && commit_pending_ && !swap && !commit_valid(program_next[0])) {
        withdraw = true;
        refuse = true;
      }
    }
  }

  if (swap) {
    last_swap_ = static_cast<int64_t>(c);
    active_ = program_;
    pulse[kCntSwap] = true;
  }
  pulse[kCntRefused] = refuse;

  // STICKY STATUS AND COUNTERS
  refused_ = refuse || (refused_ && !clear_refused);
  swapped_ = swap || (swapped_ && !clear_swapped);
  ovf_status_ = (chz_out.ovf_inc & 0x1F) | (ovf_status_ & ~clear_ovf & 0x1F);
  if (swap) commit_pending_ = set_pending;
  else if (withdraw) commit_pending_ = false;
  else if (set_pending) commit_pending_ = true;
  program_ = program_next;
  enable_ = enable_next;

  for (int i = 0; i < kCounters; ++i) {
    if (count_clear) counter_[i] = 0;
    else if (pulse[i] && counter_[i] != kCountMax) ++counter_[i];
  }

  // CLOCK EDGE OF EVERY UNIT
  for (int n = 0; n < kMaxChains; ++n) {
    const bool valid = n < num_chains_ && ((in.adc_valid >> n) & 1);
    adc_[n].step(adc_cfg_, clear, valid, sign_extend(in.adc_i[n], 12), sign_extend(in.adc_q[n], 12),
                 gcl_out.dc_freeze[n] || fsm_out.dc_hold, fsm_out.dc_restore, gcl_out.dc_freeze[n],
                 gcl_out.settle_end[n], fsm_reg.cmd_hold && enable_before);
  }
  gcl_.step(gcl_in);
  fsm_.step(fsm_in);
  evt_.step(evt_in);
  ofd_.step(det_in);
  dss_.step(det_in);
  cca_.step(cca_in);

  status_ = next;
  if (swap) {
    decode();
    route_before_ = route_now_;
    route_now_ = chz_route(chz_cfg_.bw, chz_cfg_.primary);
    route_change_ts_ = static_cast<uint32_t>(cycle_ + 1) & kTsMask;
  }
  ++cycle_;
  ts_ = static_cast<uint32_t>(cycle_) & kTsMask;
}

}  // namespace gdf
