#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "Vgdf_dss.h"
#include "det_stim.h"
#include "dss_model.h"
#include "verilated.h"

namespace {

using det::cplx;
using det::wave;
using dssx::kChains;

constexpr uint64_t kWatchdog = 40000000;
constexpr int kDetectLatency = 17;  // detect rises in cycle 17 after the last sample's meas_valid

struct Frame {
  int16_t i[kChains];
  int16_t q[kChains];
};

struct Bench {
  Vgdf_dss* dut = new Vgdf_dss;
  dssx::DssModel model;
  dssx::SettleMask mask[kChains];
  int rho[kChains] = {};
  int settle_left[kChains] = {};
  const Frame* pending = nullptr;  // sample presented in this cycle
  uint64_t cyc = 0;
  int64_t last_sample = -1000;
  int64_t rise = -1;  // expected first cycle of detect, -1 while none is due
  long mismatches = 0;
  long detections = 0;
  std::string trial;

  Bench() {
    dut->clk = 0;
    dut->rst_n = 0;
    dut->enable = 1;
    dut->clear = 0;
    dut->restart = 0;
    dut->cfg_chain_mask = 0xF;
    dut->cfg_dss_thresh = 48;
    dut->cfg_dss_syms = 4;
    dut->meas_valid = 0;
    dut->settling = 0;
    dut->rho = 0;
    dut->meas_p20_i = 0;
    dut->meas_p20_q = 0;
    for (int k = 0; k < 4; ++k) edge();
    dut->rst_n = 1;
    for (int k = 0; k < 4; ++k) edge();
    cyc = 0;
    model.restart();
  }
  ~Bench() {
    dut->final();
    delete dut;
  }

  void edge() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
  }

  // One cycle: inputs are already applied, detect is read in this cycle and compared
  void tick() {
    dut->clk = 0;
    dut->eval();
    bool expect = rise >= 0 && static_cast<int64_t>(cyc) >= rise;
    bool seen = dut->detect;
    if (seen != expect) {
      if (mismatches < 10)
        std::printf("  mismatch %s cycle %llu: detect %d, model %d (model rise %lld, sample %ld)\n",
                    trial.c_str(), static_cast<unsigned long long>(cyc), seen, expect,
                    static_cast<long long>(rise), model.count());
      ++mismatches;
      // one report per trial, the model takes the design's level so the trial can end
      rise = seen ? static_cast<int64_t>(cyc) : -1;
    }

    // settle masks run every cycle, the model takes a sample that no flush drops
    uint32_t settling = 0, rho_word = 0;
    for (int c = 0; c < kChains; ++c) {
      settling |= (settle_left[c] > 0 ? 1u : 0u) << c;
      rho_word |= static_cast<uint32_t>(rho[c] & 0xFF) << (8 * c);
    }
    dut->settling = settling;
    dut->rho = rho_word;
    dut->eval();
    bool flush = dut->restart || dut->clear || !dut->enable;
    dssx::SettleMask::Result now[kChains];
    for (int c = 0; c < kChains; ++c) {
      now[c] = mask[c].cycle(settle_left[c] > 0, rho[c], flush);
      if (settle_left[c] > 0) --settle_left[c];
    }
    if (pending && dut->meas_valid && !flush) {
      bool before = model.detect();
      model.sample(pending->i, pending->q, now);
      if (model.detect() && !before && rise < 0) rise = static_cast<int64_t>(cyc) + kDetectLatency;
    }
    pending = nullptr;

    dut->clk = 1;
    dut->eval();
    ++cyc;
    if (cyc > kWatchdog) {
      std::printf("FAIL watchdog: cycle limit reached\n");
      std::exit(2);
    }
    if (Verilated::gotFinish()) {
      std::printf("FAIL assertion or $finish at cycle %llu\n", static_cast<unsigned long long>(cyc));
      std::exit(3);
    }
  }

  void idle(int cycles) {
    for (int k = 0; k < cycles; ++k) tick();
  }

  void configure(const dssx::Config& cfg) {
    dut->cfg_chain_mask = cfg.mask;
    dut->cfg_dss_thresh = cfg.thresh;
    dut->cfg_dss_syms = cfg.syms;
    model.cfg = cfg;
  }

  // restart in this cycle, optionally with a sample that is then discarded
  void restart(const Frame* discarded = nullptr) {
    if (discarded) drive(*discarded);
    dut->restart = 1;
    tick();
    dut->restart = 0;
    dut->meas_valid = 0;
    if (discarded) last_sample = static_cast<int64_t>(cyc) - 1;
    model.restart();
    rise = -1;
  }

  void drive(const Frame& f) {
    uint64_t vi = 0, vq = 0;
    for (int c = 0; c < kChains; ++c) {
      vi |= static_cast<uint64_t>(static_cast<uint16_t>(f.i[c])) << (16 * c);
      vq |= static_cast<uint64_t>(static_cast<uint16_t>(f.q[c])) << (16 * c);
    }
    dut->meas_p20_i = vi;
    dut->meas_p20_q = vq;
    dut->meas_valid = 1;
  }

  // A sample in this cycle, then gap - 1 idle cycles
  void sample(const Frame& f, int gap) {
    drive(f);
    pending = &f;
    last_sample = static_cast<int64_t>(cyc);
    tick();
    dut->meas_valid = 0;
    idle(gap - 1);
  }

  // Clears state, then waits out the sample spacing before the first sample
  void begin(const dssx::Config& cfg, const std::string& name) {
    trial = name;
    configure(cfg);
    idle(2);
    restart();
    while (static_cast<int64_t>(cyc) - last_sample < 16) tick();
  }

  // Runs frames until the model has detected and the rise was checked
  void play(const std::vector<Frame>& frames, std::mt19937_64& rng, int max_gap) {
    std::uniform_int_distribution<int> gap(16, max_gap);
    for (const auto& f : frames) {
      sample(f, gap(rng));
      if (rise >= 0 && static_cast<int64_t>(cyc) > rise + 20) break;
    }
    idle(kDetectLatency + 4);
    if (rise >= 0) ++detections;
  }
};

// STIMULUS
std::vector<Frame> to_frames(const wave* chains) {
  std::vector<Frame> out(chains[0].size());
  for (size_t n = 0; n < out.size(); ++n)
    for (int c = 0; c < kChains; ++c) {
      out[n].i[c] = det::sat16(chains[c][n].real());
      out[n].q[c] = det::sat16(chains[c][n].imag());
    }
  return out;
}

// Barker SYNC after a noise lead, per-chain gain and phase, shared CFO
std::vector<Frame> sync_burst(std::mt19937_64& rng, int lead, int symbols, double amplitude, double snr_db) {
  std::uniform_real_distribution<double> u(0, 1);
  wave sig = det::dsss_dbpsk(symbols, rng, u(rng) * 1.0);
  double cfo = (u(rng) * 2 - 1) * 60e3;
  wave chains[kChains];
  for (int c = 0; c < kChains; ++c) {
    double amp = amplitude * std::pow(10.0, (u(rng) * 12.0 - 6.0) / 20.0);
    wave w(lead, cplx(0, 0));
    w.insert(w.end(), sig.begin(), sig.end());
    det::rotate(w, cfo, u(rng) * 2 * det::kPi);
    for (auto& v : w) v *= amp;
    det::add_noise(w, amp * std::pow(10.0, -snr_db / 20.0), rng);
    chains[c] = w;
  }
  return to_frames(chains);
}

std::vector<Frame> noise_burst(std::mt19937_64& rng, int length, double sigma) {
  wave chains[kChains];
  for (int c = 0; c < kChains; ++c) {
    chains[c] = wave(length, cplx(0, 0));
    det::add_noise(chains[c], sigma, rng);
  }
  return to_frames(chains);
}

dssx::Config random_config(std::mt19937_64& rng, int thresh_lo, int thresh_hi, int syms_hi) {
  dssx::Config cfg;
  cfg.mask = 1 + static_cast<int>(rng() % 15);
  if (rng() % 40 == 0) cfg.mask = 0;
  cfg.thresh = thresh_lo + static_cast<int>(rng() % (thresh_hi - thresh_lo + 1));
  cfg.syms = static_cast<int>(rng() % (syms_hi + 1));
  return cfg;
}

std::string label(int trial, const dssx::Config& cfg) {
  char text[96];
  std::snprintf(text, sizeof text, "trial %d (mask %x thresh %d syms %d)", trial, cfg.mask, cfg.thresh, cfg.syms);
  return text;
}

int finish(const char* name, const Bench& bench, long trials, long min_detections) {
  std::printf("%s: %ld trials, %ld with a detection, %ld mismatching cycles\n", name, trials, bench.detections,
              bench.mismatches);
  if (bench.mismatches != 0) {
    std::printf("FAIL %s: detect differs from the model in %ld cycles\n", name, bench.mismatches);
    return 1;
  }
  if (bench.detections < min_detections) {
    std::printf("FAIL %s: only %ld detections, the stimulus does not exercise the decision\n", name,
                bench.detections);
    return 1;
  }
  std::printf("PASS %s\n", name);
  return 0;
}

// TESTS
int test_sync(const char* name, std::mt19937_64& rng) {
  Bench bench;
  std::uniform_real_distribution<double> u(0, 1);
  const int trials = 400;
  for (int t = 0; t < trials; ++t) {
    dssx::Config cfg = random_config(rng, 8, 200, 6);
    double amplitude = (rng() % 20 == 0) ? 12000.0 : 200.0 + u(rng) * 6000.0;
    auto frames = sync_burst(rng, static_cast<int>(rng() % 60), 14, amplitude, -6.0 + u(rng) * 22.0);
    bench.begin(cfg, label(t, cfg));
    bench.play(frames, rng, 22);
  }
  return finish(name, bench, trials, 100);
}

// One recorded SYNC replayed over a sweep of thresholds and symbol counts
int test_thresh(const char* name, std::mt19937_64& rng) {
  Bench bench;
  std::uniform_real_distribution<double> u(0, 1);
  long trials = 0;
  for (int group = 0; group < 12; ++group) {
    auto frames = sync_burst(rng, static_cast<int>(rng() % 40), 14, 500.0 + u(rng) * 4000.0, u(rng) * 12.0);
    int mask = 1 + static_cast<int>(rng() % 15);
    for (int thresh = 0; thresh < 256; thresh += 9) {
      dssx::Config cfg;
      cfg.mask = mask;
      cfg.thresh = thresh;
      cfg.syms = 1 + static_cast<int>(rng() % 6);
      bench.begin(cfg, label(static_cast<int>(trials), cfg));
      bench.play(frames, rng, 16);
      ++trials;
    }
  }
  return finish(name, bench, trials, 60);
}

// Noise only, at thresholds low enough for noise to pass
int test_noise(const char* name, std::mt19937_64& rng) {
  Bench bench;
  std::uniform_real_distribution<double> u(0, 1);
  const int trials = 300;
  for (int t = 0; t < trials; ++t) {
    dssx::Config cfg = random_config(rng, 0, 40, 3);
    auto frames = noise_burst(rng, 240, 30.0 + u(rng) * 3000.0);
    bench.begin(cfg, label(t, cfg));
    bench.play(frames, rng, 20);
  }
  return finish(name, bench, trials, 60);
}

// Restarts at random offsets from a sample, including one in the sample's own cycle
int test_restart(const char* name, std::mt19937_64& rng) {
  Bench bench;
  std::uniform_real_distribution<double> u(0, 1);
  const int trials = 200;
  for (int t = 0; t < trials; ++t) {
    dssx::Config cfg = random_config(rng, 8, 120, 4);
    if (cfg.mask == 0) cfg.mask = 0xF;
    auto frames = sync_burst(rng, 0, 16, 1000.0 + u(rng) * 3000.0, 5.0 + u(rng) * 10.0);
    bench.begin(cfg, label(t, cfg));
    size_t cut = 40 + rng() % 100;
    int offset = static_cast<int>(rng() % 17);
    for (size_t n = 0; n < cut; ++n) bench.sample(frames[n], 16);
    if (offset == 0) {
      bench.restart(&frames[cut]);
    } else {
      bench.sample(frames[cut], offset);
      bench.restart();
    }
    while (static_cast<int64_t>(bench.cyc) - bench.last_sample < 16) bench.tick();
    std::vector<Frame> rest(frames.begin() + cut + 1, frames.end());
    bench.play(rest, rng, 16);
  }
  return finish(name, bench, trials, 50);
}

// Gain writes at random times on random chains: rho steps, with or without a settle pulse,
// also close to the restart, and the input scaled by the step as the RFIC would
int test_gain(const char* name, std::mt19937_64& rng) {
  Bench bench;
  std::uniform_real_distribution<double> u(0, 1);
  const int trials = 300;
  for (int t = 0; t < trials; ++t) {
    dssx::Config cfg = random_config(rng, 8, 120, 5);
    if (cfg.mask == 0) cfg.mask = 0xF;
    int base[kChains];
    for (int c = 0; c < kChains; ++c) {
      base[c] = 20 + static_cast<int>(rng() % 70);
      bench.rho[c] = base[c];
    }
    auto frames = sync_burst(rng, static_cast<int>(rng() % 60), 16, 800.0 + u(rng) * 3000.0, 3.0 + u(rng) * 12.0);
    bench.begin(cfg, label(t, cfg));
    std::uniform_int_distribution<int> gap(16, 20);
    int writes = 1 + static_cast<int>(rng() % 3);
    std::vector<size_t> at;
    for (int k = 0; k < writes; ++k) at.push_back(rng() % frames.size());
    for (size_t n = 0; n < frames.size(); ++n) {
      for (size_t a : at)
        if (a == n)
          for (int c = 0; c < kChains; ++c) {
            if (rng() % 3 == 0) continue;
            bench.rho[c] = std::min(std::max(bench.rho[c] + static_cast<int>(rng() % 43) - 24, 0), 127);
            if (rng() % 2) bench.settle_left[c] = 1 + static_cast<int>(rng() % 80);
          }
      // the leg carries the step at the current gain against the trial's starting gain
      Frame f = frames[n];
      for (int c = 0; c < kChains; ++c) {
        double g = std::pow(10.0, (bench.rho[c] - base[c]) / 20.0);
        f.i[c] = static_cast<int16_t>(det::sat16(f.i[c] * g));
        f.q[c] = static_cast<int16_t>(det::sat16(f.q[c] * g));
      }
      frames[n] = f;
      bench.sample(frames[n], gap(rng));
      if (bench.rise >= 0 && static_cast<int64_t>(bench.cyc) > bench.rise + 20) break;
    }
    bench.idle(kDetectLatency + 4);
    if (bench.rise >= 0) ++bench.detections;
  }
  return finish(name, bench, trials, 60);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string name = argc > 1 ? argv[1] : "dssx_sync";
  uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  std::printf("%s seed %llu\n", name.c_str(), static_cast<unsigned long long>(seed));
  std::mt19937_64 rng(seed);
  if (name == "dssx_sync") return test_sync(name.c_str(), rng);
  if (name == "dssx_thresh") return test_thresh(name.c_str(), rng);
  if (name == "dssx_noise") return test_noise(name.c_str(), rng);
  if (name == "dssx_restart") return test_restart(name.c_str(), rng);
  if (name == "dssx_gain") return test_gain(name.c_str(), rng);
  std::printf("FAIL %s: unknown test\n", name.c_str());
  return 1;
}
