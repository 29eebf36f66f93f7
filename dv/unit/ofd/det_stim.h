// Baseband stimulus for the detector testbenches, 20 Msps complex samples per chain.
#pragma once

#include <cmath>
#include <complex>
#include <cstdint>
#include <random>
#include <vector>

namespace det {

using cplx = std::complex<double>;
using wave = std::vector<cplx>;

constexpr double kPi = 3.14159265358979323846;
constexpr double kFs = 20e6;

// Legacy short training field from its frequency-domain definition, 64-point IDFT, 160 samples.
inline wave legacy_stf() {
  const int idx[12] = {-24, -20, -16, -12, -8, -4, 4, 8, 12, 16, 20, 24};
  const int sgn[12] = {1, -1, 1, -1, -1, 1, -1, -1, 1, 1, 1, 1};
  wave sym(64);
  for (int n = 0; n < 64; ++n) {
    cplx acc = 0;
    for (int k = 0; k < 12; ++k) {
      cplx s = std::sqrt(13.0 / 6.0) * cplx(sgn[k], sgn[k]);
      acc += s * std::exp(cplx(0, 2 * kPi * idx[k] * n / 64.0));
    }
    sym[n] = acc / std::sqrt(52.0);  // unit mean power
  }
  wave out(160);
  for (int n = 0; n < 160; ++n) out[n] = sym[n % 64];
  return out;
}

// Random OFDM symbols, QPSK on the 52 used tones, 16-sample cyclic prefix.
inline wave ofdm_symbols(int count, std::mt19937_64& rng) {
  std::uniform_int_distribution<int> bit(0, 1);
  wave out;
  for (int s = 0; s < count; ++s) {
    cplx tone[64];
    for (int k = 0; k < 64; ++k) tone[k] = 0;
    for (int k = -26; k <= 26; ++k) {
      if (k == 0) continue;
      tone[(k + 64) % 64] = cplx(bit(rng) ? 1 : -1, bit(rng) ? 1 : -1) / std::sqrt(2.0);
    }
    wave sym(64);
    for (int n = 0; n < 64; ++n) {
      cplx acc = 0;
      for (int k = 0; k < 64; ++k) acc += tone[k] * std::exp(cplx(0, 2 * kPi * k * n / 64.0));
      sym[n] = acc / std::sqrt(52.0);
    }
    for (int n = 48; n < 64; ++n) out.push_back(sym[n]);
    for (int n = 0; n < 64; ++n) out.push_back(sym[n]);
  }
  return out;
}

// 1 Mbps DBPSK spread by Barker-11 at 11 Mchip/s, sampled at 20 Msps, unit power.
inline wave dsss_dbpsk(int symbols, std::mt19937_64& rng, double chip_offset = 0.0) {
  const int barker[11] = {1, -1, 1, 1, -1, 1, 1, 1, -1, -1, -1};
  std::uniform_int_distribution<int> bit(0, 1);
  std::vector<int> data(symbols + 1);
  int phase = 1;
  for (int s = 0; s <= symbols; ++s) {
    if (bit(rng)) phase = -phase;
    data[s] = phase;
  }
  wave out;
  int total = symbols * 20;
  for (int n = 0; n < total; ++n) {
    double chip_time = n * 11.0 / 20.0 + chip_offset;
    int chip = static_cast<int>(std::floor(chip_time));
    int sym = chip / 11;
    out.push_back(cplx(data[sym] * barker[chip % 11], 0));
  }
  return out;
}

inline void add_noise(wave& w, double sigma, std::mt19937_64& rng) {
  std::normal_distribution<double> g(0.0, sigma / std::sqrt(2.0));
  for (auto& x : w) x += cplx(g(rng), g(rng));
}

inline void rotate(wave& w, double cfo_hz, double phase0) {
  for (size_t n = 0; n < w.size(); ++n) w[n] *= std::exp(cplx(0, phase0 + 2 * kPi * cfo_hz * n / kFs));
}

inline int16_t sat16(double v) {
  long r = std::lround(v);
  if (r > 32767) r = 32767;
  if (r < -32768) r = -32768;
  return static_cast<int16_t>(r);
}

// Per-chain channel: gain within 6 dB of the base, own phase and noise, shared CFO.
template <int kChains>
struct Scene {
  std::mt19937_64 rng;
  double cfo_max;
  double amp[kChains];
  double phase[kChains];
  double cfo;
  Scene(uint64_t seed, double cfo_max_hz) : rng(seed), cfo_max(cfo_max_hz) {}
  void draw(double base) {
    std::uniform_real_distribution<double> u(0, 1);
    for (int c = 0; c < kChains; ++c) {
      amp[c] = base * std::pow(10.0, (u(rng) * 12.0 - 6.0) / 20.0);
      phase[c] = u(rng) * 2 * kPi;
    }
    cfo = (u(rng) * 2 - 1) * cfo_max;
  }
};

// Chain waveforms: noise lead, signal, noise tail, at snr_db per chain.
template <int kChains>
void build(Scene<kChains>& s, const wave& sig, int lead, int tail, double snr_db, wave out[kChains]) {
  for (int c = 0; c < kChains; ++c) {
    wave w(lead, cplx(0, 0));
    for (auto v : sig) w.push_back(v);
    for (int i = 0; i < tail; ++i) w.push_back(0);
    rotate(w, s.cfo, s.phase[c]);
    for (auto& v : w) v *= s.amp[c];
    add_noise(w, s.amp[c] * std::pow(10.0, -snr_db / 20.0), s.rng);
    out[c] = w;
  }
}

}  // namespace det
