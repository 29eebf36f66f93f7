#pragma once
#include <cstdint>
#include <string>
#include <vector>

enum class Access { RO, RW, W1, W1C };

struct Field {
  std::string name;
  int lsb;
  int width;
  Access access;
  uint32_t reset;
  uint32_t mask() const { return width == 32 ? 0xffffffffu : (((1u << width) - 1) << lsb); }
};

struct Register {
  std::string name;
  uint32_t addr;
  bool shadowed;  // program copy at addr, active copy at addr + 0x200
  bool live;      // status read from the hardware, value depends on the running state
  std::vector<Field> fields;
  uint32_t reset_value() const;
  uint32_t mask(Access access) const;
  uint32_t readable_mask() const;
  const Field *field(const std::string &name) const;
};

const std::vector<Register> &register_map();
const Register &reg(const std::string &name);
bool reg_mapped(uint32_t addr);
uint32_t field_value(const std::string &reg_name, const std::string &field, uint32_t word);
uint32_t field_insert(const std::string &reg_name, const std::string &field, uint32_t word,
                      uint32_t value);

// COUNTER INDEX
enum Counter {
  CNT_SAT = 0,
  CNT_DETECT = 1,
  CNT_RISE = 2,
  CNT_LOSS = 3,
  CNT_LEGACY = 4,
  CNT_HT = 5,
  CNT_VHT = 6,
  CNT_HE = 7,
  CNT_DSSS = 8,
  CNT_DSSS_5G = 9,
  CNT_WATCHDOG = 10,
  CNT_SIG_FAIL = 11,
  CNT_TIMEOUT = 12,
  CNT_OBSS = 13,
  CNT_STALE = 14,
  CNT_LATE_RELOCK = 15,
  CNT_SAT_STEP3 = 16,
  CNT_RX_START = 17,
  CNT_RX_ABORT = 18,
  CNT_RIFS = 19,
  CNT_OVF0 = 20,
  CNT_CLIP0 = 25,
  CNT_INVALID0 = 29,
  CNT_REFUSED = 33,
  CNT_SWAP = 34,
  CNT_LOCK_DEFER = 35,
  CNT_LOCK_LATE = 36,
  NUM_COUNTERS = 37
};

const char *counter_name(int index);
inline uint32_t counter_addr(int index) { return 0x200u + 4u * (uint32_t)index; }

// RECEIVE STATES
enum RxState {
  ST_INIT = 0,
  ST_SETTLE = 1,
  ST_LISTEN = 2,
  ST_COARSE = 3,
  ST_FINE = 4,
  ST_CLASSIFY = 5,
  ST_OFDM_SIG = 6,
  ST_RX_HOLD = 7,
  ST_DSSS_SFD = 8,
  ST_DSSS_HDR = 9,
  ST_RIFS = 10,
  ST_IGNORE = 11
};
const char *state_name(int state);
