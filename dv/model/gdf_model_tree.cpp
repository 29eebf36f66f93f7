#include <cctype>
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

ChzCoefficients ChzCoefficients::load(const std::string &path) {
  std::ifstream f(path);
  if (!f) throw std::runtime_error("cannot open " + path);
  std::stringstream ss;
  ss << f.rdbuf();
  std::string text = ss.str();
  Json root = Parser(text).value();
  const char *names[5] = {"A", "B", "C", "D", "MA"};
  ChzCoefficients c;
  for (int s = 0; s < 5; ++s) {
    const Json &st = root.at("stages").at(names[s]);
    HalfBand &hb = c.stage[s];
    hb.name = names[s];
    for (const Json &v : st.at("side_int").arr) hb.side.push_back(static_cast<int32_t>(v.num));
    hb.centre = static_cast<int32_t>(st.at("centre_int").num);
    hb.out_shift = static_cast<int>(st.at("out_shift").num);
    if (static_cast<int>(hb.side.size()) != static_cast<int>(st.at("pairs").num))
      throw std::runtime_error("coefficient file: pair count of stage " + hb.name);
  }
  const char *fir_names[3] = {"MB", "MC", "MD"};
  for (int s = 0; s < 3; ++s) {
    const Json &st = root.at("stages").at(fir_names[s]);
    MeasFir &fir = c.meas[s];
    fir.name = fir_names[s];
    for (const Json &v : st.at("taps_int").arr) fir.taps.push_back(static_cast<int32_t>(v.num));
    fir.out_shift = static_cast<int>(st.at("out_shift").num);
    if (static_cast<int>(fir.taps.size()) != static_cast<int>(st.at("taps").num))
      throw std::runtime_error("coefficient file: tap count of stage " + fir.name);
  }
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
  // legs past the channel run too: at 20 MHz each carries the channel, at 40 and 80 MHz they repeat
  for (unsigned k = 0; k < kLegs; ++k) r.meas_defined[k] = true;
  for (unsigned g = 0; g < 2; ++g) r.meas_b[g] = bw == 3 ? dir(g) : 0;
  for (unsigned j = 0; j < 4; ++j) r.meas_c[j] = bw >= 2 ? dir(j & 1) : 0;
  for (unsigned k = 0; k < kLegs; ++k) r.meas_d[k] = bw >= 1 ? dir(k & 1) : 0;
  return r;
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
    : coef_(coef), input_(1), meas_input_(1), a_(2), w160_(2), b_(4), c_(8), dp_(16), ds_(16), ma_(2) {
  for (auto &l : mb_) l = ChzLine(4);
  for (auto &l : mc_) l = ChzLine(8);
  for (auto &l : md_) l = ChzLine(16);
  reset();
}

void ChzTree::reset() {
  for (ChzLine *l : {&input_, &meas_input_, &a_, &w160_, &b_, &c_, &dp_, &ds_, &ma_}) l->reset();
  for (auto &l : mb_) l.reset();
  for (auto &l : mc_) l.reset();
  for (auto &l : md_) l.reset();
}

void ChzTree::clear_meas(uint32_t ts) {
  (void)ts;
  meas_input_.reset();
  ma_.reset();
  for (auto &l : mb_) l.reset();
  for (auto &l : mc_) l.reset();
  for (auto &l : md_) l.reset();
}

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

// Output tau takes the newest input at tau and the N - 1 before it.
void ChzTree::run(const MeasFir &fir, const ChzLine &in, ChzLine &out, int rot) {
  if (!in.has()) return;
  const int isp = in.spacing(), osp = out.spacing();
  uint32_t next;
  if (out.has())
    next = (out.newest() + osp) & kTsMask;
  else {
    // start as far back as the taps reach, so that outputs over a zero history exist
    uint32_t base = (in.newest() - static_cast<uint32_t>((fir.taps.size() - 1) * isp)) & kTsMask;
    next = (base + (osp - base % osp) % osp) & kTsMask;
  }
  while (ts_diff(in.newest(), next) >= 0) {
    int64_t acc_i = 0, acc_q = 0;
    for (size_t k = 0; k < fir.taps.size(); ++k) {
      uint32_t t = (next - static_cast<uint32_t>(k * isp)) & kTsMask;
      Cplx x = rotate(in.get(t), rot, t / isp);
      acc_i += static_cast<int64_t>(fir.taps[k]) * x.i;
      acc_q += static_cast<int64_t>(fir.taps[k]) * x.q;
    }
    auto fin = [](int64_t a, int shift) {
      int64_t y = (a + (1ll << (shift - 1))) >> shift;
      return static_cast<int32_t>(y > 32767 ? 32767 : (y < -32767 ? -32767 : y));
    };
    out.add(next, {fin(acc_i, fir.out_shift), fin(acc_q, fir.out_shift)});
    next = (next + osp) & kTsMask;
  }
}

void ChzTree::push(uint32_t ts, int i, int q, const ChzRoute &route, bool meas_zero) {
  input_.add(ts, {i, q});
  meas_input_.add(ts, meas_zero ? Cplx() : Cplx{i, q});
  const HalfBand *st = coef_.stage;
  run(st[0], input_, a_, 0, &w160_);
  run(st[1], a_, b_, route.data_b);
  run(st[2], b_, c_, route.data_c);
  run(st[3], c_, dp_, route.data_dp);
  run(st[3], c_, ds_, route.data_ds);
  run(st[4], meas_input_, ma_, 0);
  for (int h = 0; h < 2; ++h) run(coef_.meas[0], ma_, mb_[h], route.meas_b[h]);
  for (int f = 0; f < 4; ++f) run(coef_.meas[1], mb_[f >> 1], mc_[f], route.meas_c[f]);
  for (int k = 0; k < 8; ++k) run(coef_.meas[2], mc_[k >> 1], md_[k], route.meas_d[k]);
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

bool ChzTree::meas_leg(int leg, uint32_t ts, Cplx &out) const {
  if (!md_[leg].ready(ts)) return false;
  out = md_[leg].get(ts);
  return true;
}

}  // namespace gdf
