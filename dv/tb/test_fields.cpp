#include <map>

#include "tests.h"

namespace {

// GUARD, MARGIN, LOCK_TIME, DC_ACQ_LEN AND SAMPLES AWAY FROM THEIR RESET VALUES
// An ignored packet and a received VHT packet with its relock, both compared with the reference
// model on every port. The IGNORE exit uses IGN_DROP and CAP_MARGIN, the relock HIST_WAIT.
struct FieldValue {
  const char *reg_name;
  const char *field;
  uint32_t value;
};

const FieldValue kValues[] = {
    {"GUARD", "NBR_HOLD", 20},       {"GUARD", "NBR_QUIET", 6},       {"GUARD", "ONSET_WAIT", 3},
    {"GUARD", "RISE_WAIT", 90},      {"MARGIN", "ONSET_DROP", 40},    {"MARGIN", "IGN_DROP", 72},
    {"MARGIN", "CAP_MARGIN", 28},    {"LOCK_TIME", "DEADLINE", 2200}, {"LOCK_TIME", "HIST_WAIT", 200},
    {"DC_ACQ_LEN", "LOG2", 9},      {"SAMPLES", "FINE_WAIT", 12}, {"SAMPLES", "RIFS_WIN", 24},
    {"SAMPLES", "TMPL_MISS", 3},
};

std::string test_tuned_fields(Env &env, Args &) {
  bring_up(env, [&] {
    std::map<std::string, uint32_t> words;
    for (const FieldValue &entry : kValues) {
      if (!words.count(entry.reg_name)) words[entry.reg_name] = reg(entry.reg_name).reset_value();
      words[entry.reg_name] = field_insert(entry.reg_name, entry.field, words[entry.reg_name], entry.value);
    }
    for (const auto &word : words) env.write(word.first, word.second);
  });
  for (const FieldValue &entry : kValues) {
    const uint32_t active = field_value(entry.reg_name, entry.field, env.read(reg(entry.reg_name).addr + 0x200));
    if (active != entry.value)
      env.check.error("active %s.%s reads %u, written %u", entry.reg_name, entry.field, active, entry.value);
  }

  // IGNORED PACKET: L-SIG reported not ok
  uint32_t before[NUM_COUNTERS];
  env.counters(before);
  auto first = legacy(env, -72, env.now() + us(2), 4, false);
  first->reports[0].ok = false;
  env.transmit(first);
  if (!wait_state(env, [](int s) { return s == ST_IGNORE; }, us(60)))
    return fail_if_errors(env, "packet with a failed L-SIG never reached IGNORE");
  if (!wait_state(env, [](int s) { return s == ST_LISTEN; }, first->end - env.now() + us(40)))
    return fail_if_errors(env, "IGNORE not left after the ignored packet");
  note("IGNORE left to LISTEN by %lld, ignored packet ended at %lld", (long long)env.now(), (long long)first->end);
  if (env.counter(CNT_SIG_FAIL) != before[CNT_SIG_FAIL] + 1)
    env.check.error("SIG_FAIL counted %u times", env.counter(CNT_SIG_FAIL) - before[CNT_SIG_FAIL]);
  wait_quiet(env, us(6), us(200));

  // VHT PACKET WITH AN ON-TIME RELOCK
  env.demod.decode_latency = 960;
  PpduSpec spec;
  spec.format = FMT_VHT;
  spec.power_dbm = -66;
  spec.data_symbols = 6;
  auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, env.now() + us(2)));
  const uint32_t late = env.counter(CNT_LATE_RELOCK);
  PacketResult result = receive(env, ppdu, us(10));
  if (!result.rx) return fail_if_errors(env, "VHT packet not locked");
  note("VHT packet locked after %.2f us", result.lock_us);
  if (!result.rx_start || result.reason != 0) env.check.error("VHT packet without a normal rx_start and rx_end");
  if (env.counter(CNT_LATE_RELOCK) != late) env.check.error("on-time relock counted as late");
  return fail_if_errors(env);
}

TestRegistrar t0("dir-tuned-fields", 1500000, test_tuned_fields);

}  // namespace
