#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>

#include "directed.h"
#include "tests.h"

using directed::directed_mode;

namespace {

const double LOCK_LIMIT_US = 4.8;
const double DSSS_LIMIT_US = 23.0;
const double RMS_LIMIT_DB = 1.5;
const double TARGET_DBFS = -15.0;  // TA default, -60 in 0.25 dB

int packets_of(const Args &args, int fallback) { return args.packets > 0 ? args.packets : fallback; }
bool mine(const Args &args, int index) { return index % args.shards == args.shard; }

std::string finish(Env &env, Args &args, std::vector<std::string> &records, const MergeBody &merge) {
  std::string reason = fail_if_errors(env);
  if (!reason.empty()) return reason;
  if (args.shards > 1) return "";
  return merge(records, args);
}

// USE CASE 1: OFDM LOCK
// Record: lock <group> <index> <dBm total> <lock us> <worst RMS dB> <CFO Hz> <PPDU MHz> <primary> <start DC dB>
// <offset at lock dB>
std::string lock_merge(const std::vector<std::string> &records, Args &args) {
  Stats range, at_minus10, at_plus5, rms, dc_range, dc_m10, offset;
  int rms_bad = 0, locked = 0, rms_checked = 0;
  std::map<int, Stats> by_width;
  std::vector<std::string> misses;
  for (const auto &line : records) {
    auto w = split(line);
    if (w.size() < 6 || w[0] != "lock") continue;
    const std::string group = w[1];
    double lock = std::stod(w[4]), worst = std::stod(w[5]);
    double value = lock < 0 ? 1e9 : lock;
    const std::string where = w.size() >= 9 ? ", " + w[7] + " MHz PPDU, primary " + w[8] : "";
    if (group == "range") range.add(value);
    if (group == "m10") at_minus10.add(value);
    if (group == "p5") at_plus5.add(value);
    if (group == "range" && w.size() >= 9) by_width[std::stoi(w[7])].add(value);
    if (lock < 0 || lock > LOCK_LIMIT_US)
      misses.push_back(group + " packet " + w[2] + " at " + w[3] + " dBm" + where + ": " +
                       (lock < 0 ? "no lock" : w[4] + " us"));
    if (lock >= 0 && group != "p5") {
      locked++;
      if (worst < 90) {
        rms_checked++;
        rms.add(worst);
        if (worst > RMS_LIMIT_DB) {
          rms_bad++;
          misses.push_back(group + " packet " + w[2] + " at " + w[3] + " dBm" + where + ": post-lock RMS error " +
                           w[5] + " dB");
        }
      }
    }
    if (lock >= 0 && group != "p5" && w.size() >= 10 && std::stod(w[9]) < 90)
      (group == "m10" ? dc_m10 : dc_range).add(std::stod(w[9]));
    if (lock >= 0 && group != "p5" && w.size() >= 11 && std::stod(w[10]) < 90) offset.add(std::stod(w[10]));
  }
  for (const auto &miss : misses) std::printf("MISS %s\n", miss.c_str());
  if (range.size() == 0) return "no lock records";
  bool ok = true;
  std::printf("operating width %d MHz\n", 20 << (int)args.number("bw", 0));
  std::printf("lock packets -82..-10 dBm total: %zu, locked %d\n", range.size(), locked);
  std::printf("lock time over the range: median %.2f us, 99%% %.2f us, max %.2f us\n", range.quantile(0.5),
              range.quantile(0.99), range.max());
  if (by_width.size() > 1)
    for (auto &entry : by_width)
      std::printf("  %3d MHz PPDUs: %zu, median %.2f us, max %.2f us, within 4.8 us %.3f\n", entry.first,
                  entry.second.size(), entry.second.quantile(0.5), entry.second.max(),
                  entry.second.fraction_at_most(LOCK_LIMIT_US));
  ok &= figure("lock_within_4.8us_fraction", range.fraction_at_most(LOCK_LIMIT_US), ">=", 0.99, "");
  if (at_minus10.size()) {
    std::printf("-10 dBm: %zu packets, median %.2f us, max %.2f us\n", at_minus10.size(), at_minus10.quantile(0.5),
                at_minus10.max());
    ok &= figure("lock_-10dBm_within_4.8us_fraction", at_minus10.fraction_at_most(LOCK_LIMIT_US), ">=", 0.99, "");
  }
  if (at_plus5.size())
    std::printf("+5 dBm (outside the acceptance range, reported only): %zu packets, median %.2f us, max %.2f us, "
                "within 4.8 us %.3f\n",
                at_plus5.size(), at_plus5.quantile(0.5), at_plus5.max(), at_plus5.fraction_at_most(LOCK_LIMIT_US));
  std::printf("post-lock ADC RMS error, worst chain per packet: %d packets, mean %.2f dB, max %.2f dB\n", rms_checked,
              rms.mean(), rms.max());
  if (dc_range.size())
    std::printf("p20 DC over 64 beats from START, worst chain: range mean %.1f dBc max %.1f dBc, -10 dBm mean %.1f dBc "
                "max %.1f dBc\n",
                dc_range.mean(), dc_range.max(), dc_m10.size() ? dc_m10.mean() : NAN, dc_m10.size() ? dc_m10.max() : NAN);
  if (offset.size())
    std::printf("residual DC offset at the lock relative to TA, worst chain: mean %.1f dBc, max %.1f dBc\n",
                offset.mean(), offset.max());
  ok &= figure("post_lock_rms_outside_1.5dB_packets", rms_bad, "<=", 0, "");
  return ok ? "" : "lock figures missed, see FIGURE and MISS lines";
}

double post_lock_rms(Env &env, const PacketResult &result) {
  int64_t from = std::max(result.rx->t0, result.ppdu->start + us(8));
  int64_t to = result.ppdu->start + us(20);
  if (to - from < us(4)) return 99;
  double worst = 0;
  for (int c = 0; c < env.active_chains; c++)
    worst = std::max(worst, std::fabs(env.adc_power_db(c, from, to) - TARGET_DBFS));
  return worst;
}

// DC on the p20 stream over the first 64 beats from START, worst active chain, in dB below the lane power
double start_dc_dbc(Env &env, const std::vector<Beat> &beats) {
  size_t first = 0;
  while (first < beats.size() && !beats[first].start) first++;
  if (first + 64 > beats.size()) return 99;
  double worst = -99;
  for (int c = 0; c < env.active_chains; c++) {
    double i_sum = 0, q_sum = 0, power = 0;
    for (size_t n = first; n < first + 64; n++) {
      double i = (int16_t)(beats[n].lane[c] & 0xffff), q = (int16_t)(beats[n].lane[c] >> 16);
      i_sum += i;
      q_sum += q;
      power += i * i + q * q;
    }
    if (power <= 0) continue;
    double dc = (i_sum * i_sum + q_sum * q_sum) / 64.0 / power;
    worst = std::max(worst, 10.0 * std::log10(std::max(dc, 1e-12)));
  }
  return worst;
}

// Every level is the total PPDU power at the antenna. Above 20 MHz (--bw=1..3,
// 5 GHz) each packet draws the primary, swapping to it when it changes, and the
// PPDU width from 20 MHz up to the operating width. At 20 MHz nothing more is
// drawn, so the seeds give the packets they always gave.
std::string test_lock(Env &env, Args &args) {
  std::vector<std::string> records;
  const int packets = packets_of(args, 200);
  const int fixed = (int)args.number("fixed", 10);
  const int bw = (int)args.number("bw", 0);
  // --dc_off=1 runs the same packets with the DC-offset loop off, --dc_acq=0 with the acquisition off,
  // --peaks=K with OFDM.PEAKS = K, --cfo=HZ with that CFO on every packet instead of a random one
  const bool dc_off = args.number("dc_off", 0) > 0;
  const bool acq_off = args.number("dc_acq", 1) == 0;
  const int peaks = (int)args.number("peaks", 0);
  const bool fixed_cfo = !std::isnan(args.number("cfo", NAN));
  const double cfo = args.number("cfo", 0);
  auto configure_writes = [&](int primary) {
    if (bw > 0) env.write("MODE", directed_mode(bw, 1, primary));
    if (dc_off) env.write_field("ADC", "DC_EN", 0);
    if (acq_off) env.write_field("ADC", "DC_ACQ", 0);
    if (peaks) env.write_field("OFDM", "PEAKS", peaks);
  };
  if (bw > 0 || dc_off || acq_off || peaks)
    bring_up(env, [&] { configure_writes(0); });
  else
    bring_up(env);
  env.channel.bw = bw;
  env.channel.primary = 0;
  StreamMonitor &p20 = env.demod.streams[0];
  struct Case { const char *group; int count; double lo, hi; } cases[] = {
      {"range", packets, args.number("lo", -82), args.number("hi", -10)}, {"m10", fixed, -10, -10}, {"p5", fixed, 5, 5}};
  int index = 0;
  for (const Case &c : cases) {
    for (int i = 0; i < c.count; i++, index++) {
      if (!mine(args, index)) continue;
      int64_t quiet = us(6);
      int width = 0;
      if (bw > 0) {
        const int primary = env.gen.pick(0, (1 << bw) - 1);
        width = env.gen.pick(0, bw);
        if (primary != env.channel.primary) {
          if (!env.configure([&] { configure_writes(primary); })) break;
          env.channel.primary = primary;
          quiet = 2560 + us(5);  // flush after the swap, then the rise history
        }
      }
      if (!wait_quiet(env, quiet, us(300))) {
        env.check.error("machine not back in LISTEN before packet %d (state %s)", index, state_name(env.state()));
        break;
      }
      double dbm = c.lo == c.hi ? c.lo : env.gen.uniform(c.lo, c.hi);
      auto ppdu = legacy(env, dbm, env.now() + us(1) + env.gen.pick(0, 319), 2, true, width);
      if (fixed_cfo) {
        // the wave is made again with the given CFO
        PpduSpec spec = ppdu->spec;
        spec.channel.cfo_hz = cfo;
        ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, ppdu->start));
      }
      p20.keep = true;
      p20.history.clear();
      // residual offset of every chain (RFIC offset less the model's estimate) from the PPDU start
      std::vector<double> residual;
      auto track = [&] {
        if (!env.scoreboard || !env.scoreboard->ready() || env.now() < ppdu->start) return;
        double worst_lsb2 = 0;
        for (int ch = 0; ch < env.active_chains; ch++) {
          std::complex<double> estimate((double)env.scoreboard->model().dc_accumulator(ch, 0) / 65536.0,
                                        (double)env.scoreboard->model().dc_accumulator(ch, 1) / 65536.0);
          worst_lsb2 = std::max(worst_lsb2, std::norm(env.rfic.dc(ch, env.now()) - estimate));
        }
        residual.push_back(worst_lsb2);
      };
      PacketResult result = receive(env, ppdu, us(8), track);
      p20.keep = false;
      double worst = result.rx ? post_lock_rms(env, result) : 99;
      double dc = result.rx ? start_dc_dbc(env, p20.history) : 99;
      p20.history.clear();
      // at the lock, in dB relative to the target level
      double offset_dbc = 99;
      if (result.rx && result.rx->t0 >= ppdu->start && result.rx->t0 - ppdu->start < (int64_t)residual.size())
        offset_dbc = 10.0 * std::log10(std::max(residual[result.rx->t0 - ppdu->start], 1e-6) / 4194304.0) - TARGET_DBFS;
      char line[256];
      std::snprintf(line, sizeof line, "lock %s %d %.2f %.3f %.2f %.0f %d %d %.1f %.1f", c.group, index, dbm,
                    result.lock_us, worst, ppdu->spec.channel.cfo_hz, 20 << width, env.channel.primary, dc, offset_dbc);
      record(records, line);
    }
  }
  return finish(env, args, records, lock_merge);
}

// STRONG 160 MHZ PPDU
// A non-HT duplicate over the whole 160 MHz channel at -10 dBm in every 20 MHz
// part, -1 dBm in total, is above the range of use case 1. Like the +5 dBm
// burst it is a strong-signal case, taken from a fresh reset on three
// primaries, with its own bound in the specification (6.3 us at the reset
// settle count).
std::string test_lock_strong(Env &env, Args &args) {
  const int bw = (int)args.number("bw", 3);
  const double part_dbm = args.number("dbm", -10);
  const int subs = 1 << bw;
  const int primaries[] = {0, subs / 2 - 1, subs - 1};
  for (int primary : primaries) {
    env.channel.bw = bw;
    env.channel.primary = primary;
    bring_up(env, [&] { env.write("MODE", directed_mode(bw, 1, primary)); });
    PpduSpec spec;
    spec.bw = bw;
    spec.sub_dbm.assign(subs, part_dbm);
    spec.channel.taps = 4;
    spec.channel.spread_ns = 40;
    spec.channel.tap_spacing_ns = 25;
    spec.channel.cfo_hz = env.gen.uniform(-100e3, 100e3);
    auto ppdu = std::make_shared<Ppdu>(env.gen.ofdm(spec, env.channel, env.now() + us(2) + env.gen.pick(0, 319)));
    const size_t strobes = env.strobes.size();
    PacketResult result = receive(env, ppdu, us(10));

    std::string writes;
    for (size_t i = strobes; i < env.strobes.size(); i++) {
      const Strobe &strobe = env.strobes[i];
      if (strobe.chain == 0 && strobe.cycle >= ppdu->start && result.rx && strobe.cycle <= result.rx->t0)
        writes += std::to_string(strobe.index) + "/" + std::to_string(strobe.lna) + " ";
    }
    const double total = 10.0 * std::log10(subs * dbm_to_mw(part_dbm));
    std::printf("CASE W=%d primary %d, %.1f dBm a part (%.1f dBm total): lock %.3f us, chain 0 writes (index/LNA) %s, "
                "rx_start %d reason %d\n",
                20 << bw, primary, part_dbm, total, result.lock_us, writes.c_str(), result.rx_start, result.reason);
    if (!result.rx) {
      env.check.error("primary %d: strong PPDU not locked", primary);
      continue;
    }
    figure("lock_strong_us", result.lock_us, "<=", 6.3, "us");
    if (result.lock_us > 6.3) env.check.error("primary %d: strong PPDU locked at %.3f us, past 6.3 us", primary, result.lock_us);
    if (!result.rx_start || result.reason != 0)
      env.check.error("primary %d: no normal rx_start and rx_end on the strong PPDU", primary);
  }
  return fail_if_errors(env);
}

// USE CASE 2: DSSS
std::string dsss_merge(const std::vector<std::string> &records, Args &) {
  Stats lock;
  std::vector<std::string> misses;
  int normal = 0, total = 0;
  for (const auto &line : records) {
    auto w = split(line);
    if (w.size() < 5 || w[0] != "dsss") continue;
    total++;
    double value = std::stod(w[3]);
    lock.add(value < 0 ? 1e9 : value);
    if (value < 0 || value > DSSS_LIMIT_US) misses.push_back("packet " + w[1] + " at " + w[2] + " dBm: " + w[3] + " us");
    if (w[4] == "1") normal++;
    else misses.push_back("packet " + w[1] + " at " + w[2] + " dBm: no normal rx_start/rx_end");
  }
  for (const auto &miss : misses) std::printf("MISS %s\n", miss.c_str());
  if (!total) return "no DSSS records";
  std::printf("DSSS lock from SYNC start: %d packets, median %.2f us, max %.2f us\n", total, lock.quantile(0.5), lock.max());
  bool ok = figure("dsss_lock_within_23us_fraction", lock.fraction_at_most(DSSS_LIMIT_US), "==", 1.0, "");
  ok &= figure("dsss_normal_receptions", normal, "==", total, "");
  return ok ? "" : "DSSS figures missed";
}

// --lo and --hi bound the PPDU power, dBm
std::string test_dsss(Env &env, Args &args) {
  std::vector<std::string> records;
  const int packets = packets_of(args, 6);
  bring_up(env);
  for (int i = 0; i < packets; i++) {
    if (!mine(args, i)) continue;
    if (!wait_quiet(env, us(6), us(400))) {
      env.check.error("machine not back in LISTEN before DSSS packet %d", i);
      break;
    }
    PpduSpec spec;
    spec.format = FMT_DSSS;
    spec.power_dbm = env.gen.uniform(args.number("lo", -80), args.number("hi", -20));
    spec.data_symbols = 4;
    spec.channel.taps = 3;
    spec.channel.spread_ns = 30;
    spec.channel.cfo_hz = env.gen.uniform(-50e3, 50e3);
    auto ppdu = std::make_shared<Ppdu>(env.gen.dsss(spec, env.channel, env.now() + us(1)));
    PacketResult result = receive(env, ppdu, us(10));
    bool normal = result.rx_start && result.reason == 0;
    // tlast on the first beat at or after the PPDU end, on every stream
    for (auto &stream : env.demod.streams) {
      if (stream.receptions.empty()) continue;
      const auto &rx = stream.receptions.back();
      if (normal && rx.closed && (rx.last_ts < ppdu->end || rx.last_ts >= ppdu->end + stream.spacing) && !rx.last_gap)
        env.check.error("%s: DSSS tlast at TS %lld, PPDU end %lld", stream.name.c_str(), (long long)rx.last_ts,
                        (long long)ppdu->end);
    }
    char line[160];
    std::snprintf(line, sizeof line, "dsss %d %.1f %.3f %d", i, spec.power_dbm, result.lock_us, normal ? 1 : 0);
    record(records, line);
  }
  return finish(env, args, records, dsss_merge);
}

// DSSS in 5 GHz: IGNORE, counted once, back to INIT
std::string test_dsss_5g(Env &env, Args &) {
  bring_up(env, [&] { env.write("MODE", field_insert("MODE", "BAND", reg("MODE").reset_value(), 1)); });
  PpduSpec spec;
  spec.format = FMT_DSSS;
  spec.power_dbm = -72;
  spec.data_symbols = 100;  // 992 us on air
  auto ppdu = std::make_shared<Ppdu>(env.gen.dsss(spec, env.channel, env.now() + us(1)));
  size_t trace_from = env.trace.size();
  PacketResult result = receive(env, ppdu, us(30));
  if (result.rx) env.check.error("DSSS lock in 5 GHz at %.2f us", result.lock_us);
  if (lock_in(env, ppdu->start, ppdu->end, false)) env.check.error("OFDM lock on a DSSS packet in 5 GHz");
  if (result.rx_start) env.check.error("rx_start on a DSSS packet in 5 GHz");
  uint32_t count = env.counter(CNT_DSSS_5G);
  figure("dsss_5g_count", count, "==", 1, "");
  if (count != 1) env.check.error("DSSS_5G counted %u times for one long packet", count);
  bool ignore = false;
  int64_t ignore_at = -1, back_at = -1;
  for (size_t i = trace_from; i < env.trace.size(); i++) {
    int s = env.trace[i].value & 15;
    if (s == ST_IGNORE && !ignore) {
      ignore = true;
      ignore_at = env.trace[i].cycle;
    }
    if (ignore && s != ST_IGNORE && back_at < 0) back_at = env.trace[i].cycle;
  }
  if (!ignore) env.check.error("state never reached IGNORE");
  else note("IGNORE from %.1f us into the packet, left at %.1f us (PPDU ends at %.1f us)",
            (double)(ignore_at - ppdu->start) / CYCLES_PER_US, (double)(back_at - ppdu->start) / CYCLES_PER_US,
            (double)(ppdu->end - ppdu->start) / CYCLES_PER_US);
  if (ignore && back_at >= 0 && back_at < ppdu->end) env.check.error("IGNORE left while the DSSS signal was still on air");
  if (!wait_listen(env, us(50))) env.check.error("machine not back to LISTEN after the 5 GHz DSSS packet");
  return fail_if_errors(env);
}

// USE CASE 3: DETECT AND CLASSIFY AT 10 dB SNR
std::string detect_merge(const std::vector<std::string> &records, Args &) {
  int total = 0, good = 0;
  std::vector<std::string> misses;
  for (const auto &line : records) {
    auto w = split(line);
    if (w.size() < 5 || w[0] != "detect") continue;
    total++;
    if (w[4] == "ok") good++;
    else misses.push_back("packet " + w[1] + " " + w[2] + " at " + w[3] + " dBm: " + w[4]);
  }
  for (const auto &miss : misses) std::printf("MISS %s\n", miss.c_str());
  if (!total) return "no detection records";
  std::printf("detection at 10 dB SNR: %d packets, %d detected and typed correctly\n", total, good);
  return figure("detect_classify_fraction", (double)good / total, ">=", 0.99, "") ? "" : "detection figure missed";
}

// --mask=M commits MODE with chain mask M (20 MHz, 2.4 GHz, primary 0), the reset MODE otherwise
void bring_up_masked(Env &env, Args &args) {
  const int mask = (int)args.number("mask", 0xF);
  if (mask == 0xF) {
    bring_up(env);
    return;
  }
  note("chain mask 0x%X", mask);
  bring_up(env, [&] { env.write("MODE", directed_mode(0, 0, 0, 0, mask)); });
}

std::string test_detect(Env &env, Args &args) {
  std::vector<std::string> records;
  const int packets = packets_of(args, 100);
  const double dbm = noise_dbm_20mhz(env) + 10.0;
  note("noise %.2f dBm in 20 MHz, packets at %.2f dBm", noise_dbm_20mhz(env), dbm);
  bring_up_masked(env, args);
  for (int i = 0; i < packets; i++) {
    if (!mine(args, i)) continue;
    if (!wait_quiet(env, us(6), us(400))) {
      env.check.error("machine not back in LISTEN before packet %d", i);
      break;
    }
    bool dsss = i & 1;
    std::shared_ptr<Ppdu> ppdu;
    if (dsss) {
      // SYNC only, cut after 40 us: classification needs no more, and the run stays short
      PpduSpec spec;
      spec.format = FMT_DSSS;
      spec.power_dbm = dbm;
      spec.data_symbols = 0;
      ppdu = std::make_shared<Ppdu>(env.gen.dsss(spec, env.channel, env.now() + us(1) + env.gen.pick(0, 319)));
      for (auto &chain : ppdu->wave.chain) chain.resize(us(40));
      ppdu->end = ppdu->start + us(40);
      ppdu->reports.clear();
    } else {
      ppdu = legacy(env, dbm, env.now() + us(1) + env.gen.pick(0, 319), 2);
    }
    PacketResult result = receive(env, ppdu, us(10));
    const EnableReception *wrong = lock_in(env, ppdu->start - us(1), ppdu->end, !dsss);
    std::string verdict = "ok";
    if (!result.rx) verdict = wrong ? "typed-as-other" : "missed";
    else if (wrong && wrong->t0 < result.rx->t0) verdict = "typed-as-other-first";
    char line[160];
    std::snprintf(line, sizeof line, "detect %d %s %.2f %s", i, dsss ? "DSSS" : "OFDM", dbm, verdict.c_str());
    record(records, line);
  }
  return finish(env, args, records, detect_merge);
}

// NOISE ALONE: false triggers are detect and rise counter increments plus locks
// --mask and --bw set CHAIN_MASK and the operating width (5 GHz at 80 and 160 MHz), primary 0.
std::string noise_merge(const std::vector<std::string> &records, Args &args) {
  long cycles = 0, triggers = 0;
  for (const auto &line : records) {
    auto w = split(line);
    if (w.size() < 6 || w[0] != "noise") continue;
    cycles += std::stol(w[1]);
    triggers += std::stol(w[2]) + std::stol(w[3]) + std::stol(w[4]);
    std::printf("shard: %s cycles, detect %s, rise %s, locks %s, watchdog %s\n", w[1].c_str(), w[2].c_str(),
                w[3].c_str(), w[4].c_str(), w[5].c_str());
  }
  if (!cycles) return "no noise records";
  std::printf("noise alone: CHAIN_MASK 0x%X, %d MHz, %ld cycles, %ld false triggers\n",
              (int)args.number("mask", 15), 20 << (int)args.number("bw", 0), cycles, triggers);
  bool ok = figure("noise_cycles", cycles, ">=", 3.2e6, "cycles");
  ok &= figure("false_triggers", triggers, "<=", 5, "");
  return ok ? "" : "false-trigger figure missed";
}

std::string test_noise(Env &env, Args &args) {
  std::vector<std::string> records;
  const int64_t cycles = args.cycles > 0 ? args.cycles : 3200000 / args.shards;
  const int mask = (int)args.number("mask", 15);
  const int bw = (int)args.number("bw", 0);
  if (mask != 15 || bw != 0) {
    env.channel.bw = bw;
    bring_up(env, [&] { env.write("MODE", directed_mode(bw, bw >= 2, 0, 0, mask)); });
  } else {
    bring_up(env);
  }
  uint32_t before[NUM_COUNTERS];
  env.counters(before);
  size_t locks = env.enables.size();
  int64_t start = env.now();
  env.run(cycles);
  uint32_t after[NUM_COUNTERS];
  env.counters(after);
  char line[160];
  std::snprintf(line, sizeof line, "noise %lld %u %u %zu %u", (long long)(env.now() - start),
                after[CNT_DETECT] - before[CNT_DETECT], after[CNT_RISE] - before[CNT_RISE], env.enables.size() - locks,
                after[CNT_WATCHDOG] - before[CNT_WATCHDOG]);
  record(records, line);
  return finish(env, args, records, noise_merge);
}

// SIMULATION RATE, four chains, 20 MHz, enabled, with a packet every 40 us
std::string test_rate(Env &env, Args &args) {
  bring_up(env);
  const int64_t cycles = args.cycles > 0 ? args.cycles : 200000;
  double t0 = env.sim_seconds();
  int64_t c0 = env.now();
  while (env.now() - c0 < cycles) {
    env.transmit(legacy(env, -50, env.now() + us(2), 2));
    env.run(us(40));
  }
  double rate = (env.now() - c0) / (env.sim_seconds() - t0);
  std::printf("FIGURE sim_rate_cycles_per_second %12.0f  (four chains, streams and APB poll running)\n", rate);
  return "";
}

TestRegistrar lock("lock", 60000000, test_lock, lock_merge);
TestRegistrar strong("lock-strong", 3000000, test_lock_strong);
TestRegistrar dsss("dsss", 20000000, test_dsss, dsss_merge);
TestRegistrar dsss5("dsss-5g", 3000000, test_dsss_5g);
TestRegistrar detect("detect", 60000000, test_detect, detect_merge);
TestRegistrar noise("noise", 8000000, test_noise, noise_merge);
TestRegistrar rate("rate", 4000000, test_rate);

}  // namespace
