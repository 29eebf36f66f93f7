#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <deque>
#include <random>
#include <string>

#include "Vgdf_pwr.h"
#include "gdf_model.h"
#include "verilated.h"

namespace {

constexpr int kN = 4;

uint32_t get_bits(const uint32_t *words, int lsb, int width) {
  uint64_t v = 0;
  for (int b = 0; b < width; ++b) v |= static_cast<uint64_t>((words[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1) << b;
  return static_cast<uint32_t>(v);
}

void put_bits(uint32_t *words, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; ++b) {
    uint32_t &w = words[(lsb + b) / 32];
    uint32_t m = 1u << ((lsb + b) % 32);
    w = ((value >> b) & 1) ? (w | m) : (w & ~m);
  }
}

int s12(uint32_t v) { return gdf::sign_extend(v, 12); }

struct Scenario {
  std::string name;
  uint64_t cycles;
  bool gain_step;  // 30 dB coarse step with constant antenna power
};

// Floating-point estimate of a short-window leg power in dBFS
double db(double x) { return 10.0 * std::log10(x); }

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 0x707772ull;
  std::string mode = "random";
  for (int a = 1; a < argc; ++a) {
    std::sscanf(argv[a], "+seed=%" SCNu64, &seed);
    if (std::strncmp(argv[a], "+mode=", 6) == 0) mode = argv[a] + 6;
  }
  bool strict = false;
  uint64_t trace_from = ~0ull, trace_to = 0, req_offset = 40;
  unsigned force_mask = 0;
  for (int a = 1; a < argc; ++a) {
    if (std::strcmp(argv[a], "+strict=1") == 0) strict = true;
    std::sscanf(argv[a], "+trace_from=%" SCNu64, &trace_from);
    std::sscanf(argv[a], "+trace_to=%" SCNu64, &trace_to);
    std::sscanf(argv[a], "+req_offset=%" SCNu64, &req_offset);
    std::sscanf(argv[a], "+mask=%u", &force_mask);
  }
  const std::string test = strict ? std::string("pwr-change-timing") : mode == "lossrange" ? std::string("pwr-loss-range") : "pwr-" + mode;
  std::printf("seed %" PRIu64 " mode %s\n", seed, mode.c_str());
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> gauss(0.0, 1.0);
  std::uniform_real_distribution<double> uni(0.0, 1.0);

  Vgdf_pwr dut;
  gdf::PwrModel model(kN);
  gdf::PwrIn in;

  auto drive = [&]() {
    dut.enable = in.enable;
    dut.clear = in.clear;
    dut.cfg_chain_mask = in.cfg.chain_mask;
    dut.cfg_bw = in.cfg.bw;
    dut.cfg_primary = in.cfg.primary;
    // Verilator keeps bits above a port's width, so values past 63 are cut here as the port would
    dut.cfg_short_win = in.cfg.short_win & 63;
    dut.cfg_long_win = in.cfg.long_win & 63;
    uint64_t cal = 0, ai = 0, aq = 0;
    uint32_t rho = 0, settling = 0, settle_end = 0;
    for (int n = 0; n < kN; ++n) {
      cal |= static_cast<uint64_t>(in.cfg.cal[n] & 0xFFF) << (12 * n);
      ai |= static_cast<uint64_t>(in.adc_i[n] & 0xFFF) << (12 * n);
      aq |= static_cast<uint64_t>(in.adc_q[n] & 0xFFF) << (12 * n);
      rho |= (in.rho[n] & 0xFF) << (8 * n);
      settling |= in.settling[n] << n;
      settle_end |= in.settle_end[n] << n;
      for (int k = 0; k < gdf::kLegs; ++k) {
        put_bits(dut.meas_i.data(), 128 * n + 16 * k, 16, static_cast<uint32_t>(in.meas[n][k].i));
        put_bits(dut.meas_q.data(), 128 * n + 16 * k, 16, static_cast<uint32_t>(in.meas[n][k].q));
      }
    }
    dut.cfg_cal = cal;
    dut.adc_i = ai;
    dut.adc_q = aq;
    dut.ts_now = in.ts_now;
    dut.meas_valid = in.meas_valid;
    dut.rho = rho;
    dut.settling = settling;
    dut.settle_end = settle_end;
    dut.gain_write = in.gain_write;
    dut.gain_init = in.gain_init;
    dut.hist_req = in.hist_req;
    dut.hist_bw = in.hist_bw;
    dut.hist_ts = in.hist_ts;
  };

  // RESET
  dut.clk = 0;
  dut.rst_n = 0;
  drive();
  dut.eval();
  for (int k = 0; k < 4; ++k) {
    dut.clk = 1;
    dut.eval();
    dut.clk = 0;
    dut.eval();
  }
  dut.rst_n = 1;
  dut.eval();

  const bool step_mode = mode == "gainstep";
  const bool sweep_mode = mode == "winsweep";  // every short and long window setting in turn
  const bool phase_mode = mode == "rhophase";  // rho steps without a settle at every offset from an update
  // settles longer than the ring, from INIT writes and acquisition steps, alone and one after the other
  const bool empty_mode = mode == "emptied";
  // settles of 1 to 40 cycles, shorter and longer than the power pipeline, written often
  const bool short_mode = mode == "shortsettle";
  // an offset on the primary leg, constant or of alternating sign, against the loss power
  // every primary sample at -32768 - 32768j, W = 32 and cfg_bw not 0 after the first clear, so
  // the loss sum of a full window is 2^41
  const bool range_mode = mode == "lossrange";
  const bool loss_mode = mode == "loss" || range_mode;
  const uint64_t kCycles = loss_mode ? 400000 : step_mode ? 60000 : sweep_mode ? 194000 : phase_mode ? 70000 : empty_mode ? 400000 : 300000;
  uint64_t updates_driven = 0;
  double leg_amp[kN][gdf::kLegs];
  double adc_amp[kN];
  // The offsets have their own generator, so the other draws stay as in the random mode.
  std::mt19937_64 offset_rng(seed ^ 0x6c6f7373ull);
  std::uniform_real_distribution<double> offset_uni(0.0, 1.0);
  double offset_i[kN] = {}, offset_q[kN] = {};
  bool offset_alternate = false;
  auto new_levels = [&]() {
    for (int n = 0; n < kN; ++n) {
      adc_amp[n] = std::pow(10.0, -uni(rng) * 1.5) * 30.0;
      for (int k = 0; k < gdf::kLegs; ++k) leg_amp[n][k] = std::pow(10.0, -uni(rng) * 2.0) * 250.0;
    }
    if (!loss_mode) return;
    // the sign pattern the loss power removes at the width in force, and the other one now and then
    offset_alternate = (in.cfg.bw != 0) != (offset_uni(offset_rng) < 0.25);
    for (int n = 0; n < kN; ++n) {
      const unsigned p = in.cfg.primary & 7;
      const double a = leg_amp[n][p] * 40.0 * offset_uni(offset_rng);
      const double ph = 6.283185307 * offset_uni(offset_rng);
      offset_i[n] = a * std::cos(ph);
      offset_q[n] = a * std::sin(ph);
      // no noise on the primary leg of some chains, so the loss power of a removed offset is zero
      if (offset_uni(offset_rng) < 0.2) leg_amp[n][p] = 0.0;
    }
  };
  new_levels();
  if (step_mode)
    for (int n = 0; n < kN; ++n)
      for (int k = 0; k < gdf::kLegs; ++k) leg_amp[n][k] = 1200.0;
  in.cfg.cal[0] = 104;
  in.cfg.cal[1] = 96;
  in.cfg.cal[2] = -40;
  in.cfg.cal[3] = 130;
  for (int n = 0; n < kN; ++n) in.rho[n] = 45 + 10 * n;
  // rho writes land on an update cycle unless the timing mode moves them mid-period
  const int write_phase = -1;

  const uint64_t kLongLat = 37;
  uint64_t missing_long = 0, extra_long = 0;
  uint64_t offsets_shown = 0;  // write offsets already reported in the rho phase mode
  uint64_t mism_short = 0, mism_long = 0, mism_hist = 0, n_short = 0, n_long = 0, n_hist = 0;
  uint64_t mism_win = 0;
  uint64_t mism_loss_alone = 0;  // short updates that differ on loss_dbm and nothing else
  int64_t settle_left[kN] = {0, 0, 0, 0};
  bool end_pulse[kN] = {};
  // A full short window reported after the settle end of an active chain holds only samples
  // taken after it. One reported in the settle-end cycle was committed before it.
  int64_t last_end[kN] = {-1, -1, -1, -1};
  int64_t last_clear = -1;
  uint64_t stale_full = 0, fresh_checked = 0;
  double gain_lin[kN];
  // sample gain follows rho, 0 dB at rho = 50, so the antenna power stays put
  for (int n = 0; n < kN; ++n) gain_lin[n] = std::pow(10.0, (static_cast<double>(in.rho[n]) - 50.0) / 20.0);
  std::deque<std::pair<uint64_t, double>> gain_sched[kN];  // centre-time gain changes of the legs
  int64_t short_lat = -1, long_lat = -1, hist_lat = -1;
  bool lat_const = true;
  std::deque<uint64_t> upd_cycles, blk_cycles, req_cycles;
  // Updates whose short_valid and blocks whose long_valid come after a configuration change have
  // no defined dB values, so only their flags are compared.
  std::deque<uint64_t> change_cycles, cfg_changes, write_cycles;
  struct FloatShort {
    uint64_t m;
    bool chain_ok[kN];
    double chain[kN];
    bool comb_ok;
    double comb;
    bool loss_ok[kN], loss_zero[kN];  // full window, and its loss sum exactly 0
    double loss[kN];
    bool loss_comb_ok, loss_comb_zero;
    double loss_comb;
  };
  std::deque<FloatShort> float_short;
  uint64_t next_req = ~0ull;
  uint64_t skipped = 0;
  // results whose valid pulse falls in a configuration-change clear, with the flag the model gives high
  uint64_t full_at_change_short = 0, full_at_change_long = 0;
  auto at_change = [&](uint64_t c) { return std::find(cfg_changes.begin(), cfg_changes.end(), c) != cfg_changes.end(); };
  auto before_change = [&](uint64_t u, uint64_t span) {
    for (uint64_t c : cfg_changes)
      if (c > u && c - u <= span) return true;
    return false;
  };
  double max_fp_err_chain = 0, max_fp_err_comb = 0, max_fp_err_long = 0;
  double ed_min = 1e9, ed_max = -1e9, model_ed_min = 1e9, model_ed_max = -1e9;
  int64_t step_cycle = -1;
  // floating-point estimate: leg sample powers and clean-update counts per chain
  std::deque<double> fp_pow[kN][gdf::kLegs];
  std::deque<double> fp_i[kN][gdf::kLegs], fp_q[kN][gdf::kLegs];
  std::deque<double> fp_sign;  // sign of each update in the loss sum
  double max_fp_err_loss_chain = 0, max_fp_err_loss_comb = 0;
  uint64_t fp_loss_checked = 0, fp_loss_zero = 0, loss_zero_wrong = 0, offset_removed = 0;
  int64_t fp_clean[kN] = {0, 0, 0, 0};
  int64_t fp_long_clean = 0;
  int64_t restart_at[kN] = {-1, -1, -1, -1};
  int64_t long_restart_at = -1;
  bool prev_en = false;
  gdf::PwrLong held_long{};
  bool init_next = false;  // cmd_init was given, the INIT write follows in this cycle
  uint64_t init_writes = 0, step_writes = 0, held_blocks = 0, stepped_empty = 0;
  uint64_t fp_short_checked = 0, fp_long_checked = 0;

  for (uint64_t cyc = 0; cyc < kCycles; ++cyc) {
    in.ts_now = static_cast<uint32_t>(cyc) & gdf::kTsMask;
    in.clear = false;
    in.hist_req = false;
    int phase16 = static_cast<int>(cyc % 16);

    // CONFIGURATION, WITH A CLEAR AS AT A SWAP
    const bool toggles = !step_mode && !sweep_mode && !phase_mode;
    gdf::PwrConfig old_cfg = in.cfg;
    // the change timing run moves every clear to another offset from the updates and blocks
    const uint64_t clear_shift = strict ? (cyc / 40000 * 7) % 32 : 0;
    if ((toggles && cyc % 40000 == 20008 + clear_shift) || (sweep_mode && cyc % 3000 == 2008)) {
      in.clear = true;
      in.cfg.chain_mask = 1 + rng() % 15;
      in.cfg.bw = rng() % 4;
      in.cfg.primary = rng() % (1u << in.cfg.bw);
      in.cfg.short_win = rng() % 40;
      in.cfg.long_win = rng() % 70;
      if (force_mask) in.cfg.chain_mask = force_mask;
      if (range_mode) {
        in.cfg.short_win = 32;
        in.cfg.bw = 1 + rng() % 3;
        in.cfg.primary = rng() % (1u << in.cfg.bw);
      }
      if (sweep_mode) {
        in.cfg.short_win = static_cast<unsigned>(cyc / 3000);
        in.cfg.long_win = static_cast<unsigned>(cyc / 3000);
      }
      for (int n = 0; n < kN; ++n) in.cfg.cal[n] = static_cast<int>(rng() % 601) - 200;
      new_levels();
      std::printf("clear at cycle %" PRIu64 ": chain mask %x bw %u primary %u short_win %u long_win %u\n", cyc,
                  in.cfg.chain_mask, in.cfg.bw, in.cfg.primary, in.cfg.short_win & 63, in.cfg.long_win & 63);
    }
    if (in.clear) change_cycles.push_back(cyc);
    while (!change_cycles.empty() && change_cycles.front() + 4096 < cyc) change_cycles.pop_front();
    bool cfg_moved = old_cfg.chain_mask != in.cfg.chain_mask || old_cfg.primary != in.cfg.primary ||
                     (old_cfg.short_win & 63) != (in.cfg.short_win & 63) || (old_cfg.long_win & 63) != (in.cfg.long_win & 63);
    for (int n = 0; n < kN; ++n) cfg_moved = cfg_moved || (old_cfg.cal[n] & 0xFFF) != (in.cfg.cal[n] & 0xFFF);
    if (in.clear && cfg_moved) cfg_changes.push_back(cyc);
    while (!cfg_changes.empty() && cfg_changes.front() + 4096 < cyc) cfg_changes.pop_front();
    if (toggles && cyc % 70000 == 35008) in.enable = false;
    if (toggles && cyc % 70000 == 37008) in.enable = true;
    if (toggles && (cyc % 70000 == 35008 || cyc % 70000 == 37008)) change_cycles.push_back(cyc);
    if (step_mode) {
      in.cfg.chain_mask = 0xF;
      in.cfg.short_win = 16;
      in.cfg.long_win = 40;
    }

    // GAIN WRITES: rho and settling change together, mid-period
    for (int n = 0; n < kN; ++n) {
      end_pulse[n] = false;
      if (settle_left[n] > 0 && --settle_left[n] == 0) end_pulse[n] = true;
    }
    bool write = false;
    in.gain_init = false;
    in.gain_write = false;
    if (empty_mode) {
      // one write in about 4,000 cycles, half of them INIT writes announced by cmd_init a cycle
      // ahead, and a stray cmd_init with no write after it now and then
      write = init_next || uni(rng) < 1.0 / 8000;
      if (write) ++(init_next ? init_writes : step_writes);
      init_next = false;
      if (!write && uni(rng) < 1.0 / 8000) {
        in.gain_init = true;
        init_next = true;
      }
      if (!write && !init_next && uni(rng) < 1.0 / 40000) in.gain_init = true;
    } else if (step_mode) {
      write = cyc == 30000;
    } else if (phase_mode) {
      // write k lands k mod 32 cycles after an update, one write every 1,024 cycles
      uint64_t k = cyc / 1024;
      write = cyc > 2048 && cyc % 1024 == (gdf::kMeasLat % 16) + k % 32;
    } else {
      write = (write_phase < 0 || phase16 == write_phase) && uni(rng) < (short_mode ? 1.0 / 1500 : 1.0 / 9600);
    }
    in.gain_write = write;
    if (write) {
      write_cycles.push_back(cyc);
      if (cyc >= trace_from && cyc <= trace_to) std::printf("trace %" PRIu64 ": gain write\n", cyc);
      if (step_mode) step_cycle = static_cast<int64_t>(cyc);
      for (int n = 0; n < kN; ++n) {
        int nr = step_mode ? static_cast<int>(in.rho[n]) - 30 : 20 + static_cast<int>(rng() % 61);
        double g = std::pow(10.0, (nr - 50.0) / 20.0);
        if (phase_mode) nr = (cyc / 1024) % 2 ? 40 + 5 * n : 60 - 5 * n;
        in.rho[n] = static_cast<unsigned>(nr);
        if (phase_mode) {
          gain_lin[n] = std::pow(10.0, (nr - 50.0) / 20.0);
          continue;
        }
        const int64_t settle = empty_mode ? 700 + static_cast<int64_t>(rng() % 500) : short_mode ? 1 + static_cast<int64_t>(rng() % 40) : 64;
        settle_left[n] = settle;
        if (empty_mode) gain_sched[n].clear();  // a write in a settle replaces the gain still to come
        gain_sched[n].push_back({cyc + static_cast<uint64_t>(settle), g});
      }
    }
    for (int n = 0; n < kN; ++n) {
      in.settling[n] = settle_left[n] > 0;
      in.settle_end[n] = end_pulse[n];
      if (end_pulse[n]) last_end[n] = static_cast<int64_t>(cyc);
    }
    if (in.clear) last_clear = static_cast<int64_t>(cyc);

    // ADC SAMPLES (port cycle = ADC time + 2)
    for (int n = 0; n < kN; ++n) {
      in.adc_i[n] = gdf::sat(std::lround(adc_amp[n] * gain_lin[n] * gauss(rng)), 12);
      in.adc_q[n] = gdf::sat(std::lround(adc_amp[n] * gain_lin[n] * gauss(rng)), 12);
    }

    // MEASUREMENT LEGS
    // the channelizer strobes when the centre tap is a multiple of 16, GDF_MEAS_LAT after it
    in.meas_valid = phase16 == gdf::kMeasLat % 16;
    if (in.meas_valid) {
      uint64_t centre = cyc >= static_cast<uint64_t>(gdf::kMeasLat) ? cyc - gdf::kMeasLat : 0;
      for (int n = 0; n < kN; ++n) {
        while (!gain_sched[n].empty() && gain_sched[n].front().first <= centre) {
          gain_lin[n] = gain_sched[n].front().second;
          gain_sched[n].pop_front();
        }
        bool in_settle = false;
        for (auto &g : gain_sched[n])
          if (g.first - 64 <= centre) in_settle = true;
        for (int k = 0; k < gdf::kLegs; ++k) {
          double a = leg_amp[n][k] * gain_lin[n] * (in_settle ? 3.0 : 1.0);
          if (step_mode) {
            // constant envelope, so a window reads the same power wherever it falls
            double ph = 6.283185307 * uni(rng);
            in.meas[n][k].i = gdf::sat(std::lround(a * 1.41421356 * std::cos(ph)), 16);
            in.meas[n][k].q = gdf::sat(std::lround(a * 1.41421356 * std::sin(ph)), 16);
          } else {
            in.meas[n][k].i = gdf::sat(std::lround(a * gauss(rng)), 16);
            in.meas[n][k].q = gdf::sat(std::lround(a * gauss(rng)), 16);
          }
        }
        if (loss_mode) {
          // the legs never reach -32768 (channelizer notes), and the range mode drives it alone
          const unsigned p = in.cfg.primary & 7;
          const double sign = offset_alternate && (updates_driven & 1) ? -1.0 : 1.0;
          const double g = gain_lin[n] * sign;
          in.meas[n][p].i = std::max(-32767, gdf::sat(in.meas[n][p].i + std::lround(offset_i[n] * g), 16));
          in.meas[n][p].q = std::max(-32767, gdf::sat(in.meas[n][p].q + std::lround(offset_q[n] * g), 16));
          if (range_mode) in.meas[n][p] = {-32768, -32768};
        }
      }
      upd_cycles.push_back(cyc);
      ++updates_driven;
    }

    // HISTORY REQUESTS, mid-period
    bool quiet = true;
    for (uint64_t cc : change_cycles)
      if (cc >= cyc && cc - cyc < 80) quiet = false;
    if (cyc == next_req && quiet && !(toggles && (cyc % 40000 >= 19900 && cyc % 40000 <= 20008 + clear_shift)) &&
        !(toggles && (cyc % 70000 >= 34900 && cyc % 70000 <= 37008)) && !(sweep_mode && cyc % 3000 >= 1900 && cyc % 3000 <= 2008)) {
      in.hist_req = true;
      in.hist_bw = rng() % 4;
      in.hist_ts = static_cast<uint32_t>(cyc - (rng() % 5000)) & gdf::kTsMask;
      req_cycles.push_back(cyc);
    }

    drive();
    dut.eval();

    // COMPARE
    if (cyc >= trace_from && cyc <= trace_to) {
      if (in.meas_valid || in.clear || in.hist_req || dut.long_valid || dut.hist_done || dut.short_valid)
        std::printf("trace %" PRIu64 ":%s%s%s%s%s%s en %d\n", cyc, in.meas_valid ? " meas_valid" : "", in.clear ? " clear" : "",
                    in.hist_req ? " hist_req" : "", dut.short_valid ? " short_valid" : "", dut.long_valid ? " long_valid" : "",
                    dut.hist_done ? " hist_done" : "", in.enable);
    }
    if (dut.short_valid && dut.short_full) {
      const int64_t span = 16 * static_cast<int64_t>(std::min(std::max(in.cfg.short_win & 63u, 4u), 32u));
      for (int n = 0; n < kN; ++n)
        if (((in.cfg.chain_mask >> n) & 1) && last_end[n] > last_clear && last_end[n] >= 0 &&
            static_cast<int64_t>(cyc) > last_end[n]) {
          ++fresh_checked;
          if (static_cast<int64_t>(cyc) - last_end[n] < span) {
            if (stale_full < 5)
              std::printf("short_full at cycle %" PRIu64 ", %" PRId64 " cycles after the settle end of chain %d (window %" PRId64 " cycles)\n",
                          cyc, static_cast<int64_t>(cyc) - last_end[n], n, span);
            ++stale_full;
          }
        }
    }
    if (dut.short_valid) {
      if (model.short_out.empty()) {
        ++mism_short;
      } else {
        gdf::PwrShort e = model.short_out.front();
        model.short_out.pop_front();
        uint64_t ucyc = upd_cycles.front();
        int64_t lat = static_cast<int64_t>(cyc - ucyc);
        upd_cycles.pop_front();
        if (short_lat < 0) short_lat = lat;
        lat_const = lat_const && lat == short_lat;
        bool ok = true;
        bool skip = before_change(ucyc, 26);
        skipped += skip;
        for (int n = 0; n < kN; ++n) {
          ok = ok && s12(get_bits(reinterpret_cast<const uint32_t *>(&dut.adc_dbfs), 12 * n, 12)) == e.adc_dbfs[n];
          ok = ok && s12(get_bits(reinterpret_cast<const uint32_t *>(&dut.p20_dbfs), 12 * n, 12)) == e.p20_dbfs[n];
        }
        for (int k = 0; k < gdf::kLegs; ++k) ok = ok && s12(get_bits(dut.sub_dbm.data(), 12 * k, 12)) == e.sub_dbm[k];
        ok = ok && s12(dut.p20_dbm) == e.p20_dbm && s12(dut.p20_old_dbm) == e.p20_old_dbm;
        const bool others_ok = (ok || skip) && dut.short_full == e.short_full && dut.short_fill == e.short_fill;
        ok = ok && s12(dut.loss_dbm) == e.loss_dbm;
        if (skip) ok = true;
        ok = ok && dut.short_full == e.short_full && dut.short_fill == e.short_fill;
        mism_loss_alone += !ok && others_ok;
        full_at_change_short += at_change(cyc) && e.short_full;
        if (!ok && phase_mode && !write_cycles.empty() && write_cycles.back() > ucyc &&
            write_cycles.back() - ucyc < 64 && !((offsets_shown >> (write_cycles.back() - ucyc)) & 1)) {
          offsets_shown |= 1ull << (write_cycles.back() - ucyc);
          unsigned legs = 0;
          for (int k = 0; k < gdf::kLegs; ++k)
            if (s12(get_bits(dut.sub_dbm.data(), 12 * k, 12)) != e.sub_dbm[k]) legs |= 1u << k;
          std::printf("rho written %" PRIu64 " cycles after the update of cycle %" PRIu64 ": sub_dbm legs differing %02x\n",
                      write_cycles.back() - ucyc, ucyc, legs);
        }
        if (!ok) {
          if (mism_short < 8) {
            std::printf("short mismatch at cycle %" PRIu64 " update %" PRIu64 ":\n  dut  adc", cyc, n_short);
            for (int n = 0; n < kN; ++n) std::printf(" %d", s12(get_bits(reinterpret_cast<const uint32_t *>(&dut.adc_dbfs), 12 * n, 12)));
            std::printf(" p20");
            for (int n = 0; n < kN; ++n) std::printf(" %d", s12(get_bits(reinterpret_cast<const uint32_t *>(&dut.p20_dbfs), 12 * n, 12)));
            std::printf(" sub");
            for (int k = 0; k < 8; ++k) std::printf(" %d", s12(get_bits(dut.sub_dbm.data(), 12 * k, 12)));
            std::printf(" p20 %d old %d loss %d full %d fill %x\n  model adc", s12(dut.p20_dbm), s12(dut.p20_old_dbm),
                        s12(dut.loss_dbm), dut.short_full, dut.short_fill);
            for (int n = 0; n < kN; ++n) std::printf(" %d", e.adc_dbfs[n]);
            std::printf(" p20");
            for (int n = 0; n < kN; ++n) std::printf(" %d", e.p20_dbfs[n]);
            std::printf(" sub");
            for (int k = 0; k < 8; ++k) std::printf(" %d", e.sub_dbm[k]);
            std::printf(" p20 %d old %d loss %d full %d fill %x\n", e.p20_dbm, e.p20_old_dbm, e.loss_dbm, e.short_full,
                        e.short_fill);
            std::printf("  model loss dBFS");
            for (int n = 0; n < kN; ++n) std::printf(" %d", e.loss_dbfs[n]);
            std::printf("\n");
          }
          ++mism_short;
        }
      }
      ++n_short;
    }
    if (dut.hist_done) {
      if (model.hist_out.empty()) {
        ++mism_hist;
      } else {
        gdf::PwrHist e = model.hist_out.front();
        model.hist_out.pop_front();
        uint64_t qcyc = req_cycles.front();
        int64_t lat = static_cast<int64_t>(cyc - qcyc);
        req_cycles.pop_front();
        if (hist_lat < 0) hist_lat = lat;
        bool ok = lat == 19 + e.blocks;
        for (int n = 0; n < kN; ++n)
          ok = ok && s12(get_bits(reinterpret_cast<const uint32_t *>(&dut.hist_dbfs), 12 * n, 12)) == e.dbfs[n];
        if (!ok) {
          if (mism_hist < 8) {
            std::printf("hist mismatch at cycle %" PRIu64 " for the request of cycle %" PRIu64 " (due %" PRIu64 "): dut", cyc, qcyc,
                        qcyc + 19 + e.blocks);
            for (int n = 0; n < kN; ++n) std::printf(" %d", s12(get_bits(reinterpret_cast<const uint32_t *>(&dut.hist_dbfs), 12 * n, 12)));
            std::printf(", model");
            for (int n = 0; n < kN; ++n) std::printf(" %d", e.dbfs[n]);
            std::printf("\n");
          }
          ++mism_hist;
        }
      }
      ++n_hist;
    }

    // FLOATING-POINT ESTIMATE
    for (int n = 0; n < kN; ++n)
      if (in.settling[n] || in.settle_end[n] || in.clear) restart_at[n] = static_cast<int64_t>(cyc);
    if (in.clear || (in.enable && !prev_en)) long_restart_at = static_cast<int64_t>(cyc);
    prev_en = in.enable;
    if (in.meas_valid) {
      fp_sign.push_back(in.cfg.bw != 0 && (updates_driven & 1) ? -1.0 : 1.0);
      bool long_ok = static_cast<int64_t>(cyc) - gdf::kMeasLat >= long_restart_at && long_restart_at != static_cast<int64_t>(cyc);
      fp_long_clean = long_ok ? fp_long_clean + 1 : 0;
      for (int n = 0; n < kN; ++n) {
        bool ok = static_cast<int64_t>(cyc) - gdf::kMeasFillLat >= restart_at[n] && restart_at[n] != static_cast<int64_t>(cyc);
        fp_clean[n] = ok ? fp_clean[n] + 1 : 0;
        for (int k = 0; k < gdf::kLegs; ++k) {
          double pi = in.meas[n][k].i, pq = in.meas[n][k].q;
          fp_pow[n][k].push_back(pi * pi + pq * pq);
          if (fp_pow[n][k].size() > 160) fp_pow[n][k].pop_front();
          fp_i[n][k].push_back(pi);
          fp_q[n][k].push_back(pq);
          if (fp_i[n][k].size() > 160) fp_i[n][k].pop_front(), fp_q[n][k].pop_front();
        }
      }
    }
    size_t short_before = model.short_out.size(), long_before = model.long_out.size();
    model.step(in);
    if (model.long_out.size() > long_before) {
      if (cyc >= trace_from && cyc <= trace_to) std::printf("trace %" PRIu64 ": model block\n", cyc);
      blk_cycles.push_back(cyc);
      // The notes do not give the cycle in which a block becomes visible to a request. A request
      // 40 cycles after the block's second sample comes after its long_valid (m + 37) and before
      // the next block's second sample is 13 cycles old, so either reading counts the same blocks.
      if (uni(rng) < 0.3 && (req_cycles.empty() || cyc + req_offset > req_cycles.back() + 64)) next_req = cyc + req_offset;
    }
    unsigned w = std::min(std::max(in.cfg.short_win & 63u, 4u), 32u);
    const unsigned guard = (gdf::kMeasFillLat + 31) / 32 + 2;
    unsigned r2 = 2 * (std::max(in.cfg.long_win & 63u, guard + 2) - guard);
    if (in.meas_valid) {
      // float estimate of this update, checked when the model commits it 24 cycles later
      FloatShort fs{};
      fs.m = cyc;
      double comb = 0;
      int count = 0;
      bool all = true;
      for (int n = 0; n < kN; ++n) {
        if (!((in.cfg.chain_mask >> n) & 1)) continue;
        if (fp_clean[n] < static_cast<int64_t>(w)) {
          all = false;
          continue;
        }
        unsigned p = in.cfg.primary;
        double sum = 0;
        for (unsigned j = 0; j < w; ++j) sum += fp_pow[n][p][fp_pow[n][p].size() - 1 - j];
        ++count;
        if (sum <= 0) continue;  // a zero-power chain still counts in the mean
        fs.chain_ok[n] = true;
        fs.chain[n] = db(sum / w / 1073741824.0);
        comb += std::pow(10.0, (fs.chain[n] - static_cast<double>(in.rho[n]) + in.cfg.cal[n] / 4.0) / 10.0);
      }
      fs.comb_ok = all && count > 0 && comb > 0;
      fs.comb = fs.comb_ok ? db(comb / count) : 0;

      // loss power: the window's power less that of its mean with the update signs
      double loss_comb = 0;
      for (int n = 0; n < kN; ++n) {
        if (!((in.cfg.chain_mask >> n) & 1) || fp_clean[n] < static_cast<int64_t>(w)) continue;
        const unsigned p = in.cfg.primary;
        double sum = 0, yi = 0, yq = 0;
        for (unsigned j = 0; j < w; ++j) {
          const size_t back = fp_pow[n][p].size() - 1 - j;
          const double sign = fp_sign[fp_sign.size() - 1 - j];
          sum += fp_pow[n][p][back];
          yi += sign * fp_i[n][p][back];
          yq += sign * fp_q[n][p][back];
        }
        // integers below 2^53, so exact
        const double x = w * sum - yi * yi - yq * yq;
        fs.loss_ok[n] = true;
        fs.loss_zero[n] = x == 0;
        if (x > 0) {
          fs.loss[n] = db(x / (static_cast<double>(w) * w) / 1073741824.0);
          loss_comb += std::pow(10.0, (fs.loss[n] - static_cast<double>(in.rho[n]) + in.cfg.cal[n] / 4.0) / 10.0);
        }
      }
      fs.loss_comb_ok = all && count > 0;
      fs.loss_comb_zero = loss_comb == 0;
      fs.loss_comb = loss_comb > 0 ? db(loss_comb / count) : 0;
      while (fp_sign.size() > 160) fp_sign.pop_front();
      float_short.push_back(fs);
    }
    while (model.short_out.size() > short_before) {
      const gdf::PwrShort &e = model.short_out[model.short_out.size() - (model.short_out.size() - short_before)];
      ++short_before;
      if (float_short.empty()) break;
      FloatShort fs = float_short.front();
      float_short.pop_front();
      bool rho_moved = false;
      for (uint64_t wc : write_cycles) rho_moved = rho_moved || (wc + 64 >= fs.m && wc <= fs.m + 24);
      // without a settle the window of an update still holds samples taken at the old gain
      if (phase_mode)
        for (uint64_t wc : write_cycles) rho_moved = rho_moved || (wc + 16 * w + gdf::kMeasLat + 64 >= fs.m && wc <= fs.m + 24);
      for (uint64_t cc : change_cycles) rho_moved = rho_moved || (cc >= fs.m && cc <= fs.m + 24);
      for (int n = 0; n < kN; ++n)
        if (fs.chain_ok[n]) max_fp_err_chain = std::max(max_fp_err_chain, std::fabs(fs.chain[n] - e.p20_dbfs[n] / 4.0));
      if (fs.comb_ok && !rho_moved) {
        max_fp_err_comb = std::max(max_fp_err_comb, std::fabs(fs.comb - e.p20_dbm / 4.0));
        ++fp_short_checked;
      }
      for (int n = 0; n < kN; ++n) {
        if (!fs.loss_ok[n]) continue;
        if (fs.loss_zero[n]) {
          ++fp_loss_zero;
          loss_zero_wrong += e.loss_dbfs[n] != -2048;
        } else {
          max_fp_err_loss_chain = std::max(max_fp_err_loss_chain, std::fabs(fs.loss[n] - e.loss_dbfs[n] / 4.0));
          if (fs.chain_ok[n] && fs.chain[n] - fs.loss[n] >= 10.0) ++offset_removed;
        }
      }
      if (fs.loss_comb_ok && !rho_moved) {
        if (fs.loss_comb_zero)
          loss_zero_wrong += e.loss_dbm != -2048;
        else
          max_fp_err_loss_comb = std::max(max_fp_err_loss_comb, std::fabs(fs.loss_comb - e.loss_dbm / 4.0));
        ++fp_loss_checked;
      }
    }
    if (model.long_out.size() > long_before && fp_long_clean >= static_cast<int64_t>(r2)) {
      bool steady = true;
      for (int n = 0; n < kN; ++n) steady = steady && fp_clean[n] >= static_cast<int64_t>(r2) + 20;
      if (phase_mode)
        for (uint64_t wc : write_cycles) steady = steady && wc + 16 * r2 + gdf::kMeasLat + 64 < cyc;
      if (steady) {
        const gdf::PwrLong &e = model.long_out.back();
        double comb = 0;
        int count = 0;
        for (int n = 0; n < kN; ++n) {
          if (!((in.cfg.chain_mask >> n) & 1)) continue;
          double sum = 0;
          for (unsigned j = 0; j < r2; ++j) sum += fp_pow[n][0][fp_pow[n][0].size() - 1 - j];
          if (sum > 0)
            comb += std::pow(10.0, (db(sum / r2 / 1073741824.0) - static_cast<double>(in.rho[n]) + in.cfg.cal[n] / 4.0) / 10.0);
          ++count;
        }
        // every leg sample rounded to zero leaves no float figure, and the model reads -2048
        if (comb > 0) {
          max_fp_err_long = std::max(max_fp_err_long, std::fabs(db(comb / count) - e.ed_dbm[0] / 4.0));
          ++fp_long_checked;
        } else if (e.ed_dbm[0] != -2048) {
          max_fp_err_long = 1e9;
        }
      }
    }
    // LONG WINDOW, compared after the model step so it sees enable in the long_valid cycle
    // a block is due at m + 37, so a missing or extra long_valid costs one mismatch and no realignment
    while (!blk_cycles.empty() && blk_cycles.front() + kLongLat < cyc) {
      if (missing_long < 8)
        std::printf("long_valid missing at cycle %" PRIu64 " for the block of cycle %" PRIu64 "\n", blk_cycles.front() + kLongLat,
                    blk_cycles.front());
      ++missing_long;
      ++mism_long;
      blk_cycles.pop_front();
      model.long_out.pop_front();
    }
    if (dut.long_valid && (blk_cycles.empty() || blk_cycles.front() + kLongLat != cyc)) {
      if (extra_long < 8) std::printf("long_valid at cycle %" PRIu64 " with no block due\n", cyc);
      ++extra_long;
      ++mism_long;
    } else if (dut.long_valid) {
      gdf::PwrLong e = model.long_out.front();
      model.long_out.pop_front();
      // a window emptied by INIT settles after a full one keeps the last outputs and the flag
      if (e.emptied && held_long.long_full) {
        const int64_t block = e.block_cycle;
        e = held_long;
        e.block_cycle = block;
        ++held_blocks;
      } else if (!e.counted && e.stepped && held_long.long_full) {
        ++stepped_empty;
      }
      held_long = e;
      uint64_t bcyc = blk_cycles.front();
      blk_cycles.pop_front();
      bool skip = before_change(bcyc, 36);
      skipped += skip;
      bool ok = true;
      for (int k = 0; k < gdf::kLegs; ++k) ok = ok && s12(get_bits(dut.ed_dbm.data(), 12 * k, 12)) == e.ed_dbm[k];
      ok = ok && s12(dut.s40_dbm) == e.s40_dbm && s12(dut.s80_dbm) == e.s80_dbm;
      if (skip) ok = true;
      ok = ok && dut.long_full == e.long_full;
      full_at_change_long += at_change(cyc) && e.long_full;
      if (!ok) {
        if (mism_long < 8) {
          std::printf("long mismatch at cycle %" PRIu64 " block %" PRIu64 ": dut ed", cyc, n_long);
          for (int k = 0; k < 8; ++k) std::printf(" %d", s12(get_bits(dut.ed_dbm.data(), 12 * k, 12)));
          std::printf(" s40 %d s80 %d full %d, model ed", s12(dut.s40_dbm), s12(dut.s80_dbm), dut.long_full);
          for (int k = 0; k < 8; ++k) std::printf(" %d", e.ed_dbm[k]);
          std::printf(" s40 %d s80 %d full %d\n", e.s40_dbm, e.s80_dbm, e.long_full);
        }
        ++mism_long;
      }
      if (step_mode && e.long_full) {
        model_ed_min = std::min(model_ed_min, e.ed_dbm[0] / 4.0);
        model_ed_max = std::max(model_ed_max, e.ed_dbm[0] / 4.0);
      }
      if (step_mode && dut.long_full) {
        double ed = s12(get_bits(dut.ed_dbm.data(), 0, 12)) / 4.0;
        ed_min = std::min(ed_min, ed);
        ed_max = std::max(ed_max, ed);
      }
      ++n_long;
    }
    if (!in.enable || in.clear || long_restart_at == static_cast<int64_t>(cyc)) held_long.long_full = false;
    dut.clk = 1;
    dut.eval();
    dut.clk = 0;
    dut.eval();
    // the clamped short window that gdf_evt takes
    if (dut.short_win != w) ++mism_win;
    (void)long_lat;
  }

  std::printf("short updates compared %" PRIu64 ", mismatches %" PRIu64 " (target 0), latency %" PRId64 " cycles%s\n",
              n_short, mism_short, short_lat, lat_const ? "" : " (not constant)");
  std::printf("results before a configuration change with dB values not compared, flags compared: %" PRIu64 "\n", skipped);
  std::printf("results with their valid pulse in a configuration-change clear and the flag high: short %" PRIu64
              ", long %" PRIu64 "\n", full_at_change_short, full_at_change_long);
  std::printf("long blocks compared %" PRIu64 ", mismatches %" PRIu64 " (target 0), of which long_valid missing %" PRIu64
              ", long_valid with no block due %" PRIu64 "\n", n_long, mism_long, missing_long, extra_long);
  std::printf("history requests compared %" PRIu64 ", mismatches %" PRIu64 " (target 0), latency %" PRId64 " cycles\n",
              n_hist, mism_hist, hist_lat);
  std::printf("cycles with short_win other than SHORT_WIN clamped to [4, 32]: %" PRIu64 " (target 0)\n", mism_win);
  std::printf("float estimate, p20 dBFS per chain: max error %.3f dB over %" PRIu64 " updates (target <= 0.25)\n",
              max_fp_err_chain, fp_short_checked);
  std::printf("float estimate, combined p20 dBm: max error %.3f dB (target <= 0.50)\n", max_fp_err_comb);
  std::printf("float estimate, combined long-window ED of leg 0: max error %.3f dB over %" PRIu64 " blocks (target <= 0.50)\n",
              max_fp_err_long, fp_long_checked);
  std::printf("float estimate, loss dBFS per chain: max error %.3f dB (target <= 0.25)\n", max_fp_err_loss_chain);
  std::printf("float estimate, combined loss dBm: max error %.3f dB over %" PRIu64 " updates (target <= 0.50)\n",
              max_fp_err_loss_comb, fp_loss_checked);
  std::printf("full windows with a loss sum of 0: %" PRIu64 ", read other than -2048: %" PRIu64 " (target 0)\n", fp_loss_zero,
              loss_zero_wrong);
  bool fp_ok = max_fp_err_chain <= 0.25 && max_fp_err_comb <= 0.5 && max_fp_err_long <= 0.5 && fp_short_checked > 100 &&
               fp_long_checked > 10 && max_fp_err_loss_chain <= 0.25 && max_fp_err_loss_comb <= 0.5 && fp_loss_checked > 100 &&
               loss_zero_wrong == 0;
  if (loss_mode && !range_mode) {
    std::printf("chain windows whose loss power reads at least 10 dB under p20: %" PRIu64 " (target >= 1000), with a loss sum of 0: %" PRIu64
                " (target >= 100)\n", offset_removed, fp_loss_zero);
    fp_ok = fp_ok && offset_removed >= 1000 && fp_loss_zero >= 100;
  }
  bool pass = fp_ok && mism_win == 0 && n_short > 100 && n_long > 50 && n_hist > 10 && model.short_out.size() <= 4 && lat_const;
  if (empty_mode) {
    std::printf("gain writes: %" PRIu64 " INIT, %" PRIu64 " acquisition steps; emptied windows held %" PRIu64
                " blocks, full windows emptied with a step inside %" PRIu64 " (targets >= 20 and >= 3)\n",
                init_writes, step_writes, held_blocks, stepped_empty);
    pass = pass && held_blocks >= 20 && stepped_empty >= 3;
  }
  if (short_mode) {
    std::printf("full short windows after a settle end: %" PRIu64 " checked, %" PRIu64 " within one window of it (target 0)\n",
                fresh_checked, stale_full);
    pass = pass && stale_full == 0 && fresh_checked > 100;
  }
  if (step_mode) {
    double swing = ed_max - ed_min;
    std::printf("ED of subchannel 0 across a 30 dB coarse step at cycle %" PRId64 ": %.2f to %.2f dBm, swing %.2f dB (target <= 1.00)\n",
                step_cycle, ed_min, ed_max, swing);
    std::printf("reference model over the same samples: %.2f to %.2f dBm, swing %.2f dB\n", model_ed_min, model_ed_max,
                model_ed_max - model_ed_min);
    pass = pass && swing <= 1.0 && ed_max >= ed_min;
  }
  // pass holds the figures alone up to here
  const bool loss_alone = pass && mism_long == 0 && mism_hist == 0 && mism_short != 0 && mism_short == mism_loss_alone;
  pass = pass && mism_short == 0 && mism_long == 0 && mism_hist == 0;
  if (pass)
    std::printf("PASS %s\n", test.c_str());
  else if (loss_alone)
    std::printf("FAIL %s: %" PRIu64 " short updates differ on loss_dbm alone, every other output and figure as expected\n",
                test.c_str(), mism_short);
  else
    std::printf("FAIL %s: %" PRIu64 " short, %" PRIu64 " long, %" PRIu64 " history mismatches or a figure off target\n",
                test.c_str(), mism_short, mism_long, mism_hist);
  return pass ? 0 : 1;
}
