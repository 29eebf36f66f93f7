#include "regs.h"

#include <stdexcept>

namespace {

uint32_t bits(int value, int width) {
  return width == 32 ? (uint32_t)value : ((uint32_t)value & ((1u << width) - 1));
}

Field f(const char *name, int lsb, int width, Access access, int reset) {
  return Field{name, lsb, width, access, bits(reset, width)};
}

std::vector<Register> build_map() {
  const Access RO = Access::RO, RW = Access::RW, W1 = Access::W1, W1C = Access::W1C;
  std::vector<Register> map;
  auto add = [&](const std::string &name, uint32_t addr, bool shadowed, bool live,
                 std::vector<Field> fields) {
    map.push_back(Register{name, addr, shadowed, live, fields});
  };

  // STATUS AND CONTROL
  add("ID", 0x000, false, false, {Field{"ID", 0, 32, RO, 0x47444645u}});
  add("VERSION", 0x004, false, false, {Field{"VERSION", 0, 32, RO, 0x00010000u}});
  add("CTRL", 0x008, false, false,
      {f("ENABLE", 0, 1, RW, 0), f("COMMIT", 1, 1, W1, 0), f("CNT_CLEAR", 2, 1, W1, 0)});
  add("STATUS", 0x00C, false, false,
      {f("COMMIT_PENDING", 0, 1, RO, 0), f("REFUSED", 1, 1, W1C, 0), f("SWAPPED", 2, 1, W1C, 0),
       f("OVF", 3, 5, W1C, 0)});
  add("RX_STATUS", 0x010, false, true,
      {f("STATE", 0, 4, RO, 0), f("RX_NUM", 4, 4, RO, 0), f("RX_OPEN", 8, 1, RO, 0),
       f("SETTLED", 9, 1, RO, 0), f("OFDM_EN", 10, 1, RO, 0), f("DSSS_EN", 11, 1, RO, 0),
       f("PD_BUSY", 12, 1, RO, 0)});
  add("TIMESTAMP", 0x014, false, true, {f("TS", 0, 24, RO, 0)});
  add("CCA_STATUS", 0x018, false, true,
      {f("PRIMARY", 0, 1, RO, 1), f("SEC20", 1, 1, RO, 0), f("SEC40", 2, 1, RO, 0),
       f("SEC80", 3, 1, RO, 0), f("ED_BITMAP", 8, 8, RO, 0)});
  add("P20_POWER", 0x01C, false, true, {f("P20_DBM", 0, 12, RO, 0)});
  for (int n = 0; n < 4; n++)
    add("CHAIN_GAIN" + std::to_string(n), 0x020 + 4 * n, false, true,
        {f("INDEX", 0, 7, RO, 0), f("LNA", 8, 2, RO, 0), f("THETA", 16, 10, RO, 0)});
  for (int n = 0; n < 4; n++)
    add("CHAIN_POWER" + std::to_string(n), 0x030 + 4 * n, false, true,
        {f("ADC_DBFS", 0, 12, RO, 0), f("P20_DBFS", 16, 12, RO, 0)});
  for (int k = 0; k < 8; k++)
    add("ED_POWER" + std::to_string(k), 0x040 + 4 * k, false, true, {f("ED_DBM", 0, 12, RO, 0)});

  // CONFIGURATION
  add("MODE", 0x100, true, false,
      {f("CHAIN_MASK", 0, 4, RW, 0xF), f("BW", 4, 2, RW, 0), f("BAND", 6, 1, RW, 0),
       f("PRIMARY", 8, 3, RW, 0), f("DSSS_EN", 11, 1, RW, 1), f("RIFS_EN", 12, 1, RW, 0),
       f("TRACK_EN", 13, 1, RW, 0), f("COLOR_EN", 14, 1, RW, 0), f("OBSS_EN", 15, 1, RW, 0),
       f("BSS_COLOR", 16, 6, RW, 0)});
  add("ADC", 0x104, true, false,
      {f("DC_EN", 0, 1, RW, 1), f("DC_ACQ", 1, 1, RW, 1), f("DC_SHIFT", 4, 4, RW, 10), f("CLIP_WIN", 8, 8, RW, 32),
       f("SAT_THRESH", 16, 8, RW, 4)});
  add("RFIC", 0x108, true, false, {f("SETTLE", 0, 10, RW, 64)});
  add("LNA_GAIN", 0x10C, true, false, {Field{"G", 0, 32, RW, 0x2D1E0F00u}});
  const int step_index[4] = {30, 15, 0, 0}, step_lna[4] = {3, 2, 1, 0};
  for (int s = 0; s < 4; s++)
    add("STEP" + std::to_string(s), 0x110 + 4 * s, true, false,
        {f("INDEX", 0, 7, RW, step_index[s]), f("LNA", 8, 2, RW, step_lna[s])});
  for (int n = 0; n < 4; n++)
    add("CAL" + std::to_string(n), 0x120 + 4 * n, true, false, {f("CAL", 0, 12, RW, 104)});
  add("WINDOW", 0x130, true, false, {f("SHORT_WIN", 0, 6, RW, 16), f("LONG_WIN", 8, 6, RW, 40)});
  add("DETECT", 0x134, true, false,
      {f("DET_THRESH", 0, 12, RW, -340), f("RISE_THRESH", 16, 12, RW, 24)});
  add("LOSS", 0x138, true, false,
      {f("LOSS_THRESH", 0, 12, RW, -360), f("LOSS_HOLD", 16, 16, RW, 1280)});
  add("NEIGHBOR", 0x13C, true, false, {f("NBR_MARGIN", 0, 12, RW, 64)});
  add("TARGET", 0x140, true, false, {f("TA", 0, 12, RW, -60), f("TD", 16, 12, RW, -60)});
  add("LOOP", 0x144, true, false,
      {f("N", 0, 6, RW, 16), f("DEV", 8, 8, RW, 6), f("LARGE", 16, 4, RW, 1),
       f("SMALL", 20, 4, RW, 4)});
  add("OFDM", 0x148, true, false,
      {f("WIN", 0, 6, RW, 16), f("PLATEAU", 8, 6, RW, 8), f("PEAKS", 16, 4, RW, 1),
       f("THRESH", 24, 8, RW, 64)});
  add("OFDM_X", 0x14C, true, false, {f("XTHRESH", 0, 8, RW, 64)});
  const uint32_t taps[4] = {0xF7CF0A22u, 0x0ACFF705u, 0x7FFCA022u, 0xA0FC7F50u};
  for (int r = 0; r < 4; r++)
    add("TEMPLATE" + std::to_string(r), 0x150 + 4 * r, true, false,
        {Field{"TAP", 0, 32, RW, taps[r]}});
  add("DSSS", 0x160, true, false, {f("THRESH", 0, 8, RW, 48), f("SYMS", 8, 4, RW, 4)});
  add("WATCHDOG", 0x164, true, false, {f("WDOG", 0, 20, RW, 7680)});
  add("SIG_TIMEOUT", 0x168, true, false, {f("SIG_TO", 0, 20, RW, 10240)});
  add("SFD_TIMEOUT", 0x16C, true, false, {f("SFD_TO", 0, 20, RW, 51200)});
  add("HDR_TIMEOUT", 0x170, true, false, {f("HDR_TO", 0, 20, RW, 20480)});
  add("IGNORE_MAX", 0x174, true, false, {f("IGN_MAX", 0, 24, RW, 1760000)});
  add("RIFS", 0x178, true, false, {f("RANGE", 0, 12, RW, 40), f("WAIT", 16, 12, RW, 640)});
  add("FLUSH", 0x17C, true, false, {f("FLUSH", 0, 16, RW, 2560)});
  add("DECODE", 0x180, true, false, {f("DECODE_MAX", 0, 16, RW, 1280)});
  add("CCA_ED", 0x184, true, false, {f("ED_THRESH", 0, 12, RW, -248), f("HYST", 16, 8, RW, 12)});
  add("CCA_SEC", 0x188, true, false,
      {f("S20_THRESH", 0, 12, RW, -248), f("S40_THRESH", 16, 12, RW, -236)});
  add("CCA_SEC80", 0x18C, true, false, {f("S80_THRESH", 0, 12, RW, -224)});
  add("OBSS_PD", 0x190, true, false, {f("OBSS_THRESH", 0, 12, RW, -328)});
  add("GUARD", 0x194, true, false,
      {f("NBR_HOLD", 0, 5, RW, 24), f("NBR_QUIET", 8, 5, RW, 8), f("ONSET_WAIT", 16, 3, RW, 4),
       f("RISE_WAIT", 24, 7, RW, 82)});
  add("MARGIN", 0x198, true, false,
      {f("ONSET_DROP", 0, 8, RW, 44), f("IGN_DROP", 8, 8, RW, 80), f("CAP_MARGIN", 16, 8, RW, 24)});
  add("LOCK_TIME", 0x19C, true, false, {f("DEADLINE", 0, 12, RW, 2047), f("HIST_WAIT", 16, 8, RW, 255)});
  add("DC_ACQ_LEN", 0x1A0, true, false, {f("LOG2", 0, 4, RW, 8)});
  add("SAMPLES", 0x1A4, true, false,
      {f("FINE_WAIT", 0, 5, RW, 16), f("RIFS_WIN", 8, 5, RW, 28), f("TMPL_MISS", 16, 5, RW, 4)});

  // COUNTERS
  for (int i = 0; i < NUM_COUNTERS; i++)
    add(std::string("COUNTER_") + counter_name(i), counter_addr(i), false, true,
        {Field{"COUNT", 0, 32, RO, 0}});
  return map;
}

}  // namespace

uint32_t Register::reset_value() const {
  uint32_t value = 0;
  for (const Field &field : fields) value |= field.reset << field.lsb;
  return value;
}

uint32_t Register::mask(Access access) const {
  uint32_t value = 0;
  for (const Field &field : fields)
    if (field.access == access) value |= field.mask();
  return value;
}

uint32_t Register::readable_mask() const {
  uint32_t value = 0;
  for (const Field &field : fields) value |= field.mask();
  return value;
}

const Field *Register::field(const std::string &name) const {
  for (const Field &entry : fields)
    if (entry.name == name) return &entry;
  return nullptr;
}

const std::vector<Register> &register_map() {
  static const std::vector<Register> map = build_map();
  return map;
}

const Register &reg(const std::string &name) {
  for (const Register &entry : register_map())
    if (entry.name == name) return entry;
  throw std::runtime_error("unknown register " + name);
}

bool reg_mapped(uint32_t addr) {
  addr &= 0xffcu;
  for (const Register &entry : register_map()) {
    if (entry.addr == addr) return true;
    if (entry.shadowed && entry.addr + 0x200u == addr) return true;
  }
  return false;
}

uint32_t field_value(const std::string &reg_name, const std::string &field, uint32_t word) {
  const Field *entry = reg(reg_name).field(field);
  if (!entry) throw std::runtime_error("unknown field " + reg_name + "." + field);
  return (word & entry->mask()) >> entry->lsb;
}

uint32_t field_insert(const std::string &reg_name, const std::string &field, uint32_t word,
                      uint32_t value) {
  const Field *entry = reg(reg_name).field(field);
  if (!entry) throw std::runtime_error("unknown field " + reg_name + "." + field);
  return (word & ~entry->mask()) | ((value << entry->lsb) & entry->mask());
}

const char *counter_name(int index) {
  static const char *names[NUM_COUNTERS] = {
      "SAT",     "DETECT",   "RISE",    "LOSS",     "LEGACY",   "HT",         "VHT",
      "HE",      "DSSS",     "DSSS_5G", "WATCHDOG", "SIG_FAIL", "TIMEOUT",    "OBSS",
      "STALE",   "LATE_RELOCK", "SAT_STEP3", "RX_START", "RX_ABORT", "RIFS",   "OVF_P20",
      "OVF_S20", "OVF_P40",  "OVF_P80", "OVF_W160", "CLIP0",    "CLIP1",      "CLIP2",
      "CLIP3",   "ADC_INVALID0", "ADC_INVALID1", "ADC_INVALID2", "ADC_INVALID3", "REFUSED",
      "SWAP",    "LOCK_DEFER", "LOCK_LATE"};
  return (index >= 0 && index < NUM_COUNTERS) ? names[index] : "?";
}

const char *state_name(int state) {
  static const char *names[12] = {"INIT",     "SETTLE",   "LISTEN",   "COARSE",
                                  "FINE",     "CLASSIFY", "OFDM_SIG", "RX_HOLD",
                                  "DSSS_SFD", "DSSS_HDR", "RIFS",     "IGNORE"};
  return (state >= 0 && state < 12) ? names[state] : "?";
}
