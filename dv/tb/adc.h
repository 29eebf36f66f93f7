#pragma once
#include <cmath>
#include <complex>
#include <cstdint>

// 12-bit quantizer with clipping, DC offset and valid control per chain.
class Adc {
 public:
  double dc_i[4] = {}, dc_q[4] = {};
  double drop_probability = 0.0;  // chance per cycle of adc_valid low
  uint64_t clips[4] = {};
  uint64_t invalid[4] = {};

  static int quantize(double x) {
    double r = std::floor(x + 0.5);
    if (r > 2047) return 2047;
    if (r < -2048) return -2048;
    return (int)r;
  }

  void convert(int chain, std::complex<double> x, int &i, int &q) {
    i = quantize(x.real() + dc_i[chain]);
    q = quantize(x.imag() + dc_q[chain]);
  }

  static bool is_clip(int i, int q) { return i == 2047 || i == -2048 || q == 2047 || q == -2048; }
};
