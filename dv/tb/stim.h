#pragma once
#include <complex>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

using cplx = std::complex<double>;

constexpr int CYCLES_PER_US = 320;
constexpr double SAMPLE_RATE = 320e6;

// PPDU FORMATS (feedback encoding)
enum Format { FMT_LEGACY = 0, FMT_HT_MF, FMT_HT_GF, FMT_VHT, FMT_HE_SU, FMT_HE_ER_SU, FMT_HE_MU, FMT_DSSS };
const char *format_name(int format);

// FEEDBACK KINDS
enum FbKind { FB_LSIG = 0, FB_HTSIG, FB_VHTSIGA, FB_HESIGA, FB_HESIGB, FB_SFD, FB_HDR };

// One field the demodulator reports, times in absolute cycles at the ADC.
struct FieldReport {
  int kind;
  int64_t end;     // first sample after the field
  bool ok = true;  // outcome the demodulator model reports
  bool relock = false;
};

struct Channel {
  int taps = 1;            // multipath taps per chain
  double spread_ns = 0.0;  // exponential decay constant
  double tap_spacing_ns = 25.0;
  double cfo_hz = 0.0;
  double phase = -1.0;  // carrier phase in radians on every chain, negative for a random phase per chain
};

struct PpduSpec {
  int format = FMT_LEGACY;
  int bw = 0;               // 0..3 for 20..160 MHz
  double power_dbm = -60.0; // mean power per chain at the antenna
  int data_symbols = 2;     // OFDM data symbols, or PSDU bytes for DSSS
  int color = 0;
  int sigb_symbols = 2;     // HE-MU
  int ltf_symbols = 1;
  int subchannel = -1;      // 20 MHz subchannel the PPDU's block starts at, -1 for the primary
  Channel channel;
  int dsss_rate_mbps = 1;
  bool dsss_short = false;  // short preamble, header and PSDU at 2 Mbps DQPSK
  double dsss_rolloff = 0.0;  // raised-cosine chips of this roll-off, 0 for rectangular chips low-passed at 9 MHz
  std::vector<double> sub_dbm;  // power of each 20 MHz part in dBm, overrides power_dbm when set
  // adds splatter at the limit of the transmit spectrum mask of the PPDU's width around the OFDM,
  // which keeps power_dbm
  bool at_mask = false;
};

// Interferer on air, not a PPDU. A modulated one is random QPSK at `rate_hz`
// through a Kaiser low-pass, so its occupied width is about the symbol rate.
struct Interferer {
  enum Kind { CW, MODULATED };
  Kind kind = CW;
  double freq_hz = 0.0;    // centre offset from the LO
  double power_dbm = -60.0;
  double rate_hz = 5e6;    // 20, 10, 5 or 2.5 MHz, MODULATED only
};

// A waveform on air, antenna referred, sqrt(mW) per sample, per chain.
struct Waveform {
  int64_t start = 0;  // absolute cycle of sample 0 at the ADC
  std::vector<std::vector<std::complex<float>>> chain;
  bool packet = false;  // the copy of a PPDU on the air
  int64_t length() const { return chain.empty() ? 0 : (int64_t)chain[0].size(); }
  int64_t end() const { return start + length(); }
};

struct Ppdu {
  PpduSpec spec;
  int64_t start = 0;       // first L-STF (or SYNC) sample at the ADC
  int64_t preamble_end = 0;
  int64_t end = 0;         // first sample after the PPDU
  int64_t stf2 = -1;       // start of the STF after the last SIG field
  int64_t ltf2 = -1;       // first LTF sample after that STF
  std::vector<FieldReport> reports;
  int primary_sub = 0;
  Waveform wave;
};

// Operating channel the stimulus is placed in.
struct OperatingChannel {
  int bw = 0;       // 0..3
  int primary = 0;  // subchannel index
  int width_mhz() const { return 20 << bw; }
  double sub_center_hz(int k) const { return (-width_mhz() / 2.0 + 10.0 + 20.0 * k) * 1e6; }
  // centre of a 20 MHz slot outside the channel, `slot` 0 just above it, 1 just below
  double outside_center_hz(int slot) const {
    double edge = width_mhz() / 2.0 + 10.0;
    if (bw == 3) edge = 100.0;  // 160 MHz leaves 60 MHz of the ADC band on each side
    return (slot ? -edge : edge) * 1e6;
  }
};

class Generator {
 public:
  explicit Generator(uint64_t seed, int chains = 4) : rng_(seed), chains_(chains) {}

  Ppdu ofdm(const PpduSpec &spec, const OperatingChannel &op, int64_t start);
  Ppdu dsss(const PpduSpec &spec, const OperatingChannel &op, int64_t start);

  // Continuous OFDM-like signal on one subchannel with a power envelope in dBm per microsecond.
  Waveform wander(const OperatingChannel &op, int subchannel, const std::vector<double> &dbm_per_us,
                  int64_t start);
  // Tone at an offset from the LO, constant power per chain.
  Waveform tone(double freq_hz, double power_dbm, int64_t start, int64_t cycles);
  Waveform interferer(const Interferer &spec, int64_t start, int64_t cycles);

  std::mt19937_64 &rng() { return rng_; }
  double uniform(double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng_); }
  int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

 private:
  std::vector<cplx> stf20(int samples);
  std::vector<cplx> ofdm_symbols20(int symbols, int cp, int body, bool repeat_body);
  std::vector<cplx> upsample(const std::vector<cplx> &in, int factor);
  void place(Ppdu &ppdu, const std::vector<cplx> &baseband, double power_dbm, const Channel &ch);
  std::vector<cplx> splatter(size_t samples, int subs = 1);

  std::mt19937_64 rng_;
  int chains_;
};

// L-STF frequency-domain sequence, subcarriers -26..26.
const std::vector<cplx> &lstf_tones();
// Limit of the 20 MHz OFDM transmit spectrum mask in dBr at an offset from the carrier.
double mask_dbr(double offset_hz, int subs = 1);
double dbm_to_mw(double dbm);
