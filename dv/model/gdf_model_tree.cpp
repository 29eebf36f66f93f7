#include <cctype>
#include <cmath>
#include <fstream>
#include <map>
#include <sstream>
#include <stdexcept>

#include "gdf_model.h"

namespace gdf {

// COEFFICIENT FILE
namespace {

// Just enough JSON for the coefficient file: objects, arrays, numbers, strings
struct Json {
  enum Kind { kNull, kNum, kStr, kArr, kObj } kind = kNull;
  double num = 0;
  std::string str;
  std::vector<Json> arr;
  std::map<std::string, Json> obj;
  const Json &at(const std::string &k) const {
    auto it = obj.find(k);
    if (it == obj.end()) throw std::runtime_error("coefficient file: missing key " + k);
    return it->second;
  }
};

class Parser {
 public:
  explicit Parser(const std::string &text) : t_(text) {}
  Json value() {
    skip();
    if (p_ >= t_.size()) throw std::runtime_error("coefficient file: truncated");
    char c = t_[p_];
    Json j;
    if (c == '{') {
      j.kind = Json::kObj;
      ++p_;
      skip();
      if (t_[p_] == '}') {
        ++p_;
        return j;
      }
      while (true) {
        skip();
        std::string key = string();
        skip();
        expect(':');
        j.obj[key] = value();
        skip();
        if (t_[p_] == ',') {
          ++p_;
          continue;
        }
        expect('}');
        return j;
      }
    }
    if (c == '[') {
      j.kind = Json::kArr;
      ++p_;
      skip();
      if (t_[p_] == ']') {
        ++p_;
        return j;
      }
      while (true) {
        j.arr.push_back(value());
        skip();
        if (t_[p_] == ',') {
          ++p_;
          continue;
        }
        expect(']');
        return j;
      }
    }
    if (c == '"') {
      j.kind = Json::kStr;
      j.str = string();
      return j;
    }
    if (t_.compare(p_, 4, "null") == 0 || t_.compare(p_, 4, "true") == 0) {
      p_ += 4;
      return j;
    }
    if (t_.compare(p_, 5, "false") == 0) {
      p_ += 5;
      return j;
    }
    size_t used = 0;
    j.kind = Json::kNum;
    j.num = std::stod(t_.substr(p_, 40), &used);
    p_ += used;
    return j;
  }

 private:
  void skip() {
    while (p_ < t_.size() && std::isspace(static_cast<unsigned char>(t_[p_]))) ++p_;
  }
  void expect(char c) {
    skip();
    if (p_ >= t_.size() || t_[p_] != c) throw std::runtime_error(std::string("coefficient file: expected ") + c);
    ++p_;
  }
  std::string string() {
    expect('"');
    std::string s;
    while (t_[p_] != '"') s += t_[p_++];
    ++p_;
    return s;
  }
  const std::string &t_;
  size_t p_ = 0;
};

}  // namespace

namespace {

Json read_json(const std::string &path) {
  std::ifstream f(path);
  if (!f) throw std::runtime_error("cannot open " + path);
  std::stringstream ss;
  ss << f.rdbuf();
  std::string text = ss.str();
  return Parser(text).value();
}

std::vector<int32_t> int_list(const Json &j) {
  std::vector<int32_t> v;
  for (const Json &e : j.arr) v.push_back(static_cast<int32_t>(e.num));
  return v;
}

}  // namespace

ChzCoefficients ChzCoefficients::load(const std::string &path) {
  Json root = read_json(path);
  const char *names[4] = {"A", "B", "C", "D"};
  ChzCoefficients c;
  for (int s = 0; s < 4; ++s) {
    const Json &st = root.at("stages").at(names[s]);
    HalfBand &hb = c.stage[s];
    hb.name = names[s];
    hb.side = int_list(st.at("side_int"));
    hb.centre = static_cast<int32_t>(st.at("centre_int").num);
    hb.out_shift = static_cast<int>(st.at("out_shift").num);
    if (static_cast<int>(hb.side.size()) != static_cast<int>(st.at("pairs").num))
      throw std::runtime_error("coefficient file: pair count of stage " + hb.name);
  }

  // BANK
  size_t slash = path.find_last_of('/');
  std::string bank_path = (slash == std::string::npos ? std::string() : path.substr(0, slash + 1)) + "meas_coef.json";
  Json bank = read_json(bank_path);
  MeasBankCoefficients &mb = c.bank;
  mb.proto = int_list(bank.at("coef"));
  if (static_cast<int>(mb.proto.size()) != MeasBankCoefficients::kTaps ||
      static_cast<int>(bank.at("taps").num) != MeasBankCoefficients::kTaps ||
      static_cast<int>(bank.at("branches").num) != MeasBankCoefficients::kBranches)
    throw std::runtime_error(bank_path + ": prototype is not 192 taps in 16 branches");
  const double pi = 3.14159265358979323846;
  for (int n = 0; n < 32; ++n) {
    mb.rot_cos[n] = static_cast<int32_t>(std::lround(2048.0 * std::cos(pi * n / 16.0)));
    mb.rot_sin[n] = static_cast<int32_t>(std::lround(2048.0 * std::sin(pi * n / 16.0)));
  }
  for (int e = 0; e < 16; ++e) {
    mb.twiddle_cos[e] = static_cast<int32_t>(std::lround(1024.0 * std::cos(2.0 * pi * e / 16.0)));
    mb.twiddle_sin[e] = static_cast<int32_t>(std::lround(1024.0 * std::sin(2.0 * pi * e / 16.0)));
  }

  // The shipped tables and shifts must be the ones the notes define.
  auto same = [&](const char *key, const int32_t *want, int n) {
    std::vector<int32_t> got = int_list(bank.at(key));
    if (static_cast<int>(got.size()) != n) return false;
    for (int i = 0; i < n; ++i)
      if (got[i] != want[i]) return false;
    return true;
  };
  if (!same("rot_cos", mb.rot_cos, 32) || !same("rot_sin", mb.rot_sin, 32) ||
      !same("twiddle_cos", mb.twiddle_cos, 16) || !same("twiddle_sin", mb.twiddle_sin, 16))
    throw std::runtime_error(bank_path + ": rotation or twiddle table differs from its definition");
  if (static_cast<int>(bank.at("rot_frac").num) != 11 || static_cast<int>(bank.at("twiddle_frac").num) != 10 ||
      static_cast<int>(bank.at("branch_shift").num) != 8 || static_cast<int>(bank.at("out_shift").num) != 3 ||
      static_cast<int>(bank.at("leg_saturation").num) != 32767)
    throw std::runtime_error(bank_path + ": word shifts differ from the bank arithmetic");
  return c;
}

// ROUTES
ChzRoute chz_route(unsigned bw, unsigned primary) {
  ChzRoute r;
  bw &= 3;
  unsigned p = primary & 7;
  // Shift that brings a subchannel below the centre up, or one above it down
  auto dir = [](unsigned upper) { return upper ? -1 : +1; };
  r.data_b = bw == 3 ? dir((p >> 2) & 1) : 0;
  r.data_c = bw >= 2 ? dir((p >> 1) & 1) : 0;
  r.data_dp = bw >= 1 ? dir(p & 1) : 0;
  r.data_ds = bw >= 1 ? dir(!(p & 1)) : 0;
  return r;
}

int meas_bin(unsigned bw, int leg) {
  static const int kOffset[4] = {0, 1, 2, 4};
  int d = (leg - kOffset[bw & 3] + kLegs) % kLegs;
  return d < 4 ? d : d + 8;
}

// LINES
void ChzLine::add(uint32_t ts, Cplx v) {
  if (!has_) {
    first_ = ts;
    has_ = true;
  }
  newest_ = ts;
  buf_[(ts / spacing_) & (kSize - 1)] = v;
}

Cplx ChzLine::get(uint32_t ts) const {
  if (!has_ || ts_diff(ts, first_) < 0 || ts_diff(ts, newest_) > 0) return Cplx();
  return buf_[(ts / spacing_) & (kSize - 1)];
}

// TREES
ChzTree::ChzTree(const ChzCoefficients &coef)
    : coef_(coef), input_(1), a_(2), w160_(2), b_(4), c_(8), dp_(16), ds_(16), bank_(coef.bank) {
  reset();
}

void ChzTree::reset() {
  for (ChzLine *l : {&input_, &a_, &w160_, &b_, &c_, &dp_, &ds_}) l->reset();
  bank_.reset();
}

void ChzTree::clear_meas(uint32_t ts) { bank_.clear(ts); }

static Cplx rotate(Cplx x, int rot, uint32_t n) {
  if (rot == 0) return x;
  unsigned q = (rot > 0 ? n : (4 - (n & 3))) & 3;
  switch (q) {
    case 0: return x;
    case 1: return {-x.q, x.i};
    case 2: return {-x.i, -x.q};
    default: return {x.q, -x.i};
  }
}

void ChzTree::run(const HalfBand &hb, const ChzLine &in, ChzLine &out, int rot, ChzLine *fine) {
  if (!in.has()) return;
  const int isp = in.spacing(), osp = out.spacing();
  const int reach = hb.half() * isp;
  // next output timestamp
  uint32_t next;
  if (out.has())
    next = (out.newest() + osp) & kTsMask;
  else {
    uint32_t base = (in.newest() - reach) & kTsMask;
    next = (base + (osp - base % osp) % osp) & kTsMask;
  }
  while (ts_diff(in.newest(), (next + reach) & kTsMask) >= 0) {
    int64_t acc_i = 0, acc_q = 0;
    Cplx c = rotate(in.get(next), rot, next / isp);
    acc_i += static_cast<int64_t>(hb.centre) * c.i;
    acc_q += static_cast<int64_t>(hb.centre) * c.q;
    for (size_t k = 0; k < hb.side.size(); ++k) {
      uint32_t d = static_cast<uint32_t>((2 * k + 1) * isp);
      uint32_t tl = (next - d) & kTsMask, tr = (next + d) & kTsMask;
      Cplx l = rotate(in.get(tl), rot, tl / isp), r = rotate(in.get(tr), rot, tr / isp);
      acc_i += static_cast<int64_t>(hb.side[k]) * (l.i + r.i);
      acc_q += static_cast<int64_t>(hb.side[k]) * (l.q + r.q);
    }
    auto fin = [](int64_t a, int shift) {
      int64_t y = (a + (1ll << (shift - 1))) >> shift;
      return static_cast<int32_t>(y > 32767 ? 32767 : (y < -32767 ? -32767 : y));
    };
    out.add(next, {fin(acc_i, hb.out_shift), fin(acc_q, hb.out_shift)});

    // second rounding of the same sum, kAFine bits finer
    if (fine) fine->add(next, {fin(acc_i, hb.out_shift - kAFine), fin(acc_q, hb.out_shift - kAFine)});
    next = (next + osp) & kTsMask;
  }
}

void ChzTree::push(uint32_t ts, int i, int q, const ChzRoute &route, unsigned bw, bool meas_zero) {
  input_.add(ts, {i, q});
  const HalfBand *st = coef_.stage;
  run(st[0], input_, a_, 0, &w160_);
  run(st[1], a_, b_, route.data_b);
  run(st[2], b_, c_, route.data_c);
  run(st[3], c_, dp_, route.data_dp);
  run(st[3], c_, ds_, route.data_ds);
  bank_.push(ts, i, q, bw, meas_zero);
}

bool ChzTree::data_leg(int stream, uint32_t ts, Cplx &out) const {
  const ChzLine *l = nullptr;
  switch (stream) {
    case kP20: l = &dp_; break;
    case kS20: l = &ds_; break;
    case kP40: l = &c_; break;
    case kP80: l = &b_; break;
    default: l = &w160_; break;
  }
  if (!l->ready(ts)) return false;
  out = l->get(ts);
  return true;
}

// MEASUREMENT BANK
namespace {

constexpr int kClearReach = 32;  // GDF_MEAS_TREE_LAT: a clear reaches the beats not yet valid
constexpr size_t kClearsKept = 8;

// j^m times (i, q)
void turn(int64_t &i, int64_t &q, int m) {
  int64_t t;
  switch (m & 3) {
    case 1: t = i; i = -q; q = t; break;
    case 2: i = -i; q = -q; break;
    case 3: t = i; i = q; q = -t; break;
    default: break;
  }
}

int32_t leg_sat(int64_t v) { return static_cast<int32_t>(v > 32767 ? 32767 : (v < -32767 ? -32767 : v)); }

}  // namespace

void MeasBank::reset() {
  rotated_.reset();
  clears_.clear();
  cached_ = false;
  ++version_;
}

void MeasBank::clear(uint32_t ts) {
  clears_.push_back(ts);
  if (clears_.size() > kClearsKept) clears_.pop_front();
  cached_ = false;
  ++version_;
}

void MeasBank::push(uint32_t ts, int i, int q, unsigned bw, bool zero) {
  Cplx r;
  if (!zero) {
    unsigned n = (bw & 3) ? (ts & 31) : 0;
    int64_t c = coef_.rot_cos[n], s = coef_.rot_sin[n];
    r.i = static_cast<int32_t>((i * c + q * s + 1024) >> 11);
    r.q = static_cast<int32_t>((q * c - i * s + 1024) >> 11);
  }
  rotated_.add(ts, r);
}

bool MeasBank::leg(int leg, uint32_t tau, unsigned bw, Cplx &out) const {
  if (!rotated_.has() || ts_diff(rotated_.newest(), tau) < 0 || (tau & 15) != 0) return false;
  if (!cached_ || cached_tau_ != tau || cached_version_ != version_) {
    beat(tau, cached_bins_);
    cached_ = true;
    cached_tau_ = tau;
    cached_version_ = version_;
  }
  int k = meas_bin(bw, leg);
  out = cached_bins_[k < 4 ? k : k - 8];
  return true;
}

// Bins 0 to 3 and 12 to 15 of beat tau, in that order
void MeasBank::beat(uint32_t tau, Cplx bins[kLegs]) const {
  // samples up to the latest clear seen before the beat is valid read as zero
  bool horizon = false;
  uint32_t zero_to = 0;
  for (uint32_t c : clears_)
    if (ts_diff((tau + kClearReach) & kTsMask, c) > 0) {
      horizon = true;
      zero_to = c;
    }
  auto sample = [&](uint32_t t) {
    if (horizon && ts_diff(t, zero_to) <= 0) return Cplx();
    return rotated_.get(t);
  };

  // BRANCH SUMS
  int64_t v_i[16], v_q[16];
  for (int b = 0; b < 16; ++b) {
    int64_t a_i = 0, a_q = 0;
    for (int j = 0; j < 12; ++j) {
      Cplx r = sample((tau - static_cast<uint32_t>(16 * j + b)) & kTsMask);
      int64_t c = coef_.proto[16 * j + b];
      a_i += c * r.i;
      a_q += c * r.q;
    }
    v_i[b] = (a_i + 128) >> 8;
    v_q[b] = (a_q + 128) >> 8;
  }

  // FIRST DFT STEP AND TWIDDLES
  int64_t z_i[4][4], z_q[4][4];
  for (int n3 = 0; n3 < 4; ++n3)
    for (int kp = 0; kp < 4; ++kp) {
      int64_t u_i = 0, u_q = 0;
      for (int n = 0; n < 4; ++n) {
        int64_t x_i = v_i[4 * n + n3], x_q = v_q[4 * n + n3];
        turn(x_i, x_q, n * kp);
        u_i += x_i;
        u_q += x_q;
      }
      int e = n3 * kp;
      int64_t tc = coef_.twiddle_cos[e], ts = coef_.twiddle_sin[e];
      z_i[n3][kp] = (u_i * tc - u_q * ts + 512) >> 10;
      z_q[n3][kp] = (u_i * ts + u_q * tc + 512) >> 10;
    }

  // SECOND DFT STEP
  static const int kBins[kLegs] = {0, 1, 2, 3, 12, 13, 14, 15};
  for (int slot = 0; slot < kLegs; ++slot) {
    int k = kBins[slot], kp = k % 4, k3 = k / 4;
    int64_t y_i = 0, y_q = 0;
    for (int n3 = 0; n3 < 4; ++n3) {
      int64_t x_i = z_i[n3][kp], x_q = z_q[n3][kp];
      turn(x_i, x_q, n3 * k3);
      y_i += x_i;
      y_q += x_q;
    }
    bins[slot] = {leg_sat((y_i + 4) >> 3), leg_sat((y_q + 4) >> 3)};
  }
}

}  // namespace gdf
