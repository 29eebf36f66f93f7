#include <algorithm>
#include <cmath>

#include "directed.h"
#include "tests.h"

using namespace directed;

namespace {

// What happens inside a packet, drawn per packet.
enum Disturbance { NONE, COMMIT, TOGGLE_ENABLE, RESET, WRONG_NUMBER, SIG_FAILURE };
const char *DISTURBANCE_NAMES[] = {"none", "commit", "enable toggle", "reset", "wrong-number report", "SIG failure"};

struct Tally {
  int packets = 0, clean = 0, clean_locked = 0, rifs_pairs = 0, refused = 0, swaps = 0, resets = 0, toggles = 0,
      wrong_number = 0, sig_failures = 0, interfered = 0, interferers = 0, commits = 0, mid_packet_commits = 0;
};

class RandomRun {
 public:
  RandomRun(Env &env, Args &args) : env_(env), args_(args) {}
  std::string run();

 private:
  Env &env_;
  Args &args_;
  Tally tally_;
  uint32_t active_mode_ = 0;
  int band_ = 0;
  bool pending_ = false;
  uint32_t pending_mode_ = 0;
  std::vector<Waveform> interferers_;
  bool verbose_ = false;
  int64_t ignore_max_ = 0;

  Generator &gen() { return env_.gen; }
  bool chance(double p) { return gen().uniform(0.0, 1.0) < p; }
  uint32_t random_mode(bool valid);
  void start(bool after_reset);
  void sync_channel();
  void commit(bool valid);
  void randomize_streams();
  std::shared_ptr<Ppdu> random_packet(int64_t start, double dbm, bool clean);
  void packet();
  void rifs_pair();
  void disturb(Disturbance kind, const std::shared_ptr<Ppdu> &ppdu);
  void interferer();
  bool back_to_listen(const char *after);
};

uint32_t RandomRun::random_mode(bool valid) {
  int band, bw, primary, mask;
  do {
    band = gen().pick(0, 1);
    bw = gen().pick(0, band ? 3 : 1);
    primary = gen().pick(0, (1 << bw) - 1);
    mask = gen().pick(1, 15);
    if (!valid) {
      switch (gen().pick(0, 2)) {
        case 0: mask = 0; break;
        case 1: band = 0; bw = gen().pick(2, 3); break;
        default:
          bw = std::min(bw, 2);
          primary = gen().pick(1 << bw, 7);
      }
    }
  } while (valid && band == 0 && bw >= 2);
  uint32_t mode = directed_mode(bw, band, primary, 0, mask);
  return field_insert("MODE", "RIFS_EN", mode, chance(0.7) ? 1 : 0);
}

// IGN_MAX is drawn short (100 to 400 us), because a weak detection without a
// loss holds IGNORE for all of it and the 5.5 ms default would dominate the run.
void RandomRun::start(bool after_reset) {
  // Clear the rx_start list with the reset, as the counters are. A PPDU cut by the
  // reset can still be received while the configuration is written.
  env_.mac.packets.clear();
  ignore_max_ = us(gen().uniform(100, 400));
  auto writes = [&] { env_.write("IGNORE_MAX", (uint32_t)ignore_max_); };
  if (after_reset) {
    env_.run(4);
    env_.configure(writes);
    wait_quiet(env_, 2560 + us(5), us(200));
  } else {
    bring_up(env_, writes);
  }
  active_mode_ = env_.read(reg("MODE").addr + 0x200);
  pending_ = false;
  env_.channel = OperatingChannel();
  band_ = 0;
}

// The active copy decides where the stimulus goes, once a pending swap has happened.
void RandomRun::sync_channel() {
  if (!pending_) return;
  uint32_t status = env_.read("STATUS");
  if (!(status & 4u)) return;
  env_.write("STATUS", 0x4);
  uint32_t active = env_.read(reg("MODE").addr + 0x200);
  if (active != pending_mode_)
    env_.check.error("random: active MODE 0x%08x after the swap, program copy was 0x%08x", active, pending_mode_);
  active_mode_ = active;
  env_.channel.bw = (int)field_value("MODE", "BW", active);
  env_.channel.primary = (int)field_value("MODE", "PRIMARY", active);
  band_ = (int)field_value("MODE", "BAND", active);
  pending_ = false;
  tally_.swaps++;
}

void RandomRun::commit(bool valid) {
  if (pending_) return;
  uint32_t mode = random_mode(valid);
  tally_.commits++;
  uint32_t refused = env_.counter(CNT_REFUSED);
  env_.write("STATUS", 0x2);
  env_.write("MODE", mode);
  env_.commit();
  uint32_t status = env_.read("STATUS");
  if (valid) {
    pending_ = true;
    pending_mode_ = mode;
    if ((status & 2u) || env_.counter(CNT_REFUSED) != refused)
      env_.check.error("random: valid MODE 0x%08x refused, STATUS 0x%x", mode, status);
    return;
  }
  tally_.refused++;
  uint32_t active = env_.read(reg("MODE").addr + 0x200);
  if (!(status & 2u) || (status & 1u) || env_.counter(CNT_REFUSED) != refused + 1 || active != active_mode_)
    env_.check.error("random: invalid MODE 0x%08x gave STATUS 0x%x, REFUSED +%u, active 0x%08x (was 0x%08x)", mode,
                     status, env_.counter(CNT_REFUSED) - refused, active, active_mode_);
  env_.write("MODE", active_mode_);
}

void RandomRun::randomize_streams() {
  for (auto &stream : env_.demod.streams) {
    stream.pressure.hold_low.clear();
    stream.pressure.ready_probability = chance(0.4) ? 1.0 : gen().uniform(0.4, 1.0);
    if (chance(0.1)) {
      int64_t from = env_.now() + us(gen().uniform(2, 30));
      stream.pressure.hold_low.push_back({from, from + us(gen().uniform(0.5, 4))});
    }
  }
  env_.demod.decode_latency = chance(0.8) ? gen().pick(100, 960) : gen().pick(961, 1400);
}

std::shared_ptr<Ppdu> RandomRun::random_packet(int64_t start, double dbm, bool clean) {
  const int bw = env_.channel.bw;
  PpduSpec spec;
  std::vector<int> formats = {FMT_LEGACY, FMT_HT_MF, FMT_HT_GF, FMT_HE_SU, FMT_HE_MU};
  if (band_) formats.push_back(FMT_VHT);
  if (!band_ && chance(0.5)) formats.push_back(FMT_DSSS);
  if (band_ && !clean && chance(0.1)) formats.push_back(FMT_DSSS);
  spec.format = formats[gen().pick(0, (int)formats.size() - 1)];
  spec.power_dbm = dbm;
  spec.channel.taps = gen().pick(1, 6);
  spec.channel.spread_ns = gen().uniform(0, 100);
  spec.channel.cfo_hz = gen().uniform(-100e3, 100e3);
  if (spec.format == FMT_DSSS) {
    spec.data_symbols = gen().pick(1, 4);
    return std::make_shared<Ppdu>(gen().dsss(spec, env_.channel, start));
  }
  int top = spec.format == FMT_LEGACY ? bw : (spec.format == FMT_HT_MF || spec.format == FMT_HT_GF) ? std::min(bw, 1) : bw;
  spec.bw = gen().pick(0, top);
  spec.data_symbols = gen().pick(1, 6);
  spec.sigb_symbols = gen().pick(1, 3);
  spec.ltf_symbols = gen().pick(1, 2);
  spec.color = gen().pick(0, 63);
  return std::make_shared<Ppdu>(gen().ofdm(spec, env_.channel, start));
}

bool RandomRun::back_to_listen(const char *after) {
  if (!(env_.read("CTRL") & 1u)) env_.enable(true);
  // A weak detection with no loss in sight may hold IGNORE for the whole IGN_MAX.
  const int64_t limit = ignore_max_ + us(400);
  if (wait_quiet(env_, us(2), limit)) return true;
  env_.check.error("random: machine not back in LISTEN after %s (state %s)", after, state_name(env_.state()));
  return false;
}

void RandomRun::disturb(Disturbance kind, const std::shared_ptr<Ppdu> &ppdu) {
  const int64_t at = ppdu->start + (int64_t)gen().uniform(0, (double)(ppdu->end - ppdu->start));
  env_.run_until([&] { return env_.now() >= at; }, ppdu->end - env_.now() + 1);
  switch (kind) {
    case COMMIT: {
      bool was = pending_;
      commit(chance(0.8));
      tally_.mid_packet_commits += !was && pending_;
      break;
    }
    case TOGGLE_ENABLE: {
      bool open = env_.mac.open();
      size_t before = env_.mac.packets.size();
      env_.enable(false);
      // The stream monitor allows one TS jump after ENABLE falls, so ENABLE stays
      // low until the closing beats have left and the jump is armed again.
      env_.run(LATENCY + us(1) + gen().pick(0, us(10)));
      for (auto &stream : env_.demod.streams) stream.allow_jump = true;
      if (open && (before == 0 || env_.mac.packets[before - 1].end < 0 || env_.mac.packets[before - 1].reason != 5))
        env_.check.error("random: ENABLE cleared with a reception open gave no rx_end with reason disable");
      env_.enable(true);
      tally_.toggles++;
      break;
    }
    case RESET: {
      // counters restart with the reset, so the RX_START comparison does too
      if (env_.counter(CNT_RX_START) != (uint32_t)env_.mac.packets.size())
        env_.check.error("random: RX_START %u before the reset, MAC saw %zu", env_.counter(CNT_RX_START),
                         env_.mac.packets.size());
      env_.assert_reset();
      // reset ends an open reception on the streams without a tlast beat
      for (auto &stream : env_.demod.streams)
        if (stream.open()) {
          stream.receptions.back().closed = true;
          stream.receptions.back().reconciled = true;
        }
      env_.run(gen().pick(1, 40));
      env_.release_reset();
      env_.run(Env::RELEASE_EDGES);
      tally_.resets++;
      start(true);
      break;
    }
    case WRONG_NUMBER: {
      // alone on the port, so STALE must count exactly this one
      if (env_.demod.fb_valid()) break;
      uint32_t stale = env_.counter(CNT_STALE);
      size_t sent = env_.demod.sent.size();
      Report report;
      report.rx_num = (int)((env_.status() >> 4) + gen().pick(3, 12)) & 15;
      report.kind = gen().pick(0, 6);
      report.ok = chance(0.5);
      report.field_end = env_.now();
      report.ppdu_end = env_.now() + us(20);
      env_.demod.queue(report);
      env_.run(4);
      uint32_t now = env_.counter(CNT_STALE);
      if (env_.demod.sent.size() == sent + 1 && now != stale + 1)
        env_.check.error("random: report with wrong number %d, STALE +%u", report.rx_num, now - stale);
      tally_.wrong_number++;
      break;
    }
    default:
      break;
  }
}

void RandomRun::interferer() {
  const OperatingChannel &op = env_.channel;
  Interferer spec;
  spec.kind = chance(0.5) ? Interferer::CW : Interferer::MODULATED;
  spec.rate_hz = 20e6 / (1 << gen().pick(0, 3));
  const int subs = 1 << op.bw;
  if (subs > 1 && chance(0.6)) {
    int sub = (op.primary + gen().pick(1, subs - 1)) % subs;
    spec.freq_hz = op.sub_center_hz(sub) + (spec.kind == Interferer::CW ? gen().uniform(-8e6, 8e6) : 0.0);
  } else {
    spec.freq_hz = op.outside_center_hz(gen().pick(0, 1));
  }
  spec.power_dbm = gen().uniform(-85, -55);
  interferers_.push_back(gen().interferer(spec, env_.now() + us(1), us(gen().uniform(20, 120))));
  tally_.interferers++;
  env_.transmit(interferers_.back());
}

void RandomRun::packet() {
  randomize_streams();
  bool quiet = true;
  for (const Waveform &wave : interferers_) quiet &= wave.end() < env_.now();
  Disturbance kind = NONE;
  if (chance(0.4)) {
    const int weight = gen().pick(0, 99);
    kind = weight < 30 ? COMMIT : weight < 45 ? TOGGLE_ENABLE : weight < 55 ? RESET : weight < 75 ? WRONG_NUMBER
                                                                                      : SIG_FAILURE;
  }
  const bool clean = quiet && kind == NONE && env_.demod.decode_latency <= 960 && chance(0.6);

  // A tready hold can drop the START beat that the demodulator model needs, so a
  // clean packet keeps only the random tready.
  if (clean)
    for (auto &stream : env_.demod.streams) stream.pressure.hold_low.clear();
  double dbm = clean ? gen().uniform(-72, -20) : gen().uniform(-88, 0);
  auto ppdu = random_packet(env_.now() + us(1) + gen().pick(0, 319), dbm, clean);
  if (kind == SIG_FAILURE) {
    ppdu->reports[gen().pick(0, (int)ppdu->reports.size() - 1)].ok = false;
    tally_.sig_failures++;
  }
  tally_.packets++;
  tally_.interfered += !quiet;
  const int format = ppdu->spec.format;
  const size_t packets = env_.mac.packets.size();
  env_.transmit(ppdu);
  if (kind != NONE && kind != SIG_FAILURE) disturb(kind, ppdu);
  env_.run_until([&] { return env_.now() >= ppdu->end + us(8); }, ppdu->end + us(9) - env_.now());
  if (verbose_) note("packet %d %s %d MHz %.1f dBm, %s", tally_.packets, format_name(format), 20 << ppdu->spec.bw, dbm, DISTURBANCE_NAMES[kind]);
  if (!clean) return;

  // A clean packet is far above the detection floor with nothing else on air.
  tally_.clean++;
  const bool dsss = format == FMT_DSSS;
  const EnableReception *rx = lock_in(env_, ppdu->start - us(1), ppdu->end, dsss);
  bool normal = false;
  for (size_t i = packets; i < env_.mac.packets.size(); i++) normal |= env_.mac.packets[i].reason == 0;
  if (rx && normal) tally_.clean_locked++;
  else
    env_.check.error("random: clean %s %d MHz packet at %.1f dBm (start %lld): lock %d, normal rx_end %d",
                     format_name(format), 20 << ppdu->spec.bw, dbm, (long long)ppdu->start, rx != nullptr, normal);
}

void RandomRun::rifs_pair() {
  randomize_streams();
  double dbm = gen().uniform(-70, -30);
  PpduSpec spec;
  spec.format = band_ ? FMT_VHT : FMT_HT_MF;
  spec.bw = 0;
  spec.power_dbm = dbm;
  spec.data_symbols = gen().pick(2, 4);
  auto first = std::make_shared<Ppdu>(gen().ofdm(spec, env_.channel, env_.now() + us(1)));
  spec.format = FMT_HT_GF;
  spec.power_dbm = dbm + gen().uniform(-10, 10);
  auto second = std::make_shared<Ppdu>(gen().ofdm(spec, env_.channel, first->end + us(2)));
  env_.transmit(first);
  env_.transmit(second);
  env_.run_until([&] { return env_.now() >= second->end + us(8); }, second->end + us(9) - env_.now());
  tally_.rifs_pairs++;
}

std::string RandomRun::run() {
  verbose_ = args_.number("verbose", 0) != 0;
  env_.rfic.dc_max_lsb = args_.number("dc", env_.rfic.dc_max_lsb);
  env_.rfic.seed_dc(args_.seed * 977 + 11);
  start(false);
  const int events = args_.packets > 0 ? args_.packets : 40;
  for (int i = 0; i < events; i++) {
    if (!back_to_listen("the previous event")) break;
    sync_channel();
    int pick = gen().pick(0, 99);
    if (pick < 55) packet();
    else if (pick < 65) rifs_pair();
    else if (pick < 75) commit(false);
    else if (pick < 85) commit(true);
    else if (pick < 95) interferer();
    else env_.run(us(gen().uniform(5, 40)));
  }
  back_to_listen("the last event");
  env_.run(us(10));
  if (env_.counter(CNT_RX_START) != (uint32_t)env_.mac.packets.size())
    env_.check.error("random: RX_START counts %u, MAC saw %zu rx_start pulses", env_.counter(CNT_RX_START),
                     env_.mac.packets.size());

  note("random seed %llu: %d packets (%d clean, %d locked normally), %d interferers, %d packets with one on air, "
       "%d RIFS pairs, %d SIG failures, %d commits, %d swaps (%d committed mid-packet), %d refused commits, "
       "%d ENABLE toggles, %d resets, %d wrong-number reports",
       (unsigned long long)args_.seed, tally_.packets, tally_.clean, tally_.clean_locked, tally_.interferers, tally_.interfered,
       tally_.rifs_pairs, tally_.sig_failures, tally_.commits, tally_.swaps, tally_.mid_packet_commits, tally_.refused, tally_.toggles,
       tally_.resets, tally_.wrong_number);
  return fail_if_errors(env_);
}

std::string test_random(Env &env, Args &args) {
  RandomRun run(env, args);
  return run.run();
}

TestRegistrar r1("random", 40000000, test_random);

}  // namespace
