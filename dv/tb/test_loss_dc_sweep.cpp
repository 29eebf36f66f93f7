#include <algorithm>
#include <climits>
#include <cmath>
#include <cstdio>
#include <map>
#include <string>
#include <type_traits>
#include <vector>

#include "directed.h"
#include "tests.h"

using namespace directed;

namespace {

const int REASON_LOSS = 1;

// MODEL LOSS POWER
// The reference model reads the loss power as the loss decision does. A model without it gives
// P20_POWER, and the noise check then fails as not run.
template <class T, class = void>
struct HasLossPower : std::false_type {};
template <class T>
struct HasLossPower<T, std::void_t<decltype(std::declval<const T &>().loss_dbm)>> : std::true_type {};
constexpr bool kModelLoss = HasLossPower<gdf::PwrShort>::value;

template <class T>
int loss_power(const T &reading) {
  if constexpr (HasLossPower<T>::value) return reading.loss_dbm;
  else return reading.p20_dbm;
}

// BOUNDS at the reset values (interface specification, RFIC gain port and Ignored packets)
struct Limits {
  int64_t listen = 0, ignore = 0;
  int window = 16, settle = 64, acq = 256, hold = 1280;
  int loss_thresh = 0, ign_drop = 0;
};

Limits reset_limits() {
  Limits limits;
  limits.hold = reset_field("LOSS", "LOSS_HOLD");
  limits.window = std::min(std::max(reset_field("WINDOW", "SHORT_WIN"), 4), 32);
  limits.settle = std::max(reset_field("RFIC", "SETTLE"), 1);
  limits.acq = 1 << std::min(std::max(reset_field("DC_ACQ_LEN", "LOG2"), 8), 10);
  limits.listen = limits.hold + 16 * limits.window + 260 + limits.settle;
  limits.ignore = limits.hold + 16 * limits.window + 256;
  limits.loss_thresh = (int)(int16_t)(reset_field("LOSS", "LOSS_THRESH") << 4) >> 4;
  limits.ign_drop = reset_field("MARGIN", "IGN_DROP");
  return limits;
}

constexpr int64_t kLoadLead = 240;  // with DC_EN the bound runs from d + 240 at the earliest

bool holds_gain(int state) {
  return state == ST_OFDM_SIG || state == ST_RX_HOLD || state == ST_DSSS_SFD || state == ST_DSSS_HDR ||
         state == ST_RIFS || state == ST_IGNORE;
}

bool trace_readings = false;  // --trace=1 prints every short-window reading from e to the INIT write

// SWEEP PLAN
struct Group {
  int band, bw, primary, mask;
  bool dc_en;
};

// Every width on both DC settings, the two subchannels beside the centre among the primaries
const Group kGroups[] = {
    {0, 0, 0, 0xF, true},  {0, 0, 0, 0x1, false}, {0, 1, 0, 0x3, true},  {0, 1, 1, 0xF, false},
    {1, 0, 0, 0x7, true},  {1, 1, 1, 0xF, true},  {1, 1, 0, 0x3, false}, {1, 2, 1, 0xF, true},
    {1, 2, 2, 0xF, false}, {1, 2, 0, 0x1, true},  {1, 2, 2, 0x6, true},  {1, 3, 3, 0xF, true},
    {1, 3, 4, 0x3, false}, {1, 3, 7, 0x7, true},  {1, 3, 4, 0xF, true},  {1, 3, 3, 0x1, false},
    {0, 0, 0, 0x3, false}, {1, 0, 0, 0xF, false}, {0, 1, 1, 0x1, true},  {1, 1, 1, 0xC, false},
    {1, 2, 1, 0x9, false}, {1, 3, 0, 0xF, false},
};

bool beside_centre(const Group &group) {
  const int subs = 1 << group.bw;
  return group.bw == 0 || group.primary == subs / 2 - 1 || group.primary == subs / 2;
}

enum Zone { AFTER_LOCK, OPEN, IGNORED };
const char *zone_name(Zone zone) {
  return zone == AFTER_LOCK ? "after lock" : zone == OPEN ? "open reception" : "IGNORE";
}

struct Case {
  int group = 0, index = 0;
  Zone zone = AFTER_LOCK;
  bool dsss = false;
  double dbm = 0, noise_dbm = 0, dc_rms = 0;
  int ppdu_bw = 0;
  int64_t p = -1, lock = -1, last_write = -1, load = -1, report = -1, e = -1, base = -1;
  int64_t hold = -1;  // h, entry to the first state that holds the gain
  const char *base_from = "e";
  int64_t listen_bound = -1, ignore_bound = -1;
  int64_t listen_lo = -1, listen_hi = -1, exit_lo = -1, exit_hi = -1, init_write = -1, rx_end = -1;
  int listen_read = -1, ignore_read = -1;
  bool produced = false, judged = true, listen_ok = false, ignore_ok = false, late = false;
  int noise_peak = INT_MIN, level = 0;
  double port_dbm = NAN;  // noise at the ADC port after e, full band, antenna referred, worst active chain
  bool residue = false;    // the port noise is below the loss level and the loss power reads above it
  bool started = false;
  int reason = -1;
};

// Poll samples, exact reads, short-window readings and clips of the case under way
struct Probe {
  bool active = false;
  std::vector<StatusSample> samples;
  struct Reading {
    int64_t cycle;
    int loss, p20;
    bool full;
  };
  std::vector<Reading> readings;
  int64_t last_update = LLONG_MIN;
  int64_t hold_entry = -1;  // first cycle of a gain-holding state in the model since begin()
  std::vector<int64_t> clips[4];
  int mask = 0xF;  // active chains
  int64_t port_from = LLONG_MAX, port_to = LLONG_MIN;
  double port_sum[4][2] = {}, port_square[4][2] = {};
  int64_t port_count[4] = {};
  void begin() {
    port_from = LLONG_MAX;
    port_to = LLONG_MIN;
    for (int c = 0; c < 4; c++) {
      port_count[c] = 0;
      for (int r = 0; r < 2; r++) port_sum[c][r] = port_square[c][r] = 0;
    }
    active = true;
    hold_entry = -1;
    samples.clear();
    readings.clear();
    for (auto &chain : clips) chain.clear();
  }
  int state_at(int64_t cycle) const {
    int state = -1;
    for (const StatusSample &sample : samples)
      if (sample.cycle <= cycle) state = (int)(sample.value & 15);
    return state;
  }
};

// The hooks point at the probe of the running test and are taken down with it.
struct ProbeHooks {
  Env &env;
  ~ProbeHooks() {
    env.on_poll = nullptr;
    env.on_cycle = nullptr;
    env.adc_override = nullptr;
  }
};

void install_probe(Env &env, Probe &probe) {
  env.on_poll = [&probe](int64_t cycle, uint32_t value) {
    if (probe.active) probe.samples.push_back({cycle, value});
  };
  env.on_cycle = [&probe](Env &e) {
    if (!probe.active || !e.scoreboard || !e.scoreboard->ready()) return;
    // the model has stepped the cycle before this one
    if (probe.hold_entry < 0 && holds_gain((int)(e.scoreboard->model().state() & 15))) probe.hold_entry = e.now() - 1;
    const gdf::PwrShort &reading = e.scoreboard->model().short_power();
    if (reading.update_cycle == probe.last_update) return;
    probe.last_update = reading.update_cycle;
    probe.readings.push_back({e.now(), loss_power(reading), reading.p20_dbm, reading.short_full});
  };
  env.adc_override = [&probe](int64_t now, int chain, int &i, int &q, bool &valid) {
    if (!probe.active) return;
    if (!valid || Adc::is_clip(i, q)) probe.clips[chain].push_back(now);
    if (now >= probe.port_from && now <= probe.port_to && valid) {
      probe.port_sum[chain][0] += i;
      probe.port_sum[chain][1] += q;
      probe.port_square[chain][0] += (double)i * i;
      probe.port_square[chain][1] += (double)q * q;
      probe.port_count[chain]++;
    }
  };
}

// Exact state of the bound cycle, the poll running up to three cycles before it
int read_at(Env &env, Probe &probe, int64_t bound) {
  if (env.now() < bound - 3) env.run_until([&] { return env.now() >= bound - 3; }, bound - 3 - env.now() + 1);
  const int state = env.read_state_of(bound);
  if (state >= 0) probe.samples.push_back({bound, (uint32_t)state});
  return state;
}

// Start of the LISTEN and IGNORE bounds: the latest of e, d + 240 and h with DC_EN set, e with it
// clear (interface specification, RFIC gain port). h is taken from the model, and only when the
// reception entered a gain-holding state by the time the bounds are set.
void set_bounds(const Limits &limits, Case &c, bool dc_en, int64_t hold) {
  c.hold = hold;
  c.late = dc_en && c.load >= 0 && c.load > c.e - kLoadLead;
  c.base = c.e;
  c.base_from = "e";
  if (c.late) {
    c.base = c.load + kLoadLead;
    c.base_from = "d + 240";
  }
  if (dc_en && hold > c.base) {
    c.base = hold;
    c.base_from = "h";
  }
  c.listen_bound = c.base + limits.listen;
  c.ignore_bound = c.base + limits.ignore;
}

// The model's entry to the first gain-holding state must agree with every poll sample around it.
void check_hold_entry(Env &env, const Probe &probe, const Case &c) {
  if (c.hold < 0) return;
  int64_t before = LLONG_MIN, after = LLONG_MAX;
  bool disagree = false;
  for (const StatusSample &sample : probe.samples) {
    const bool held = holds_gain((int)(sample.value & 15));
    if (sample.cycle < c.hold && !held) before = std::max(before, sample.cycle);
    if (sample.cycle >= c.hold && held) after = std::min(after, sample.cycle);
    disagree |= sample.cycle < c.hold && held;
  }
  for (const StatusSample &sample : probe.samples)
    disagree |= sample.cycle >= c.hold && sample.cycle < after && !holds_gain((int)(sample.value & 15));
  if (disagree || before == LLONG_MIN || after == LLONG_MAX || after - before > 64)
    env.check.error("case %d.%d: the model enters a gain-holding state at %lld, outside the poll samples (%lld, %lld]",
                    c.group, c.index, (long long)c.hold, (long long)before, (long long)after);
}

int64_t last_report(const Env &env, int kind, int64_t from) {
  for (auto it = env.demod.sent.rbegin(); it != env.demod.sent.rend(); ++it) {
    if (it->cycle < from) break;
    if (it->kind == kind) return it->cycle;
  }
  return -1;
}

// The last DC load of the packet: the acquisition of the last gain write, unless a clip or an
// invalid sample among its samples abandoned it on every chain written (interface
// specification, ADC input).
int64_t last_load(const Env &env, const Probe &probe, const Limits &limits, int64_t from, int64_t *write) {
  int64_t last = -1;
  for (const Strobe &strobe : env.strobes)
    if (strobe.cycle >= from) last = std::max(last, strobe.cycle);
  *write = last;
  if (last < 0) return -1;
  const int64_t first = last + limits.settle;
  bool loaded = false;
  for (const Strobe &strobe : env.strobes) {
    if (strobe.cycle != last) continue;
    bool abandoned = false;
    for (int64_t cycle : probe.clips[strobe.chain])
      abandoned |= cycle >= first && cycle < first + limits.acq;
    loaded |= !abandoned;
  }
  return loaded ? first + limits.acq + 1 : -1;
}

void follow(Env &env, Probe &probe, const Limits &limits, Case &c, size_t packets_before, int want);

// ONE CASE
void run_case(Env &env, Probe &probe, const Limits &limits, const Group &group, Case &c) {
  env.rfic.nf_db = c.noise_dbm - (-174.0 + 10.0 * std::log10(20e6));
  const double dc_top = group.dc_en || !beside_centre(group) ? 40.0 : 12.0;
  double rms_max = 0;
  for (auto &chain : env.rfic.dc_rms_lsb)
    for (double &rail : chain) {
      rail = c.dc_rms > 0 ? env.gen.uniform(4.0, dc_top) : 0.0;
      rms_max = std::max(rms_max, rail);
    }
  c.dc_rms = rms_max;
  env.rfic.dc_max_lsb = 0.0;
  if (!wait_quiet(env, us(6), us(400))) {
    env.check.error("case %d.%d: not back in LISTEN before the case (state %s)", c.group, c.index,
                    state_name(env.state()));
    return;
  }

  // STIMULUS
  probe.begin();
  c.p = env.now() + us(2) + env.gen.pick(0, 319);
  std::shared_ptr<Ppdu> ppdu;
  if (c.dsss) {
    PpduSpec spec;
    spec.format = FMT_DSSS;
    spec.power_dbm = c.dbm;
    spec.data_symbols = c.zone == AFTER_LOCK ? 1 : 8;
    ppdu = std::make_shared<Ppdu>(env.gen.dsss(spec, env.channel, c.p));
  } else {
    ppdu = legacy(env, c.dbm, c.p, c.zone == AFTER_LOCK ? 2 : env.gen.pick(6, 14), true, c.ppdu_bw);
  }
  const int64_t full_end = ppdu->end;
  if (c.zone == AFTER_LOCK) ppdu->reports.clear();
  if (c.zone == IGNORED) {
    ppdu->reports.resize(1);
    ppdu->reports[0].ok = false;
  }
  ppdu->end = full_end + 20000;
  env.demod.air.push_back(ppdu);
  env.transmit(ppdu->wave);
  const size_t packets_before = env.mac.packets.size();

  // LOCK
  const int lock_state = c.dsss ? ST_DSSS_SFD : ST_OFDM_SIG;
  env.run_until([&] { return env.state() == lock_state; }, c.p + us(c.dsss ? 40 : 12) - env.now());
  if (env.state() != lock_state) {
    env.check.error("case %d.%d: %s at %.1f dBm not locked (state %s)", c.group, c.index, c.dsss ? "DSSS" : "OFDM",
                    c.dbm, state_name(env.state()));
    env.stop_waves(env.now());
    probe.active = false;
    return;
  }
  c.lock = env.trace.back().cycle;
  c.load = last_load(env, probe, limits, c.p - 64, &c.last_write);
  if (!group.dc_en) c.load = -1;

  // CUT POINT
  if (c.zone == AFTER_LOCK) {
    c.e = c.lock + (env.gen.pick(0, 1) ? env.gen.pick(8, 400) : env.gen.pick(300, 3900));
  } else {
    const int kind = c.dsss ? (c.zone == OPEN ? FB_HDR : FB_SFD) : FB_LSIG;
    env.run_until([&] { return last_report(env, kind, c.lock) >= 0; }, full_end - env.now());
    c.report = last_report(env, kind, c.lock);
    if (c.report < 0) {
      env.check.error("case %d.%d: no %s report for the reception", c.group, c.index,
                      c.dsss ? (c.zone == OPEN ? "header" : "SFD") : "L-SIG");
      env.stop_waves(env.now());
      probe.active = false;
      return;
    }
    const int64_t last = std::min(full_end - 1, c.report + 14000);
    c.e = c.report + 100 + (last > c.report + 100 ? env.gen.pick(0, (int)(last - c.report - 100)) : 0);
  }
  env.stop_waves(c.e + 1);
  set_bounds(limits, c, group.dc_en, probe.hold_entry);

  const int want = c.zone == IGNORED ? ST_IGNORE : c.zone == OPEN ? ST_RX_HOLD : lock_state;
  follow(env, probe, limits, c, packets_before, want);
}

// Exact reads in the bound cycles, then the entry to LISTEN, the exit from IGNORE and the noise
// alone after e. `want` is the state the case must be in at e, -1 for any.
void follow(Env &env, Probe &probe, const Limits &limits, Case &c, size_t packets_before, int want) {
  probe.port_from = c.e + 1;
  probe.port_to = c.e + 1 + 16 * limits.window + 1024;
  double rho[4];
  for (int chain = 0; chain < 4; chain++) rho[chain] = env.rfic.target_rho(chain);
  if (c.zone == IGNORED) c.ignore_read = read_at(env, probe, c.ignore_bound);
  c.listen_read = read_at(env, probe, c.listen_bound);
  env.run_until([&] { return env.state() == ST_LISTEN; }, us(60));
  env.run(64);
  env.reconcile();
  probe.active = false;

  check_hold_entry(env, probe, c);

  // ENTRY AND EXIT
  std::vector<StatusSample> samples = probe.samples;
  std::stable_sort(samples.begin(), samples.end(),
                   [](const StatusSample &a, const StatusSample &b) { return a.cycle < b.cycle; });
  const int at_e = probe.state_at(c.e);
  c.produced = want < 0 || at_e == want;
  int64_t previous = -1;
  for (const StatusSample &sample : samples) {
    const int state = (int)(sample.value & 15);
    if (sample.cycle > c.e && c.exit_hi < 0 && c.zone == IGNORED && state != ST_IGNORE) {
      c.exit_hi = sample.cycle;
      c.exit_lo = previous;
    }
    if (sample.cycle > c.e && c.listen_hi < 0 && state == ST_LISTEN) {
      c.listen_hi = sample.cycle;
      c.listen_lo = previous;
    }
    previous = sample.cycle;
  }
  for (const Strobe &strobe : env.strobes)
    if (strobe.cycle > c.e) {
      c.init_write = strobe.cycle;
      break;
    }
  for (size_t k = packets_before; k < env.mac.packets.size(); k++) {
    c.started = true;
    c.reason = env.mac.packets[k].reason;
    c.rx_end = env.mac.packets[k].end;
  }

  // NOISE ALONE AGAINST THE LOSS LEVEL IN FORCE
  int reference = INT_MIN;
  for (const Probe::Reading &reading : probe.readings)
    if (reading.full && reading.cycle >= c.p && reading.cycle < (c.report >= 0 ? c.report : c.e))
      reference = std::max(reference, reading.p20);
  c.level = limits.loss_thresh;
  if (c.zone == IGNORED && reference != INT_MIN) c.level = std::max(c.level, reference - limits.ign_drop);
  // The loop still moves between the load and the lock when e comes before the lock, so the
  // noise alone is read once the estimate holds still.
  const int64_t clean = std::max(std::max(c.e, c.load), std::max(c.lock, c.hold)) + 16 * limits.window + 272;
  const int64_t until = c.init_write >= 0 ? c.init_write - 4 : env.now();
  for (const Probe::Reading &reading : probe.readings)
    if (reading.cycle >= clean && reading.cycle <= until) c.noise_peak = std::max(c.noise_peak, reading.loss);
  if (trace_readings)
    for (const Probe::Reading &reading : probe.readings)
      if (reading.cycle >= c.e - 256 && reading.cycle <= until)
        note("  reading e %+lld: loss %.2f, P20 %.2f dBm%s", (long long)(reading.cycle - c.e), reading.loss / 4.0,
             reading.p20 / 4.0, reading.full ? "" : ", not full");
  // The port noise is the variance of the ADC words over the whole band, an upper bound of what any
  // leg reads of it.
  for (int chain = 0; chain < 4; chain++) {
    if (!((probe.mask >> chain) & 1) || probe.port_count[chain] == 0) continue;
    double variance = 0;
    for (int r = 0; r < 2; r++) {
      const double mean = probe.port_sum[chain][r] / (double)probe.port_count[chain];
      variance += probe.port_square[chain][r] / (double)probe.port_count[chain] - mean * mean;
    }
    const double dbm = 10.0 * std::log10(std::max(variance, 1e-12) / 4194304.0) - rho[chain] +
                       env.rfic.cal_db[chain] - Rfic::LEG_TO_ADC_DB;
    c.port_dbm = std::isnan(c.port_dbm) ? dbm : std::max(c.port_dbm, dbm);
    if (trace_readings)
      note("  port chain %d: %lld samples, mean %.3f %.3f, variance %.3g LSB^2, rho %.1f", chain,
           (long long)probe.port_count[chain], probe.port_sum[chain][0] / probe.port_count[chain],
           probe.port_sum[chain][1] / probe.port_count[chain], variance, rho[chain]);
  }
  c.judged = !kModelLoss || (c.noise_peak != INT_MIN && c.noise_peak < c.level);
  c.residue = kModelLoss && !c.judged && c.port_dbm < c.level / 4.0;
  if (c.residue) c.judged = true;
  c.listen_ok = c.listen_hi >= 0 && c.listen_hi <= c.listen_bound;
  c.ignore_ok = c.zone != IGNORED || (c.exit_hi >= 0 && c.exit_hi <= c.ignore_bound);
}

struct Range {
  int64_t lo = LLONG_MIN, hi = LLONG_MAX;
  void meet(int64_t a, int64_t b) {
    lo = std::max(lo, a);
    hi = std::min(hi, b);
  }
  bool exact() const { return lo == hi; }
};

std::string group_name(const Group &group) {
  char text[96];
  std::snprintf(text, sizeof text, "%s GHz %d MHz primary %d mask 0x%x DC_EN %d", group.band ? "5" : "2.4",
                20 << group.bw, group.primary, group.mask, group.dc_en);
  return text;
}

// LOSS BOUNDS WITH THE DC LOOP, RANDOMIZED SWEEP
// Every group is one configuration from reset, with every other register at its reset value
// (DC_ACQ 1). Each case draws an OFDM PPDU (a non-HT duplicate up to the operating width) or in
// 2.4 GHz a DSSS PPDU, its level, the noise (-95 or -105 dBm in 20 MHz) and the RFIC offset
// (none, or Gaussian with 4 to 40 LSB rms per chain and rail, new at every gain write, 12 LSB at
// most with DC_EN 0 where the offset lands in the primary leg, because it would read above
// DET_THRESH in LISTEN). The energy is cut at e after the lock (no report, loss before the
// report wait), in an open reception, or in IGNORE after a failed L-SIG or SFD.
std::string test_loss_dc_sweep(Env &env, Args &args) {
  const Limits limits = reset_limits();
  trace_readings = args.number("trace", 0) != 0;
  const int per_group = args.packets > 0 ? args.packets : (int)args.number("cases", 8);
  const int group_count = std::min((int)args.number("groups", (double)(sizeof kGroups / sizeof kGroups[0])),
                                   (int)(sizeof kGroups / sizeof kGroups[0]));
  note("bounds at reset: LISTEN base + %lld, IGNORE left by base + %lld, the base e, or with DC_EN 1 the latest of e, "
       "d + %lld and h; loss level %.2f dBm",
       (long long)limits.listen, (long long)limits.ignore, (long long)kLoadLead, limits.loss_thresh / 4.0);
  if (!kModelLoss)
    env.check.error("noise-alone loss power not checked: the reference model gives no loss power");
  Probe probe;
  install_probe(env, probe);
  ProbeHooks hooks{env};
  std::vector<Case> cases;
  int dsss_long = 0;
  for (int g = 0; g < group_count; g++) {
    const Group &group = kGroups[g];
    env.channel = OperatingChannel();
    env.channel.bw = group.bw;
    env.channel.primary = group.primary;
    env.active_chains = __builtin_popcount((unsigned)group.mask);
    probe.mask = group.mask;
    bring_up(env, [&] {
      env.write("MODE", directed_mode(group.bw, group.band, group.primary, 0, group.mask));
      if (!group.dc_en) env.write_field("ADC", "DC_EN", 0);
    });
    note("group %d: %s", g, group_name(group).c_str());
    for (int i = 0; i < per_group; i++) {
      Case c;
      c.group = g;
      c.index = i;
      const int draw = env.gen.pick(0, 9);
      c.zone = draw < 4 ? AFTER_LOCK : draw < 8 ? OPEN : IGNORED;
      c.dsss = group.band == 0 && env.gen.pick(0, 3) == 0;
      if (c.dsss && c.zone != AFTER_LOCK && dsss_long >= 3) c.zone = AFTER_LOCK;
      if (c.dsss && c.zone != AFTER_LOCK) dsss_long++;
      // strong PPDUs hold the loss power above the loss level longest, so they reach the worst case
      c.dbm = env.gen.pick(0, 2) ? env.gen.uniform(-80, -15) : env.gen.uniform(-20, -15);
      c.ppdu_bw = c.dsss ? 0 : env.gen.pick(0, group.bw);
      while (c.ppdu_bw > 0 && c.dbm - 10.0 * std::log10((double)(1 << c.ppdu_bw)) < -85.0) c.ppdu_bw--;
      c.noise_dbm = env.gen.pick(0, 1) ? -95.0 : -105.0;
      c.dc_rms = env.gen.pick(0, 3) ? 1.0 : 0.0;
      run_case(env, probe, limits, group, c);
      cases.push_back(c);
      const Case &k = cases.back();
      if (k.e < 0) continue;
      char line[512];
      std::snprintf(line, sizeof line,
                    "case %d.%d %s %s %.1f dBm%s, noise %.0f dBm, offset %s: lock p + %lld, e lock + %lld, "
                    "d e %+lld%s, LISTEN (%lld, %lld] after base (bound %lld, read %s), %s%s noise loss peak %.2f "
                    "level %.2f, port noise %.1f dBm%s, rx_end %s",
                    k.group, k.index, zone_name(k.zone), k.dsss ? "DSSS" : "OFDM", k.dbm,
                    k.dsss ? "" : (" " + std::to_string(20 << k.ppdu_bw) + " MHz").c_str(), k.noise_dbm,
                    k.dc_rms > 0 ? (std::to_string((int)std::lround(k.dc_rms)) + " LSB rms max").c_str() : "none",
                    (long long)(k.lock - k.p), (long long)(k.e - k.lock),
                    k.load >= 0 ? (long long)(k.load - k.e) : 0LL, k.load >= 0 ? (k.late ? " late" : "") : " (no load)",
                    (long long)(k.listen_lo - k.base), (long long)(k.listen_hi - k.base), (long long)limits.listen,
                    state_name(k.listen_read), k.zone == IGNORED ? "IGNORE left (" : "",
                    k.zone == IGNORED ? (std::to_string(k.exit_lo - k.base) + ", " + std::to_string(k.exit_hi - k.base) +
                                         "] read " + state_name(k.ignore_read) + ",")
                                            .c_str()
                                      : "",
                    k.noise_peak == INT_MIN ? NAN : k.noise_peak / 4.0, k.level / 4.0, k.port_dbm,
                    k.residue ? " (the loss power reads the block's own offset residue)" : "",
                    k.started ? std::to_string(k.reason).c_str() : "none");
      note("%s", line);
      if (!k.produced) {
        env.check.error("%s: state %s at e, the case was not produced", line, state_name(probe.state_at(k.e)));
        continue;
      }
      if (!k.judged) {
        note("case %d.%d: bound not judged, the noise alone reads %.2f dBm against the loss level %.2f dBm, %.1f dBm "
             "at the ADC port", k.group, k.index, k.noise_peak == INT_MIN ? NAN : k.noise_peak / 4.0, k.level / 4.0,
             k.port_dbm);
        continue;
      }
      if (!k.listen_ok) env.check.error("%s: LISTEN after the bound", line);
      if (k.listen_read != ST_LISTEN && k.listen_ok)
        note("case %d.%d: LISTEN reached and left again by the bound cycle (%s)", k.group, k.index,
             state_name(k.listen_read));
      if (!k.ignore_ok) env.check.error("%s: IGNORE held past its bound", line);
      if (k.zone == OPEN && (!k.started || k.reason != REASON_LOSS))
        env.check.error("%s: expected rx_start and rx_end with reason loss", line);
      if (k.zone != OPEN && k.started) env.check.error("%s: rx_start with no reception accepted", line);
    }
  }

  // EXACT ENTRY FROM THE INIT WRITE
  // The poll reads every other cycle. The cycles from the INIT write to LISTEN and to the exit
  // from IGNORE are taken as constants, pinned by the samples of every case, and then give the
  // exact cycle of each case.
  Range to_listen, to_exit;
  for (const Case &c : cases) {
    if (!c.produced || c.init_write < 0 || c.listen_hi < 0) continue;
    to_listen.meet(c.listen_lo + 1 - c.init_write, c.listen_hi - c.init_write);
    if (c.zone == IGNORED && c.exit_hi >= 0) to_exit.meet(c.exit_lo + 1 - c.init_write, c.exit_hi - c.init_write);
  }
  const bool exact = to_listen.exact() && (to_exit.lo == LLONG_MIN || to_exit.exact());
  note("LISTEN entry from the INIT write: [%lld, %lld] cycles, IGNORE exit: [%lld, %lld]%s", (long long)to_listen.lo,
       (long long)to_listen.hi, (long long)to_exit.lo, (long long)to_exit.hi, exact ? ", both exact" : "");
  if (to_listen.lo > to_listen.hi || to_exit.lo > to_exit.hi)
    env.check.error("the LISTEN entry or the IGNORE exit is not at one offset from the INIT write");

  // SLACK PER SETTING
  struct Slack {
    int cases = 0, at_zero = 0, past = 0;
    int64_t min = LLONG_MAX, max = LLONG_MIN;
    std::string worst;
  };
  std::map<std::string, Slack> slack;
  int missed = 0, unjudged = 0, late_cases = 0;
  int64_t over_e = LLONG_MIN, lead = LLONG_MIN, late_min = LLONG_MAX;
  Stats lock_to_load;
  auto add = [&](const std::string &key, int64_t value, const Case &c) {
    Slack &s = slack[key];
    if (value < 0) {
      s.past++;
      return;
    }
    s.cases++;
    s.at_zero += value == 0;
    if (value < s.min) s.worst = std::to_string(c.group) + "." + std::to_string(c.index);
    s.min = std::min(s.min, value);
    s.max = std::max(s.max, value);
  };
  for (const Case &c : cases) {
    if (!c.produced) continue;
    if (!c.judged) {
      unjudged++;
      continue;
    }
    missed += !c.listen_ok || !c.ignore_ok;
    const Group &group = kGroups[c.group];
    if (c.load >= 0) lock_to_load.add((double)(c.lock - c.load));
    if (c.listen_hi < 0 || c.init_write < 0) continue;
    const int64_t entry = exact ? c.init_write + to_listen.lo : c.listen_hi;
    const std::string dc = group.dc_en ? "DC_EN 1" : "DC_EN 0";
    add(dc + " LISTEN" + (c.late ? " late load" : ""), c.listen_bound - entry, c);
    add(dc + " LISTEN " + (c.dsss ? "DSSS" : "OFDM"), c.listen_bound - entry, c);
    add(dc + " LISTEN " + std::to_string(20 << group.bw) + " MHz", c.listen_bound - entry, c);
    add(dc + " LISTEN " + (c.dbm >= -25 ? "-25 to -15 dBm" : "-80 to -25 dBm"), c.listen_bound - entry, c);
    if (c.zone == IGNORED && c.exit_hi >= 0) {
      const int64_t exit = exact ? c.init_write + to_exit.lo : c.exit_hi;
      add(dc + " IGNORE", c.ignore_bound - exit, c);
    }
    if (c.late) {
      late_cases++;
      over_e = std::max(over_e, entry - (c.e + limits.listen));
      lead = std::max(lead, entry - (c.load + limits.listen));
      late_min = std::min(late_min, c.e - c.load);
    }
  }
  for (const auto &entry : slack)
    std::printf("slack %-32s %3d cases in the bound, min %lld (case %s), max %lld cycles, %d at 0, %d past it%s\n",
                entry.first.c_str(), entry.second.cases, (long long)entry.second.min, entry.second.worst.c_str(),
                (long long)entry.second.max, entry.second.at_zero, entry.second.past,
                exact ? "" : " (poll resolution, up to 1 cycle more)");
  if (lock_to_load.size())
    std::printf("lock after the last DC load: %zu cases, min %.0f, max %.0f cycles\n", lock_to_load.size(),
                lock_to_load.min(), lock_to_load.max());
  if (late_cases)
    std::printf("late DC load (d > e - %lld): %d cases, e - d from %lld, LISTEN at most %lld cycles past e + %lld "
                "and %lld past d + %lld\n",
                (long long)kLoadLead, late_cases, (long long)late_min, (long long)over_e, (long long)limits.listen,
                (long long)lead, (long long)limits.listen);
  std::map<std::string, int> bases;
  for (const Case &c : cases)
    if (c.produced && c.judged) bases[c.base_from]++;
  std::printf("bound base of the judged cases: e %d, d + %lld %d, h %d\n", bases["e"], (long long)kLoadLead,
              bases["d + 240"], bases["h"]);
  int residue = 0, residue_missed = 0;
  for (const Case &c : cases)
    if (c.produced && c.residue) {
      residue++;
      residue_missed += !c.listen_ok || !c.ignore_ok;
    }
  std::printf("bound not judged on %d cases, the noise at the ADC port at or above the loss level\n", unjudged);
  std::printf("loss power above the loss level with the port noise below it on %d cases, %d of them past a bound\n",
              residue, residue_missed);
  figure("loss_dc_sweep_bound_missed_cases", missed, "<=", 0, "");
  return fail_if_errors(env);
}

// LOSS AFTER A LATE DC LOAD
// The lock comes at least 256 cycles after d, the first cycle the estimate of the last
// acquisition is subtracted, so a cut after the lock never falls within 240 cycles after d. Here
// strong legacy PPDUs with no report are cut at e = d + delta before or after the lock, delta from
// -64 to 320 cycles, d taken from the fine write. A PPDU still locked is lost in OFDM_SIG, and one
// that is not goes to IGNORE at the watchdog. The LISTEN bound runs from the latest of e, d + 240
// and h, the entry to OFDM_SIG or IGNORE.
std::string test_loss_dc_late_load(Env &env, Args &args) {
  const Limits limits = reset_limits();
  const int count = args.packets > 0 ? args.packets : 48;
  trace_readings = args.number("trace", 0) != 0;
  const Group groups[] = {{0, 0, 0, 0xF, true}, {1, 2, 1, 0xF, true}};
  Probe probe;
  install_probe(env, probe);
  ProbeHooks hooks{env};
  if (!kModelLoss)
    env.check.error("noise-alone loss power not checked: the reference model gives no loss power");
  std::vector<Case> cases;
  Range to_listen;
  for (int g = 0; g < 2; g++) {
    const Group &group = groups[g];
    env.channel = OperatingChannel();
    env.channel.bw = group.bw;
    env.channel.primary = group.primary;
    env.active_chains = 4;
    bring_up(env, [&] { env.write("MODE", directed_mode(group.bw, group.band, group.primary, 0, group.mask)); });
    note("group %d: %s", g, group_name(group).c_str());
    for (int k = g; k < count; k += 2) {
      Case c;
      c.group = g;
      c.index = k;
      c.zone = AFTER_LOCK;
      c.dbm = env.gen.uniform(-22, -15);
      c.noise_dbm = env.gen.pick(0, 1) ? -95.0 : -105.0;
      env.rfic.nf_db = c.noise_dbm - (-174.0 + 10.0 * std::log10(20e6));
      env.rfic.dc_max_lsb = 0.0;
      const bool offset = env.gen.pick(0, 2) != 0;
      for (auto &chain : env.rfic.dc_rms_lsb)
        for (double &rail : chain) {
          rail = offset ? env.gen.uniform(4.0, 40.0) : 0.0;
          c.dc_rms = std::max(c.dc_rms, rail);
        }
      const int64_t delta = -64 + (int64_t)k * 384 / count + env.gen.pick(0, 7);
      if (!wait_quiet(env, us(6), us(400))) {
        env.check.error("case %d: not back in LISTEN before the case", k);
        break;
      }
      probe.begin();
      c.p = env.now() + us(2) + env.gen.pick(0, 319);
      auto ppdu = legacy(env, c.dbm, c.p, 2, true, env.gen.pick(0, group.bw));
      ppdu->reports.clear();
      env.demod.air.push_back(ppdu);
      env.transmit(ppdu->wave);
      const size_t packets_before = env.mac.packets.size();
      size_t strobes = env.strobes.size();
      int64_t fine = -1;
      env.run_until(
          [&] {
            for (; strobes < env.strobes.size(); strobes++)
              if (env.state() == ST_FINE) fine = env.strobes[strobes].cycle;
            return fine >= 0 && env.now() >= fine + limits.settle + limits.acq + 1 + delta;
          },
          c.p + us(12) - env.now());
      if (fine < 0) {
        env.check.error("case %d: no fine write", k);
        env.stop_waves(env.now());
        probe.active = false;
        continue;
      }
      c.e = env.now();
      env.stop_waves(c.e + 1);
      env.run_until([&] {
        const int state = env.state();
        return state == ST_OFDM_SIG || state == ST_IGNORE || state == ST_LISTEN || state == ST_INIT;
      }, us(40));
      const int after = env.state();
      c.lock = after == ST_OFDM_SIG ? env.trace.back().cycle : -1;
      c.load = last_load(env, probe, limits, c.p - 64, &c.last_write);
      set_bounds(limits, c, group.dc_en, probe.hold_entry);
      follow(env, probe, limits, c, packets_before, -1);
      cases.push_back(c);
      if (c.init_write >= 0 && c.listen_hi >= 0)
        to_listen.meet(c.listen_lo + 1 - c.init_write, c.listen_hi - c.init_write);
      note("case %d %.1f dBm %d MHz, noise %.0f dBm, offset %s: fine write p + %lld, e = d %+lld, %s, LISTEN (%lld, "
           "%lld] after e, (%lld, %lld] after d, bound base %s (LISTEN read %s), noise loss peak %.2f dBm, port noise "
           "%.1f dBm%s",
           k, c.dbm, 20 << ppdu->spec.bw, c.noise_dbm,
           c.dc_rms > 0 ? (std::to_string((int)std::lround(c.dc_rms)) + " LSB rms max").c_str() : "none",
           (long long)(fine - c.p), (long long)(c.e - c.load),
           after == ST_OFDM_SIG ? ("locked at d + " + std::to_string(c.lock - c.load)).c_str()
                                : after == ST_IGNORE ? "IGNORE" : state_name(after),
           (long long)(c.listen_lo - c.e), (long long)(c.listen_hi - c.e), (long long)(c.listen_lo - c.load),
           (long long)(c.listen_hi - c.load),
           c.base_from,
           state_name(c.listen_read), c.noise_peak == INT_MIN ? NAN : c.noise_peak / 4.0, c.port_dbm,
           c.residue ? " (the loss power reads the block's own offset residue)" : "");
      if (c.load < 0) env.check.error("case %d: the acquisition of the fine write was abandoned", k);
      if (!c.judged) {
        note("case %d: bound not judged, the noise alone reads %.2f dBm, %.1f dBm at the ADC port", k,
             c.noise_peak / 4.0, c.port_dbm);
        continue;
      }
      if (!c.listen_ok)
        env.check.error("case %d: LISTEN after the bound, e = d %+lld, %s, LISTEN after d (%lld, %lld], bound d + %lld%s", k,
                        (long long)(c.e - c.load),
                        c.lock >= 0 ? ("lock at d + " + std::to_string(c.lock - c.load)).c_str() : "no lock",
                        (long long)(c.listen_lo - c.load), (long long)(c.listen_hi - c.load),
                        (long long)(c.listen_bound - c.load),
                        c.residue ? ", the loss power reads the block's own offset residue" : "");
      if (c.started) env.check.error("case %d: rx_start with no report", k);
    }
  }

  // LATE-LOAD FIGURES
  const bool exact = to_listen.exact();
  note("LISTEN entry from the INIT write: [%lld, %lld] cycles", (long long)to_listen.lo, (long long)to_listen.hi);
  int64_t over_e = LLONG_MIN, lead = LLONG_MIN, lead_near = LLONG_MIN, from_lock = LLONG_MIN;
  int late_locked = 0, missed = 0, past_e = 0, past_d = 0, past_bound = 0, near = 0;
  for (const Case &c : cases) {
    if (c.init_write < 0 || !c.judged) continue;
    const int64_t entry = exact ? c.init_write + to_listen.lo : c.listen_hi;
    missed += !c.listen_ok;
    if (c.lock < 0 || !c.late || c.residue) continue;
    late_locked++;
    past_e += entry > c.e + limits.listen;
    past_d += entry > c.load + kLoadLead + limits.listen;
    past_bound += entry > c.listen_bound;
    over_e = std::max(over_e, entry - (c.e + limits.listen));
    lead = std::max(lead, entry - (c.load + limits.listen));
    from_lock = std::max(from_lock, entry - c.lock);
    if (c.lock <= c.load + 320) {
      near++;
      lead_near = std::max(lead_near, entry - (c.load + limits.listen));
    }
  }
  std::printf("locked after a cut with d > e - %lld, noise below the loss level: %d cases. LISTEN past e + %lld on %d "
              "(at most %lld cycles), past d + %lld + %lld on %d, past the bound from the latest of e, d + %lld and h on "
              "%d; LISTEN - d - %lld at most %lld (%lld on the %d with the lock by d + 320), LISTEN - lock at most "
              "%lld%s\n",
              (long long)kLoadLead, late_locked, (long long)limits.listen, past_e, (long long)over_e,
              (long long)kLoadLead, (long long)limits.listen, past_d, (long long)kLoadLead, past_bound,
              (long long)limits.listen, (long long)lead,
              (long long)lead_near, near, (long long)from_lock, exact ? "" : " (poll resolution)");
  if (!late_locked) env.check.error("no locked case with the last DC load later than e - %lld", (long long)kLoadLead);
  figure("loss_dc_late_load_bound_missed_cases", missed, "<=", 0, "");
  return fail_if_errors(env);
}

// LOSS AFTER A STRONG PPDU WITH THE ADC PORT AT ZERO
// Strong legacy PPDUs (-20 to -15 dBm) with no RFIC offset and no report, cut 300 to 2,000
// cycles after the lock, and from e + 1 the thermal noise is off, so every ADC word after e is 0
// and the noise alone reads nothing at the port. What the loss power reads then is the DC loop's
// own subtraction of the estimate it acquired on packet samples. DC_EN 0 is the control.
std::string test_loss_dc_residue(Env &env, Args &args) {
  const Limits limits = reset_limits();
  trace_readings = args.number("trace", 0) != 0;
  const int per_group = args.packets > 0 ? args.packets : 8;
  const Group groups[] = {{0, 0, 0, 0xF, true}, {1, 2, 1, 0xF, true}, {1, 1, 0, 0x1, true}, {0, 0, 0, 0xF, false}};
  Probe probe;
  install_probe(env, probe);
  ProbeHooks hooks{env};
  if (!kModelLoss)
    env.check.error("noise-alone loss power not checked: the reference model gives no loss power");
  int missed[2] = {}, cases[2] = {};
  for (const Group &group : groups) {
    env.channel = OperatingChannel();
    env.channel.bw = group.bw;
    env.channel.primary = group.primary;
    env.active_chains = __builtin_popcount((unsigned)group.mask);
    probe.mask = group.mask;
    env.rfic.dc_max_lsb = 0.0;
    for (auto &chain : env.rfic.dc_rms_lsb)
      for (double &rail : chain) rail = 0.0;
    env.rfic.nf_db = -95.0 - (-174.0 + 10.0 * std::log10(20e6));
    bring_up(env, [&] {
      env.write("MODE", directed_mode(group.bw, group.band, group.primary, 0, group.mask));
      if (!group.dc_en) env.write_field("ADC", "DC_EN", 0);
    });
    note("%s", group_name(group).c_str());
    const int count = group.dc_en ? per_group : per_group / 2;
    for (int i = 0; i < count; i++) {
      Case c;
      c.zone = AFTER_LOCK;
      c.index = i;
      c.dbm = env.gen.uniform(-20, -15);
      c.noise_dbm = -95.0;
      if (!wait_quiet(env, us(6), us(400))) {
        env.check.error("%s, PPDU %d: not back in LISTEN before it", group_name(group).c_str(), i);
        break;
      }
      probe.begin();
      c.p = env.now() + us(2) + env.gen.pick(0, 319);
      auto ppdu = legacy(env, c.dbm, c.p, 2, true, env.gen.pick(0, group.bw));
      ppdu->reports.clear();
      env.demod.air.push_back(ppdu);
      env.transmit(ppdu->wave);
      const size_t packets_before = env.mac.packets.size();
      env.run_until([&] { return env.state() == ST_OFDM_SIG; }, c.p + us(12) - env.now());
      if (env.state() != ST_OFDM_SIG) {
        env.check.error("%s, PPDU %d at %.1f dBm: not locked", group_name(group).c_str(), i, c.dbm);
        env.stop_waves(env.now());
        probe.active = false;
        continue;
      }
      c.lock = env.trace.back().cycle;
      c.load = last_load(env, probe, limits, c.p - 64, &c.last_write);
      if (!group.dc_en) c.load = -1;
      c.e = c.lock + env.gen.pick(300, 2000);
      env.stop_waves(c.e + 1);
      set_bounds(limits, c, group.dc_en, probe.hold_entry);
      env.run_until([&] { return env.now() > c.e; }, c.e + 1 - env.now() + 1);
      env.noise = false;
      std::string fractions;
      if (env.scoreboard && env.scoreboard->ready())
        for (int chain = 0; chain < 4; chain++)
          if ((group.mask >> chain) & 1)
            for (int rail = 0; rail < 2; rail++) {
              char text[16];
              std::snprintf(text, sizeof text, " %.3f",
                            env.scoreboard->model().dc_accumulator(chain, rail) / 65536.0);
              fractions += text;
            }
      follow(env, probe, limits, c, packets_before, ST_OFDM_SIG);
      env.noise = true;
      cases[group.dc_en]++;
      note("%s, PPDU %d at %.1f dBm: e lock + %lld, estimates (LSB)%s, loss power of the zero port up to %.2f dBm, "
           "port %.1f dBm, LISTEN (%lld, %lld] after e, bound %lld, read %s",
           group_name(group).c_str(), i, c.dbm, (long long)(c.e - c.lock), fractions.c_str(),
           c.noise_peak == INT_MIN ? NAN : c.noise_peak / 4.0, c.port_dbm, (long long)(c.listen_lo - c.e),
           (long long)(c.listen_hi - c.e), (long long)limits.listen, state_name(c.listen_read));
      if (!c.produced) env.check.error("PPDU %d: not in OFDM_SIG at e", i);
      if (c.port_dbm >= limits.loss_thresh / 4.0)
        env.check.error("PPDU %d: the ADC port is not quiet after e (%.1f dBm)", i, c.port_dbm);
      if (!c.listen_ok) {
        missed[group.dc_en]++;
        env.check.error("%s, PPDU %d at %.1f dBm: LISTEN after the bound, the loss power of the zero port reads "
                        "%.2f dBm", group_name(group).c_str(), i, c.dbm, c.noise_peak / 4.0);
      }
    }
  }
  std::printf("LISTEN past the bound with the port at zero: DC_EN 1 %d of %d, DC_EN 0 %d of %d\n", missed[1], cases[1],
              missed[0], cases[0]);
  figure("loss_dc_residue_bound_missed_cases", missed[0] + missed[1], "<=", 0, "");
  return fail_if_errors(env);
}

// CCA ED AFTER A DC ACQUISITION ON PACKET SAMPLES
// Four chains at 20 MHz, reset registers, each PPDU from reset. With the toggle CTRL.ENABLE is
// cleared about 170 cycles after the PPDU start and set again about 1,000 cycles later, so the
// PPDU is acquired again late and its DC acquisitions take L-LTF or data samples. A cut PPDU
// ends in loss at the held gain, the others at their reported end or in IGNORE. The ED bit of the
// primary must be idle within one long window of e, the last sample (interface specification,
// Energy detect).
std::string test_ed_after_acq(Env &env, Args &args) {
  struct Plan {
    const char *name;
    double dbm;
    bool toggle, dsss, cut;
  };
  const Plan plans[] = {
      {"legacy, ENABLE toggled", -59.7, true, false, false}, {"legacy, ENABLE toggled", -40.0, true, false, false},
      {"legacy cut in its data, ENABLE toggled", -40.0, true, false, true},
      {"legacy cut in its data", -40.0, false, false, true}, {"DSSS", -40.0, false, true, false},
      {"DSSS cut after its header", -40.0, false, true, true},
  };
  const int repeats = args.packets > 0 ? args.packets : 4;
  const int64_t window = (int64_t)std::max(reset_field("WINDOW", "LONG_WIN"), 12) * 32;
  int late = 0, index = 0;
  for (const Plan &plan : plans)
    for (int repeat = 0; repeat < repeats; repeat++, index++) {
      bring_up(env);
      const int64_t p = env.now() + us(2) + env.gen.pick(0, 319);
      std::shared_ptr<Ppdu> ppdu;
      if (plan.dsss) {
        PpduSpec spec;
        spec.format = FMT_DSSS;
        spec.power_dbm = plan.dbm;
        spec.data_symbols = 8;
        ppdu = std::make_shared<Ppdu>(env.gen.dsss(spec, env.channel, p));
      } else {
        ppdu = legacy(env, plan.dbm, p, 10, true);
      }
      int64_t e = ppdu->end - 1;
      if (plan.cut) {
        e = ppdu->reports.back().end + LATENCY + env.demod.decode_latency + env.gen.pick(2000, 4000);
        for (auto &chain : ppdu->wave.chain) chain.resize((size_t)(e + 1 - ppdu->start));
        ppdu->end += 20000;
      }
      const size_t packets_before = env.mac.packets.size();
      env.transmit(ppdu);
      if (plan.toggle) {
        env.run_until([&] { return env.now() >= p + 164; }, us(10));
        env.enable(false);
        env.run_until([&] { return env.now() >= p + 1164; }, us(10));
        env.enable(true);
      }
      std::string states;
      int last_state = -1;
      env.run_until(
          [&] {
            if (env.state() != last_state) {
              last_state = env.state();
              states += std::string(state_name(last_state)) + "@" + std::to_string(env.now() - p) + " ";
            }
            return env.now() >= e;
          },
          e - env.now() + 1);
      double residual = 0;
      if (env.scoreboard && env.scoreboard->ready())
        for (int c = 0; c < 4; c++)
          for (int r = 0; r < 2; r++) {
            const double offset = r ? env.rfic.dc(c, e).imag() : env.rfic.dc(c, e).real();
            const double estimate = env.scoreboard->model().dc_accumulator(c, r) / 65536.0;
            residual = std::max(residual, std::fabs(offset - estimate));
          }
      const size_t cca_before = env.mac.cca.size();
      const int busy_at_e = env.mac.cca_bitmap & 1;
      env.run(us(12));
      const uint32_t ed_power = env.read("ED_POWER0") & 0xfff;
      int64_t idle = -1;
      for (size_t k = cca_before; k < env.mac.cca.size(); k++)
        if (!(env.mac.cca[k].bitmap & 1)) {
          idle = env.mac.cca[k].cycle;
          break;
        }
      int64_t init = -1;
      for (const Strobe &strobe : env.strobes)
        if (strobe.cycle > e) {
          init = strobe.cycle;
          break;
        }
      int reason = -1;
      for (size_t k = packets_before; k < env.mac.packets.size(); k++) reason = env.mac.packets[k].reason;
      note("PPDU %d, %s at %.1f dBm: states %s| largest DC residual at e %.1f LSB, ED %s at e, idle at e + %lld "
           "(window %lld), INIT write e + %lld, rx_end reason %d, ED_POWER0 %.2f dBm 12 us after e",
           index, plan.name, plan.dbm, states.c_str(), residual, busy_at_e ? "busy" : "idle",
           idle < 0 ? -1LL : (long long)(idle - e), (long long)window, init < 0 ? -1LL : (long long)(init - e), reason,
           (int)(int16_t)(ed_power << 4) / 16 / 4.0);
      if (busy_at_e && (idle < 0 || idle > e + window)) {
        late++;
        env.check.error("PPDU %d, %s at %.1f dBm: ED idle %lld cycles after e, later than one long window (%lld)",
                        index, plan.name, plan.dbm, idle < 0 ? -1LL : (long long)(idle - e), (long long)window);
      }
    }
  figure("ed_after_acq_late_idle_packets", late, "<=", 0, "");
  return fail_if_errors(env);
}

TestRegistrar late_load("recv-loss-dc-late-load", 6000000, test_loss_dc_late_load);
TestRegistrar ed_after("recv-ed-after-acq", 4000000, test_ed_after_acq);
TestRegistrar residue("recv-loss-dc-residue", 3000000, test_loss_dc_residue);
TestRegistrar sweep("recv-loss-dc-sweep", 12000000, test_loss_dc_sweep);

}  // namespace
