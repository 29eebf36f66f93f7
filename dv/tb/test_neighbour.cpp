#include <memory>
#include <string>

#include "tests.h"

namespace {

uint32_t neighbour_mode(int bw, int primary) {
  uint32_t mode = reg("MODE").reset_value();
  mode = field_insert("MODE", "BW", mode, bw);
  mode = field_insert("MODE", "BAND", mode, 1);
  mode = field_insert("MODE", "PRIMARY", mode, primary);
  return mode;
}

// A legacy packet on every other subchannel in turn, at every level. None may
// lock, set PD or count a primary DETECT or RISE.
std::string run_neighbours(Env &env, int bw, int primary) {
  const double levels[] = {-82.0, -72.0, -62.0, -52.0, -42.0, -32.0, -20.0};
  // ED_THRESH is 12-bit two's complement in 0.25 dB
  int ed_raw = static_cast<int>(field_value("CCA_ED", "ED_THRESH", reg("CCA_ED").reset_value()));
  const double ed_thresh = (ed_raw >= 2048 ? ed_raw - 4096 : ed_raw) / 4.0;
  env.channel.bw = bw;
  bring_up(env, [&] { env.write("MODE", neighbour_mode(bw, primary)); });
  int packets = 0, ed_missing = 0;
  for (int sub = 0; sub < (1 << bw); sub++) {
    if (sub == primary) continue;
    for (double dbm : levels) {
      if (!wait_quiet(env, us(5), us(600))) {
        env.check.error("W=%d sub %d %.0f dBm: no quiet LISTEN before the packet, state %s", 20 << bw, sub, dbm,
                        state_name(env.state()));
        return fail_if_errors(env);
      }
      PpduSpec spec;
      spec.power_dbm = dbm;
      spec.data_symbols = 6;
      spec.subchannel = sub;
      auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, env.now() + us(2)));
      size_t from = env.trace.size(), locks = env.enables.size();
      uint32_t detects = env.counter(CNT_DETECT), rises = env.counter(CNT_RISE);
      env.transmit(ppdu);
      bool ed = false;
      env.run_until([&] {
        if (env.now() > ppdu->start && env.now() < ppdu->end + us(4)) ed |= (env.dut->cca_ed_bitmap >> sub) & 1;
        return env.now() > ppdu->start + us(20);
      }, us(600));
      uint32_t p20_word = env.read("P20_POWER");
      int p20_raw = static_cast<int>(field_value("P20_POWER", "P20_DBM", p20_word));
      double p20 = (p20_raw >= 2048 ? p20_raw - 4096 : p20_raw) / 4.0;
      env.run_until([&] {
        if (env.now() > ppdu->start && env.now() < ppdu->end + us(4)) ed |= (env.dut->cca_ed_bitmap >> sub) & 1;
        return env.now() > ppdu->end + us(10);
      }, us(600));
      int pd = 0, last_state = -1;
      std::string states;
      for (size_t i = from; i < env.trace.size(); i++) {
        pd |= (env.trace[i].value >> 12) & 1;
        int state = env.trace[i].value & 15;
        if (state != last_state && states.size() < 300)
          states += std::to_string((env.trace[i].cycle - ppdu->start) / 320.0).substr(0, 5) + "us:" + state_name(state) + " ";
        last_state = state;
      }
      uint32_t detect_inc = env.counter(CNT_DETECT) - detects, rise_inc = env.counter(CNT_RISE) - rises;
      size_t lock_inc = env.enables.size() - locks;
      note("W=%d primary %d sub %d %.0f dBm: DETECT +%u RISE +%u locks %zu PD %d ED %d, primary %.2f dBm 20 us in;"
           " states %s", 20 << bw, primary, sub, dbm, detect_inc, rise_inc, lock_inc, pd, ed, p20, states.c_str());
      if (lock_inc) env.check.error("W=%d sub %d %.0f dBm: lock on a neighbour-only packet", 20 << bw, sub, dbm);
      if (pd) env.check.error("W=%d sub %d %.0f dBm: PD busy on the primary", 20 << bw, sub, dbm);
      if (detect_inc || rise_inc)
        env.check.error("W=%d sub %d %.0f dBm: primary DETECT +%u RISE +%u", 20 << bw, sub, dbm, detect_inc, rise_inc);
      // a packet 3 dB over the ED threshold must show on its own subchannel, or it never reached the block
      if (dbm >= ed_thresh + 3.0 && !ed) {
        env.check.error("W=%d sub %d %.0f dBm: ED bit of the subchannel never set", 20 << bw, sub, dbm);
        ed_missing++;
      }
      packets++;
    }
  }
  note("%d packets, %d without their ED bit", packets, ed_missing);
  return fail_if_errors(env);
}

std::string test_neighbour_40(Env &env, Args &) { return run_neighbours(env, 1, 0); }
std::string test_neighbour_80(Env &env, Args &) { return run_neighbours(env, 2, 2); }
std::string test_neighbour_160(Env &env, Args &) { return run_neighbours(env, 3, 5); }

TestRegistrar r1("neighbour-40", 4000000, test_neighbour_40);
TestRegistrar r2("neighbour-80", 8000000, test_neighbour_80);
TestRegistrar r3("neighbour-160", 16000000, test_neighbour_160);

}  // namespace
