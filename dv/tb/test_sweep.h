#pragma once
#include <string>
#include <vector>

#include "env.h"

struct CcaLimits {
  double ed = -62, hysteresis = 3, s20 = -62, s40 = -59, s80 = -56, window_us = 4;
};

struct CcaWord {
  int primary = 0, bitmap = 0, sec20 = 0, sec40 = 0, sec80 = 0;
  bool operator==(const CcaWord &other) const {
    return primary == other.primary && bitmap == other.bitmap && sec20 == other.sec20 && sec40 == other.sec40 &&
           sec80 == other.sec80;
  }
};

// SHARED BY THE SWEEP, CCA AND RANDOM TESTS
CcaLimits cca_limits();
double power_sum_dbm(const std::vector<double> &dbm, int first, int count);
bool expected_cca(const OperatingChannel &op, const std::vector<double> &sub_dbm, const CcaLimits &limits,
                  double margin, CcaWord &word);
CcaWord cca_at(const Env &env, int64_t cycle);
std::string cca_text(const CcaWord &word);
bool expect_cca(Env &env, int64_t from, int64_t to, const CcaWord &want, const char *what);
