#pragma once
#include <cmath>
#include <complex>
#include <cstdint>
#include <random>

// Per-chain analog gain with settling. The antenna-to-ADC scale makes the
// block's dBm conversion exact: an antenna signal of P dBm at gain rho reads
// P + rho - CAL + 6.02 dBFS at the ADC, because a 20 MHz leg carries 8x the
// ADC amplitude on a 16-bit scale (-6.02 dB against the 12-bit ADC scale).
class Rfic {
 public:
  enum Settle { STEP_AT_END, LINEAR_RAMP };

  static constexpr double LEG_TO_ADC_DB = 6.0206;

  int lna_gain_db[4] = {0, 15, 30, 45};
  double cal_db[4] = {26, 26, 26, 26};
  int settle_cycles = 64;
  Settle mode = LINEAR_RAMP;
  double nf_db = 6.0;

  // DC OFFSET at the ADC, LSB per rail
  double dc_max_lsb = 10.0;       // a new offset uniform in +-dc_max_lsb at every gain write
  double dc_overshoot = 1.0;      // transient peak over the step, as a fraction of the step
  double dc_rms_lsb[4][2] = {};   // Gaussian in place of uniform on a chain with either rms set
  bool dc_whole_lsb = false;      // every drawn offset rounded to whole LSB
  void seed_dc(uint64_t seed) { dc_rng_.seed(seed); }

  void reset() {
    for (int c = 0; c < 4; c++) {
      index_[c] = 0;
      lna_[c] = 0;
      from_[c] = to_[c] = rho_of(0, 0);
      begin_[c] = end_[c] = 0;
      strobes_[c] = 0;
      dc_from_[c] = dc_to_[c] = draw_dc(c);
    }
  }

  double rho_of(int index, int lna) const { return index + lna_gain_db[lna & 3]; }

  // Strobe sampled in cycle `now`: the new gain is complete from now + settle + 1.
  void strobe(int chain, int index, int lna, int64_t now) {
    from_[chain] = rho_db(chain, now);
    index_[chain] = index;
    lna_[chain] = lna;
    to_[chain] = rho_of(index, lna);
    begin_[chain] = now + 1;
    end_[chain] = now + settle_cycles + 1;
    strobes_[chain]++;
    dc_from_[chain] = dc_to_[chain];
    dc_to_[chain] = draw_dc(chain);
  }

  // The offset ramps to its new value over the settle count with a half-sine
  // bump on top, so a DC loop that is not frozen while settling learns a wrong value.
  std::complex<double> dc(int chain, int64_t now) const {
    if (now >= end_[chain] || now < begin_[chain]) return now >= end_[chain] ? dc_to_[chain] : dc_from_[chain];
    double frac = (double)(now - begin_[chain] + 1) / (double)(end_[chain] - begin_[chain] + 1);
    std::complex<double> step = dc_to_[chain] - dc_from_[chain];
    return dc_from_[chain] + step * (frac + dc_overshoot * std::sin(3.14159265358979 * frac));
  }

  double rho_db(int chain, int64_t now) const {
    if (now >= end_[chain]) return to_[chain];
    if (now < begin_[chain]) return from_[chain];
    if (mode == STEP_AT_END) return from_[chain];
    double frac = (double)(now - begin_[chain] + 1) / (double)(end_[chain] - begin_[chain] + 1);
    return from_[chain] + (to_[chain] - from_[chain]) * frac;
  }

  // rho once settled, the value the block should assume
  double target_rho(int chain) const { return to_[chain]; }
  bool settling(int chain, int64_t now) const { return now < end_[chain]; }
  int index(int chain) const { return index_[chain]; }
  int lna(int chain) const { return lna_[chain]; }
  uint64_t strobes(int chain) const { return strobes_[chain]; }

  // ADC LSB per sqrt(mW) at the antenna
  double scale(int chain, int64_t now) const {
    return 2048.0 * std::pow(10.0, (rho_db(chain, now) - cal_db[chain] + LEG_TO_ADC_DB) / 20.0);
  }

  // thermal noise over the full 320 MHz, mW
  double noise_mw() const { return std::pow(10.0, (-174.0 + nf_db + 10.0 * std::log10(320e6)) / 10.0); }

 private:
  int index_[4] = {}, lna_[4] = {};
  double from_[4] = {}, to_[4] = {};
  int64_t begin_[4] = {}, end_[4] = {};
  uint64_t strobes_[4] = {};
  std::complex<double> dc_from_[4] = {}, dc_to_[4] = {};
  std::mt19937_64 dc_rng_{0x5eed};

  std::complex<double> draw_dc(int chain) {
    double rail[2];
    if (dc_rms_lsb[chain][0] > 0.0 || dc_rms_lsb[chain][1] > 0.0) {
      for (int r = 0; r < 2; r++)
        rail[r] = dc_rms_lsb[chain][r] > 0.0 ? std::normal_distribution<double>(0.0, dc_rms_lsb[chain][r])(dc_rng_) : 0.0;
    } else {
      if (dc_max_lsb <= 0.0) return 0.0;
      std::uniform_real_distribution<double> uniform(-dc_max_lsb, dc_max_lsb);
      rail[0] = uniform(dc_rng_);
      rail[1] = uniform(dc_rng_);
    }
    if (dc_whole_lsb)
      for (double &value : rail) value = std::nearbyint(value);
    return {rail[0], rail[1]};
  }
};
