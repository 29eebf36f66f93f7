#pragma once
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

// Error log shared by every monitor: the first errors are printed, all are counted.
class Checker {
 public:
  void error(const char *format, ...) __attribute__((format(printf, 2, 3))) {
    char buffer[1024];
    va_list args;
    va_start(args, format);
    vsnprintf(buffer, sizeof buffer, format, args);
    va_end(args);
    if (count_ < 25) std::printf("ERROR %s\n", buffer);
    if (count_ == 0) first_ = buffer;
    count_++;
  }
  void expect(bool condition, const char *what) {
    if (!condition) error("%s", what);
  }
  uint64_t count() const { return count_; }
  const std::string &first() const { return first_; }

 private:
  uint64_t count_ = 0;
  std::string first_;
};

inline void note(const char *format, ...) __attribute__((format(printf, 1, 2)));
inline void note(const char *format, ...) {
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
  std::fflush(stdout);
}

// A measured figure against the requirement's target.
inline bool figure(const char *name, double value, const char *op, double target, const char *unit) {
  bool ok;
  std::string o(op);
  if (o == "<=") ok = value <= target;
  else if (o == ">=") ok = value >= target;
  else if (o == "==") ok = value == target;
  else ok = false;
  std::printf("FIGURE %-36s %12.4f %s  target %s %.4f  %s\n", name, value, unit, op, target,
              ok ? "met" : "MISSED");
  std::fflush(stdout);
  return ok;
}

struct Stats {
  std::vector<double> values;
  void add(double v) { values.push_back(v); }
  size_t size() const { return values.size(); }
  double mean() const;
  double max() const;
  double min() const;
  double quantile(double q) const;
  double fraction_at_most(double limit) const;
};
