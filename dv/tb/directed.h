#pragma once
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "env.h"

// SHARED DIRECTED HELPERS, defined in test_directed.cpp
namespace directed {
uint32_t directed_mode(int bw, int band, int primary, uint32_t extra = 0, int mask = 0xF);
int64_t beat_at_or_after(const Env &env, int64_t t, int spacing);
void expect_closed(Env &env, const std::vector<size_t> &index, bool abort, int64_t t1, const char *what);
std::vector<size_t> reception_marks(Env &env);
void bring_up_running(Env &env, const std::function<void()> &writes);
double db_field(const std::string &name, const std::string &field, uint32_t word);
// states polled from `from` to `to`, as cycles after `from`
std::string state_story(const Env &env, int64_t from, int64_t to);

inline int reset_field(const std::string &name, const std::string &field) {
  return (int)field_value(name, field, reg(name).reset_value());
}
}  // namespace directed
