#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "Vgdf_adc.h"
#include "gdf_model.h"
#include "verilated.h"

namespace {

struct Stim {
  bool valid = true;
  int i = 0, q = 0;
  bool freeze = false, clear = false, restore = false;
  bool settling = false, settle_end = false;
  bool gain_hold = false;
  gdf::AdcConfig cfg;
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 0x6164630001ull;
  std::string name = "adc-bitexact";
  for (int a = 1; a < argc; ++a) {
    const std::string arg = argv[a];
    if (arg.rfind("+name=", 0) == 0) name = arg.substr(6);
    else std::sscanf(argv[a], "+seed=%" SCNu64, &seed);
  }
  std::printf("seed %" PRIu64 "\n", seed);
  std::mt19937_64 rng(seed);
  std::mt19937_64 length_rng(seed ^ 0x5A5Aull);
  std::mt19937_64 hold_rng(seed ^ 0x7175ull);
  std::normal_distribution<double> noise(0.0, 1.0);
  std::uniform_real_distribution<double> uni(0.0, 1.0);

  Vgdf_adc dut;
  gdf::AdcModel model;
  dut.clk = 0;
  dut.rst_n = 0;
  dut.enable = 1;
  dut.clear = 0;
  dut.cfg_dc_en = 1;
  dut.cfg_dc_acq = 1;
  dut.cfg_dc_acq_len = 8;
  dut.cfg_dc_shift = 10;
  dut.cfg_clip_win = 32;
  dut.adc_valid = 1;
  dut.adc_i = dut.adc_q = 0;
  dut.dc_freeze = 0;
  dut.gain_hold = 0;
  dut.eval();
  for (int k = 0; k < 4; ++k) {
    dut.clk = 1;
    dut.eval();
    dut.clk = 0;
    dut.eval();
  }
  dut.rst_n = 1;
  dut.eval();

  const int64_t kCycles = 400000;
  int64_t mismatches = 0, invalid_seen = 0, invalid_pulses = 0, clips_driven = 0, clip_pulses = 0, restores = 0;
  int64_t loads = 0;
  int settle_left = 0;
  bool prev_freeze = false;
  Stim s;
  int dc_i = 300, dc_q = -150;
  double amp = 40.0;
  int phase_len = 0, phase = 0;
  bool hold_phase = false;
  // held stretches of 64 samples within 32 LSB of their first, which the loop must not learn from
  int64_t still_runs = 0;
  int still_len = 0, still_first_i = 0, still_first_q = 0;
  double invalid_rate = 0.0, clip_rate = 0.0, freeze_rate = 0.0;
  // settling figure: residual DC after 8 time constants with a fixed offset
  double settle_sum_i = 0, settle_sum_q = 0;
  int settle_n = 0;
  int64_t settle_from = -1, settle_to = -1;

  for (int64_t cyc = 0; cyc < kCycles; ++cyc) {
    // PHASES
    if (phase_len == 0) {
      phase = static_cast<int>(rng() % 7);
      phase_len = 2000 + static_cast<int>(rng() % 20000);
      s.cfg.dc_shift = static_cast<unsigned>(rng() % 16);
      invalid_rate = (phase == 1) ? 0.05 : 0.0;
      clip_rate = (phase == 2) ? 0.03 : 0.0;
      freeze_rate = (phase == 3) ? 0.002 : 0.0;
      amp = (phase == 4) ? 1500.0 : 40.0 + 200.0 * uni(rng);
      if (phase == 5) {
        dc_i = static_cast<int>(rng() % 1601) - 800;
        dc_q = static_cast<int>(rng() % 1601) - 800;
      }
      s.cfg.dc_en = !(phase == 6 && (rng() & 1));
      s.cfg.dc_acq = (rng() % 4) != 0;
      s.clear = true;
      s.cfg.clip_win = static_cast<unsigned>(rng() % 256);
      // own generator, so the other draws stay as they were
      s.cfg.acq_log2 = (length_rng() % 2) ? 8u : static_cast<unsigned>(length_rng() % 16);
      if (cyc == 0) {
        // fixed phase for the settling figure
        phase = -1;
        s.cfg.dc_shift = 8;
        s.cfg.acq_log2 = 8;
        s.cfg.dc_en = true;
        phase_len = 8000;
        invalid_rate = clip_rate = freeze_rate = 0.0;
        amp = 20.0;
        dc_i = 300;
        dc_q = -150;
        settle_from = 8 * 256 + 200;
        settle_to = 8000;
      }
      // phases under a held gain, most with a small input that stays near one value for long
      // stretches. Their own generator leaves the other draws as they were.
      hold_phase = phase != -1 && hold_rng() % 3 == 0;
      if (hold_phase) amp = 0.5 + static_cast<double>(hold_rng() % 40) / 10.0;
      if (hold_phase && hold_rng() % 3 == 0) amp = 6.0 + static_cast<double>(hold_rng() % 80) / 10.0;
      s.gain_hold = hold_phase;
    } else {
      s.clear = (rng() % 5000) == 0;
    }
    // offset steps while freezes and restores come, so the saved estimates differ
    if ((phase == 0 || phase == 3) && cyc % 1500 == 0) {
      dc_i = static_cast<int>(rng() % 1601) - 800;
      dc_q = static_cast<int>(rng() % 1601) - 800;
    }
    // a settle at every offset step and now and then without one, its end starting an acquisition
    s.settle_end = false;
    if (settle_left > 0) {
      s.settling = true;
      if (--settle_left == 0) s.settling = false, s.settle_end = true;
    } else {
      s.settling = false;
      if (phase != -1 && (cyc % 1500 == 0 || (rng() % 3000) == 0)) settle_left = 1 + static_cast<int>(rng() % 100);
    }
    --phase_len;
    if (hold_phase && hold_rng() % 4000 == 0) s.gain_hold = !s.gain_hold;
    if (freeze_rate > 0 && uni(rng) < freeze_rate) s.freeze = !s.freeze;
    if (freeze_rate == 0) s.freeze = (phase == 0) && ((cyc / 3000) % 4 == 3);
    // a restore at every rising freeze, as the state machine gives one
    s.restore = s.freeze && !prev_freeze;
    prev_freeze = s.freeze;
    restores += s.restore;
    s.valid = !(uni(rng) < invalid_rate);
    int xi = static_cast<int>(std::lround(dc_i + amp * noise(rng)));
    int xq = static_cast<int>(std::lround(dc_q + amp * noise(rng)));
    if (uni(rng) < clip_rate) xi = (rng() & 1) ? 2047 : -2048;
    if (uni(rng) < clip_rate) xq = (rng() & 1) ? 2047 : -2048;
    xi = gdf::sat(xi, 12);
    xq = gdf::sat(xq, 12);
    s.i = xi;
    s.q = xq;
    if (s.valid) clips_driven += (xi == 2047 || xi == -2048 || xq == 2047 || xq == -2048);
    if (!s.valid) ++invalid_seen;
    const bool clipped = xi == 2047 || xi == -2048 || xq == 2047 || xq == -2048;
    if (s.gain_hold && s.cfg.dc_en && s.cfg.dc_acq && s.valid && !clipped && !s.freeze && !s.settling && !s.settle_end) {
      if (still_len == 0 || std::abs(xi - still_first_i) > 32 || std::abs(xq - still_first_q) > 32) {
        still_len = 1;
        still_first_i = xi;
        still_first_q = xq;
      } else if (++still_len == 64) {
        ++still_runs;
        still_len = 0;
      }
    } else {
      still_len = 0;
    }

    // DRIVE
    dut.cfg_dc_en = s.cfg.dc_en;
    dut.cfg_dc_acq = s.cfg.dc_acq;
    dut.cfg_dc_acq_len = s.cfg.acq_log2 & 0xF;
    dut.cfg_dc_shift = s.cfg.dc_shift;
    dut.cfg_clip_win = s.cfg.clip_win;
    dut.clear = s.clear;
    dut.adc_valid = s.valid;
    dut.adc_i = static_cast<uint32_t>(xi) & 0xFFF;
    dut.adc_q = static_cast<uint32_t>(xq) & 0xFFF;
    dut.dc_freeze = s.freeze;
    dut.dc_restore = s.restore;
    dut.settling = s.settling;
    dut.settle_end = s.settle_end;
    dut.gain_hold = s.gain_hold;
    dut.enable = (rng() % 8) != 0;
    dut.eval();

    // COMPARE
    const gdf::AdcOut &e = model.out();
    int ci = gdf::sign_extend(dut.cond_i, 12), cq = gdf::sign_extend(dut.cond_q, 12);
    bool ok = ci == e.cond_i && cq == e.cond_q && dut.clip == e.clip && dut.clip_count == e.clip_count &&
              dut.clip_inc == e.clip_inc && dut.invalid_inc == e.invalid_inc && dut.dc_load == e.dc_load;
    loads += dut.dc_load;
    if (!ok) {
      if (mismatches < 10)
        std::printf("mismatch cycle %" PRId64 ": dut cond %d,%d clip %d count %d inc %d inv %d, model %d,%d %d %u %d %d\n",
                    cyc, ci, cq, dut.clip, dut.clip_count, dut.clip_inc, dut.invalid_inc, e.cond_i, e.cond_q,
                    e.clip, e.clip_count, e.clip_inc, e.invalid_inc);
      ++mismatches;
    }
    invalid_pulses += dut.invalid_inc;
    clip_pulses += dut.clip_inc;
    if (cyc >= settle_from && cyc < settle_to) {
      settle_sum_i += ci;
      settle_sum_q += cq;
      ++settle_n;
    }

    model.step(s.cfg, s.clear, s.valid, xi, xq, s.freeze, s.restore, s.settling, s.settle_end, s.gain_hold);
    dut.clk = 1;
    dut.eval();
    dut.clk = 0;
    dut.eval();
  }
  // the last two samples are still in the pipeline
  double resid_i = settle_sum_i / settle_n, resid_q = settle_sum_q / settle_n;
  std::printf("cycles %" PRId64 ", output mismatches %" PRId64 " (target 0)\n", kCycles, mismatches);
  std::printf("invalid cycles driven %" PRId64 ", invalid_inc pulses %" PRId64 " (target equal, less at most 2 in flight)\n",
              invalid_seen, invalid_pulses);
  std::printf("clipped samples driven %" PRId64 ", clip_inc pulses %" PRId64 " (target equal, less at most 2 in flight)\n",
              clips_driven, clip_pulses);
  std::printf("DC loop k=8, offset (300,-150): residual mean after 8 time constants %.2f, %.2f LSB (target |x| <= 1)\n",
              resid_i, resid_q);
  std::printf("DC estimate restores %" PRId64 " (target at least 10)\n", restores);
  std::printf("DC loads after a settle %" PRId64 " (target at least 20)\n", loads);
  std::printf("samples held by the gain hold %" PRIu64 " (target at least 10000)\n", model.held_samples());
  std::printf("held stretches of 64 samples within 32 LSB of their first %" PRId64 " (target at least 20)\n", still_runs);
  bool pass = mismatches == 0 && restores >= 10 && loads >= 20 && model.held_samples() >= 10000 && still_runs >= 20 &&
              invalid_seen - invalid_pulses >= 0 && invalid_seen - invalid_pulses <= 2 &&
              clips_driven - clip_pulses >= 0 && clips_driven - clip_pulses <= 2 && std::fabs(resid_i) <= 1.0 &&
              std::fabs(resid_q) <= 1.0;
  if (pass)
    std::printf("PASS %s\n", name.c_str());
  else
    std::printf("FAIL %s: %" PRId64 " mismatches or a count or DC figure off target\n", name.c_str(), mismatches);
  return pass ? 0 : 1;
}
