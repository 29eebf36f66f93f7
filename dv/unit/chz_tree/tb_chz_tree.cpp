// Tone, rejection and double-precision checks of the data and measurement trees.
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_chz_tree_top.h"
#include "gdf_model.h"
#include "verilated.h"

typedef std::complex<double> cd;

// A half-band stage lists its side pairs, the bank (BANK) its 192 prototype taps.
struct Stage {
    int pairs = 0;
    int gain = 1;
    std::vector<double> side;
    std::vector<long> side_int;
};

// The w160 word keeps two bits below the ADC LSB, and stage B takes the unit-gain word.
static const int W160_GAIN = 4;

static std::map<std::string, Stage> g_stage;
static std::map<std::string, int> g_lat;
static int g_fail = 0;

static void fail(const char *msg) {
    std::printf("  FAIL %s\n", msg);
    g_fail++;
}

static bool load_coefs(const char *path) {
    std::ifstream in(path);
    std::string line;
    while (std::getline(in, line)) {
        std::istringstream ss(line);
        std::string name;
        Stage s;
        ss >> name >> s.pairs >> s.gain;
        // the bank line carries the coefficient scale in place of a gain
        double scale = (name == "BANK") ? std::ldexp(1.0, s.gain) : 131072.0;
        long v;
        while (ss >> v) {
            s.side.push_back(v / scale);
            s.side_int.push_back(v);
        }
        if ((int)s.side.size() != s.pairs) return false;
        g_stage[name] = s;
    }
    for (const char *n : {"A", "B", "C", "D", "BANK"})
        if (!g_stage.count(n)) return false;
    return g_stage["BANK"].pairs == 192;
}

// Reads the numeric stage latencies of gdf_chz_lat.vh.
static bool load_lat(const char *path) {
    std::ifstream in(path);
    std::string line;
    while (std::getline(in, line)) {
        char name[64];
        int value;
        if (std::sscanf(line.c_str(), " localparam integer %63s = %d;", name, &value) == 2) g_lat[name] = value;
    }
    const char *need[] = {"GDF_CHZ_LAT_A", "GDF_CHZ_LAT_B", "GDF_CHZ_LAT_C", "GDF_CHZ_LAT_D", "GDF_MEAS_TREE_LAT"};
    for (const char *n : need)
        if (!g_lat.count(n)) return false;
    return true;
}

// DOUBLE-PRECISION MODEL
// x[n] sits at timestamp n*step, y[m] at timestamp 2*m*step.
static std::vector<cd> halfband(const std::vector<cd> &x, const Stage &s) {
    size_t outs = x.size() / 2;
    std::vector<cd> y(outs);
    auto at = [&](long n) { return (n >= 0 && n < (long)x.size()) ? x[n] : cd(0, 0); };
    for (size_t m = 0; m < outs; m++) {
        long c = 2 * (long)m;
        cd acc = 0.5 * at(c);
        for (int i = 0; i < s.pairs; i++) acc += s.side[i] * (at(c - 2 * i - 1) + at(c + 2 * i + 1));
        y[m] = acc * (double)s.gain;
    }
    return y;
}

// Bank leg centred at fc MHz: the input mixed down by fc, filtered by the prototype at a gain
// of 8 and taken at every timestamp that is a multiple of 16. y[m] sits at timestamp 16m.
static std::vector<cd> bank_leg(const std::vector<cd> &x, double fc) {
    const Stage &h = g_stage["BANK"];
    size_t outs = x.size() / 16;
    std::vector<cd> y(outs);
    for (size_t m = 0; m < outs; m++) {
        long tau = 16 * (long)m;
        cd acc = 0;
        for (int n = 0; n < h.pairs; n++) {
            long t = tau - n;
            if (t < 0) break;
            acc += h.side[n] * x[t] * std::polar(1.0, -2.0 * M_PI * fc * (double)t / 320.0);
        }
        y[m] = 8.0 * acc;
    }
    return y;
}

// Centre of the slot that leg k carries: subchannel k inside the channel, and past it the slot
// that the bin mapping of the bank notes gives.
static double bank_centre(int bw, int k) {
    int off = (bw == 20) ? 0 : (bw == 40) ? 1 : (bw == 80) ? 2 : 4;
    int d = ((k - off) % 8 + 8) % 8;
    int bin = (d < 4) ? d : d - 8;
    return 20.0 * bin + ((bw == 20) ? 0.0 : 10.0);
}

// Multiplies sample n by j^(turn*n): a shift by turn quarters of the rate.
static std::vector<cd> rotate(const std::vector<cd> &x, int turn) {
    std::vector<cd> y(x.size());
    const cd j(0, 1);
    for (size_t n = 0; n < x.size(); n++) {
        int r = (int)(((long)turn * (long)n) % 4 + 4) % 4;
        cd f = (r == 0) ? cd(1, 0) : (r == 1) ? j : (r == 2) ? cd(-1, 0) : -j;
        y[n] = x[n] * f;
    }
    return y;
}

struct Legs {
    std::vector<cd> w160, p80, p40, p20, s20;
    std::vector<cd> meas[8];
};

static int centre_mhz(int bw, int k) { return -bw / 2 + 10 + 20 * k; }

static void model(const std::vector<cd> &x, int bw, int p, Legs &out) {
    int tb = (bw == 160) ? ((p < 4) ? 1 : -1) : 0;
    int tc = (bw >= 80) ? (((p >> 1) & 1) ? -1 : 1) : 0;
    int td = (bw >= 40) ? ((p & 1) ? -1 : 1) : 0;
    std::vector<cd> unit = halfband(x, g_stage["A"]);
    out.w160.resize(unit.size());
    for (size_t n = 0; n < unit.size(); n++) out.w160[n] = unit[n] * (double)W160_GAIN;
    out.p80 = halfband(rotate(unit, tb), g_stage["B"]);
    out.p40 = halfband(rotate(out.p80, tc), g_stage["C"]);
    out.p20 = halfband(rotate(out.p40, td), g_stage["D"]);
    out.s20 = halfband(rotate(out.p40, -td), g_stage["D"]);
    for (int k = 0; k < 8; k++) out.meas[k] = bank_leg(x, bank_centre(bw, k));
}

// RTL RUN
struct Capture {
    std::map<long, cd> w160, p80, p40, p20, s20;
    std::map<long, cd> meas[8];
};

static double s16(uint32_t v) { return (double)(int16_t)(v & 0xffff); }

static bool spacing_ok(const char *name, std::vector<long> &cycles, int spacing) {
    for (size_t i = 1; i < cycles.size(); i++)
        if (cycles[i] - cycles[i - 1] != spacing) {
            char msg[128];
            std::snprintf(msg, sizeof msg, "%s strobe spacing %ld, expected %d", name, cycles[i] - cycles[i - 1],
                          spacing);
            fail(msg);
            return false;
        }
    return true;
}

static void run_rtl(const std::vector<cd> &x, int bw, int p, Capture &cap, long clear_cycle = -1) {
    auto top = std::make_unique<Vtb_chz_tree_top>();
    const int lat_w160 = g_lat["GDF_CHZ_LAT_A"];
    const int lat_p80 = lat_w160 + g_lat["GDF_CHZ_LAT_B"];
    const int lat_p40 = lat_p80 + g_lat["GDF_CHZ_LAT_C"];
    const int lat_p20 = lat_p40 + g_lat["GDF_CHZ_LAT_D"];
    const int lat_meas = g_lat["GDF_MEAS_TREE_LAT"];
    const int adc_lat = 2;
    top->cfg_bw = (bw == 20) ? 0 : (bw == 40) ? 1 : (bw == 80) ? 2 : 3;
    top->cfg_primary = p;
    top->clear = 0;
    top->in_i = 0;
    top->in_q = 0;
    top->rst_n = 0;
    top->clk = 0;
    top->eval();
    for (int i = 0; i < 3; i++) {
        top->clk = 1;
        top->eval();
        top->clk = 0;
        top->eval();
    }
    top->rst_n = 1;
    top->eval();

    std::vector<long> cyc_w160, cyc_p80, cyc_p40, cyc_p20, cyc_meas;
    const long cycles = (long)x.size() + adc_lat;
    // Watchdog: the loop is bounded by the stimulus length.
    for (long c = 0; c < cycles; c++) {
        long ts_in = c - adc_lat;
        cd v = (ts_in >= 0) ? x[ts_in] : cd(0, 0);
        top->in_i = (uint16_t)(int)v.real() & 0xfff;
        top->in_q = (uint16_t)(int)v.imag() & 0xfff;
        top->clear = (c == clear_cycle);
        top->eval();
        auto grab = [&](std::map<long, cd> &m, std::vector<long> *cyc, int lat, int spacing, double re, double im,
                        const char *name) {
            long ts = c - adc_lat - lat;
            if (cyc) cyc->push_back(c);
            if (((ts % spacing) + spacing) % spacing != 0) {
                char msg[128];
                std::snprintf(msg, sizeof msg, "%s beat at timestamp %ld, not a multiple of %d", name, ts, spacing);
                fail(msg);
            }
            m[ts] = cd(re, im);
        };
        if (top->w160_valid)
            grab(cap.w160, &cyc_w160, lat_w160, 2, s16(top->w160_i), s16(top->w160_q), "w160");
        if (top->p80_valid) grab(cap.p80, &cyc_p80, lat_p80, 4, s16(top->p80_i), s16(top->p80_q), "p80");
        if (top->p40_valid) grab(cap.p40, &cyc_p40, lat_p40, 8, s16(top->p40_i), s16(top->p40_q), "p40");
        if (top->p20_valid) {
            grab(cap.p20, &cyc_p20, lat_p20, 16, s16(top->p20_i), s16(top->p20_q), "p20");
            grab(cap.s20, nullptr, lat_p20, 16, s16(top->s20_i), s16(top->s20_q), "s20");
        }
        if (top->meas_valid) {
            cyc_meas.push_back(c);
            for (int k = 0; k < 8; k++)
                grab(cap.meas[k], nullptr, lat_meas, 16, s16(top->meas_i[k / 2] >> (16 * (k % 2))),
                     s16(top->meas_q[k / 2] >> (16 * (k % 2))), "meas");
        }
        top->clk = 1;
        top->eval();
        top->clk = 0;
        top->eval();
    }
    top->final();
    spacing_ok("w160", cyc_w160, 2);
    spacing_ok("p80", cyc_p80, 4);
    spacing_ok("p40", cyc_p40, 8);
    spacing_ok("p20", cyc_p20, 16);
    spacing_ok("meas", cyc_meas, 16);
    if (cyc_p20.empty() || cyc_meas.empty()) fail("no p20 or measurement beats");
}

// CHECKS
// Error of the RTL against the model on the last `window` samples of a leg, in dB
// against a full-scale tone of that leg.
static double error_dbfs(const std::map<long, cd> &rtl, const std::vector<cd> &ref, int step, int gain,
                         long ts_end, int window) {
    double err = 0.0;
    int n = 0;
    for (int i = 0; i < window; i++) {
        long ts = ts_end - (long)(window - i) * step;
        long idx = ts / step;
        auto it = rtl.find(ts);
        if (it == rtl.end() || idx < 0 || idx >= (long)ref.size()) return 1e9;
        err += std::norm(it->second - ref[idx]);
        n++;
    }
    double full = 2047.0 * gain;
    return 10.0 * std::log10(err / n / (full * full) + 1e-30);
}

// Amplitude of the tone at `f_mhz` (output frequency) and rms of the rest.
static void tone_fit(const std::map<long, cd> &rtl, int step, double f_mhz, long ts_end, int window, double &amp,
                     double &rms) {
    cd acc = 0;
    double pow_sum = 0;
    for (int i = 0; i < window; i++) {
        long ts = ts_end - (long)(window - i) * step;
        auto it = rtl.find(ts);
        cd v = (it == rtl.end()) ? cd(0, 0) : it->second;
        double ph = -2.0 * M_PI * f_mhz * 1e6 * ts / 320e6;
        acc += v * cd(std::cos(ph), std::sin(ph));
        pow_sum += std::norm(v);
    }
    amp = std::abs(acc) / window;
    rms = std::sqrt(pow_sum / window);
}

static std::vector<cd> tone(long n, double f_mhz, double a) {
    std::vector<cd> x(n);
    for (long t = 0; t < n; t++) {
        double ph = 2.0 * M_PI * f_mhz * 1e6 * t / 320e6;
        x[t] = cd(std::round(a * std::cos(ph)), std::round(a * std::sin(ph)));
    }
    return x;
}

// Integer stage A with the w160 rounding of the tree notes: 2^14 added, 15 bits
// shifted off, symmetric saturation. Returns the number of beats that differ.
static long w160_exact(const std::vector<cd> &x, const std::map<long, cd> &rtl, long ts_lo, long ts_hi) {
    const Stage &a = g_stage["A"];
    auto at = [&](long t, bool q) -> int64_t {
        if (t < 0 || t >= (long)x.size()) return 0;
        return (int64_t)(q ? x[t].imag() : x[t].real());
    };
    auto round_sat = [](int64_t acc) {
        int64_t y = acc >= 0 ? acc / 32768 : -((-acc + 32767) / 32768);
        return (double)std::max<int64_t>(-32767, std::min<int64_t>(32767, y));
    };
    long bad = 0;
    for (long ts = ts_lo; ts < ts_hi; ts += 2) {
        int64_t acc[2];
        for (int q = 0; q < 2; q++) {
            acc[q] = 65536 * at(ts, q) + 16384;
            for (int i = 0; i < a.pairs; i++)
                acc[q] += (int64_t)a.side_int[i] * (at(ts - 2 * i - 1, q) + at(ts + 2 * i + 1, q));
        }
        auto it = rtl.find(ts);
        if (it == rtl.end() || it->second != cd(round_sat(acc[0]), round_sat(acc[1]))) {
            if (bad == 0)
                std::printf("  w160 at ts %ld: expected (%.0f, %.0f)\n", ts, round_sat(acc[0]), round_sat(acc[1]));
            bad++;
        }
    }
    return bad;
}

// BIT-EXACT BANK RUN
// Random input with clears and width changes at clears, every beat of every leg compared with the
// integer bank model. A burst phased onto leg 1 at 20 MHz drives the output into saturation.
static void bank_exact(const gdf::MeasBankCoefficients &coef) {
    struct Event {
        long cycle;
        bool clear;
        int bw;  // width code from this cycle on
    };
    // a clear on a valid cycle (c = 2 mod 16), two clears 10 cycles apart, and width changes both in
    // the clear cycle and in the cycle after it, as the top level does at a swap
    const Event events[] = {{5, true, 0},      {994, true, 3},    {2500, true, 3},   {2501, false, 1},
                            {2510, true, 1},   {4002, true, 2},   {6000, true, 2},   {6001, false, 0},
                            {7777, true, 0},   {7778, false, 3},  {9000, true, 3},   {10400, true, 0}};
    const long cycles = 12800;
    const long burst_tau = 11200;  // leg 1 beat the burst is phased onto
    const long adc_lat = 2, lat_meas = g_lat["GDF_MEAS_TREE_LAT"];
    std::mt19937 rng(777);
    std::uniform_int_distribution<int> u(-2048, 2047);

    auto top = std::make_unique<Vtb_chz_tree_top>();
    gdf::MeasBank bank(coef);
    top->cfg_bw = 0;
    top->cfg_primary = 0;
    top->clear = 0;
    top->in_i = 0;
    top->in_q = 0;
    top->rst_n = 0;
    top->clk = 0;
    top->eval();
    for (int i = 0; i < 3; i++) {
        top->clk = 1;
        top->eval();
        top->clk = 0;
        top->eval();
    }
    top->rst_n = 1;
    top->eval();

    int bw = 0;
    size_t next = 0;
    long beats = 0, bad = 0, saturated = 0, after_clear = 0;
    long last_clear = -1;
    for (long c = 0; c < cycles; c++) {
        bool clear = false;
        while (next < sizeof events / sizeof events[0] && events[next].cycle == c) {
            clear = clear || events[next].clear;
            bw = events[next].bw;
            next++;
        }
        const uint32_t ts = (uint32_t)(c - adc_lat) & gdf::kTsMask;
        int xi = u(rng), xq = u(rng);
        long n = burst_tau - (c - adc_lat);
        if (n >= 0 && n < 192) {
            double ph = 2.0 * M_PI * n / 16.0;
            int sc = (coef.proto[n] >= 0) ? 1 : -1;
            xi = (std::cos(ph) * sc >= 0) ? 2047 : -2047;
            xq = (std::sin(ph) * sc >= 0) ? -2047 : 2047;
        }
        top->in_i = (uint16_t)xi & 0xfff;
        top->in_q = (uint16_t)xq & 0xfff;
        top->clear = clear;
        top->cfg_bw = bw;
        top->eval();
        if (top->meas_valid && c > 5) {
            uint32_t tau = (uint32_t)(c - adc_lat - lat_meas) & gdf::kTsMask;
            beats++;
            if (last_clear >= 0 && c - last_clear <= lat_meas) after_clear++;
            for (int k = 0; k < 8; k++) {
                gdf::Cplx m;
                int di = (int16_t)((top->meas_i[k / 2] >> (16 * (k % 2))) & 0xffff);
                int dq = (int16_t)((top->meas_q[k / 2] >> (16 * (k % 2))) & 0xffff);
                bool have = bank.leg(k, tau, (unsigned)bw, m);
                if (std::abs(di) == 32767 || std::abs(dq) == 32767) saturated++;
                if (!have || di != m.i || dq != m.q) {
                    if (bad < 4)
                        std::printf("  bank cycle %ld width code %d leg %d tau %u: rtl (%d, %d) model (%d, %d)%s\n", c,
                                    bw, k, (unsigned)tau, di, dq, m.i, m.q, have ? "" : " not ready");
                    bad++;
                }
            }
        }
        if (clear) {
            bank.clear(ts);
            last_clear = c;
        }
        bank.push(ts, xi, xq, (unsigned)bw, clear);
        top->clk = 1;
        top->eval();
        top->clk = 0;
        top->eval();
    }
    top->final();
    std::printf("bank bit-exact: %ld beats, %ld within the clear reach, %ld saturated legs, %ld legs differ\n", beats,
                after_clear, saturated, bad);
    if (bad) fail("measurement legs differ from the integer bank model");
    if (beats < 700 || after_clear < 10 || saturated == 0) fail("bank bit-exact run did not reach its cases");
}

static const long N_SAMPLES = 6144;
static const int WINDOW = 128;

static double g_worst_w160 = -1e9;
static double g_worst_meas = -1e9;

static void compare_all(const Capture &cap, const Legs &ref, double &worst) {
    long end = N_SAMPLES - 2048;  // far from the end of the stimulus
    end -= end % 16;
    double e[6] = {error_dbfs(cap.w160, ref.w160, 2, W160_GAIN, end, WINDOW * 4),
                   error_dbfs(cap.p80, ref.p80, 4, 2, end, WINDOW * 2),
                   error_dbfs(cap.p40, ref.p40, 8, 4, end, WINDOW),
                   error_dbfs(cap.p20, ref.p20, 16, 8, end, WINDOW / 2),
                   error_dbfs(cap.s20, ref.s20, 16, 8, end, WINDOW / 2), -1e9};
    for (int k = 0; k < 8; k++) e[5] = std::max(e[5], error_dbfs(cap.meas[k], ref.meas[k], 16, 8, end, WINDOW / 2));
    for (double v : e) worst = std::max(worst, v);
    g_worst_w160 = std::max(g_worst_w160, e[0]);
    g_worst_meas = std::max(g_worst_meas, e[5]);
}

int main(int argc, char **argv) {
    Verilated::commandArgs(argc, argv);
    if (argc < 3 || !load_coefs(argv[1]) || !load_lat(argv[2])) {
        std::printf("FAIL chz_tree: cannot read coefficient table or latency include\n");
        return 1;
    }
    std::string only = (argc > 3) ? argv[3] : "";
    if (g_lat["GDF_MEAS_TREE_LAT"] + 2 != gdf::kMeasStampLat) {
        std::printf("FAIL chz_tree: GDF_MEAS_TREE_LAT %d, the bank notes give %d\n", g_lat["GDF_MEAS_TREE_LAT"],
                    gdf::kMeasStampLat - 2);
        return 1;
    }
    gdf::ChzCoefficients coef;
    try {
        coef = gdf::ChzCoefficients::load("dv/tests/cases/chz_coef.json");
    } catch (const std::exception &e) {
        std::printf("FAIL chz_tree: %s\n", e.what());
        return 1;
    }
    bank_exact(coef.bank);
    double worst_err = -1e9, worst_rej_data = 1e9, worst_rej_meas = 1e9, worst_gain_data = 0, worst_gain_meas = 0;
    const int widths[4] = {20, 40, 80, 160};
    std::mt19937 rng(12345);

    for (int bw : widths) {
        for (int p = 0; p < bw / 20; p++) {
            int cp = centre_mhz(bw, p);
            char msg[256];

            // In-band tone: the primary legs carry it at their gain, neighbouring measurement legs reject it.
            double f0 = cp + 2.5;
            std::vector<cd> x = tone(N_SAMPLES, f0, 1000.0);
            Capture cap;
            Legs ref;
            run_rtl(x, bw, p, cap);
            model(x, bw, p, ref);
            compare_all(cap, ref, worst_err);
            long end = N_SAMPLES - 2048;
            end -= end % 16;
            if (w160_exact(x, cap.w160, 1024, end) != 0) {
                std::snprintf(msg, sizeof msg, "W=%d p=%d w160 differs from the integer stage A", bw, p);
                fail(msg);
            }
            struct {
                const std::map<long, cd> *leg;
                int step, gain;
                double f_out;
                const char *name;
            } legs[4] = {{&cap.w160, 2, W160_GAIN, f0, "w160"},
                         {&cap.p80, 4, 2, f0 - ((bw == 160) ? ((p < 4) ? -40 : 40) : 0), "p80"},
                         {&cap.p40, 8, 4, 0, "p40"},
                         {&cap.p20, 16, 8, 2.5, "p20"}};
            int c80 = (bw == 160) ? ((p < 4) ? -40 : 40) : 0;
            int c40 = (bw >= 80) ? c80 + ((((p >> 1) & 1) == 0) ? -20 : 20) : 0;
            legs[2].f_out = f0 - c40;
            for (auto &l : legs) {
                double amp, rms;
                tone_fit(*l.leg, l.step, l.f_out, end, WINDOW, amp, rms);
                double dev = 20.0 * std::log10(amp / (1000.0 * l.gain));
                worst_gain_data = std::max(worst_gain_data, std::fabs(dev));
                if (std::fabs(dev) > 0.2) {
                    std::snprintf(msg, sizeof msg, "W=%d p=%d %s tone gain %.3f dB off", bw, p, l.name, dev);
                    fail(msg);
                }
            }
            for (int k = 0; k < bw / 20; k++) {
                double amp, rms;
                tone_fit(cap.meas[k], 16, 2.5, end, WINDOW / 2, amp, rms);
                if (k == p) {
                    double dev = 20.0 * std::log10(amp / 8000.0);
                    worst_gain_meas = std::max(worst_gain_meas, std::fabs(dev));
                    if (std::fabs(dev) > 1.0) {
                        std::snprintf(msg, sizeof msg, "W=%d leg %d tone gain %.3f dB off", bw, k, dev);
                        fail(msg);
                    }
                } else {
                    double rej = 20.0 * std::log10(8000.0 / std::max(rms, 1e-3));
                    worst_rej_meas = std::min(worst_rej_meas, rej);
                    if (rej < 35.0) {
                        std::snprintf(msg, sizeof msg, "W=%d leg %d rejects the tone of leg %d by %.2f dB", bw, k,
                                      p, rej);
                        fail(msg);
                    }
                }
            }
            if (bw >= 40) {
                int cs = cp + (((p & 1) == 0) ? 20 : -20);
                std::vector<cd> xs = tone(N_SAMPLES, cs + 2.5, 1000.0);
                Capture caps;
                run_rtl(xs, bw, p, caps);
                double amp, rms;
                tone_fit(caps.s20, 16, 2.5, end, WINDOW / 2, amp, rms);
                double dev = 20.0 * std::log10(amp / 8000.0);
                worst_gain_data = std::max(worst_gain_data, std::fabs(dev));
                if (std::fabs(dev) > 0.2) {
                    std::snprintf(msg, sizeof msg, "W=%d p=%d s20 tone gain %.3f dB off", bw, p, dev);
                    fail(msg);
                }
            }

            // Neighbour tone: the primary 20 leg rejects a tone 20 MHz away.
            int side = (cp + 20 < 150) ? 20 : -20;
            std::vector<cd> xn = tone(N_SAMPLES, cp + side + 2.5, 1000.0);
            Capture capn;
            run_rtl(xn, bw, p, capn);
            double amp, rms;
            tone_fit(capn.p20, 16, 2.5, end, WINDOW / 2, amp, rms);
            double rej = 20.0 * std::log10(8000.0 / std::max(rms, 1e-3));
            worst_rej_data = std::min(worst_rej_data, rej);
            if (rej < 45.0) {
                std::snprintf(msg, sizeof msg, "W=%d p=%d p20 rejects a neighbour by %.2f dB", bw, p, rej);
                fail(msg);
            }
            std::printf("W=%3d p=%d  done, failures so far %d\n", bw, p, g_fail);
        }

        // Random full-scale-ish input against the model.
        std::vector<cd> xr(N_SAMPLES);
        std::uniform_int_distribution<int> u(-1500, 1500);
        for (auto &v : xr) v = cd(u(rng), u(rng));
        Capture cap;
        Legs ref;
        run_rtl(xr, bw, bw / 20 - 1, cap);
        model(xr, bw, bw / 20 - 1, ref);
        compare_all(cap, ref, worst_err);
        if (w160_exact(xr, cap.w160, 1024, N_SAMPLES - 1024) != 0) fail("w160 differs from the integer stage A");
    }

    // Clear of the measurement tree: later outputs see a zero input history up to
    // the clear cycle, and the data tree runs on.
    {
        const long clear_cycle = 3000;
        std::vector<cd> xr(N_SAMPLES), xz;
        std::uniform_int_distribution<int> u(-1500, 1500);
        for (auto &v : xr) v = cd(u(rng), u(rng));
        xz = xr;
        for (long t = 0; t <= clear_cycle - 2; t++) xz[t] = cd(0, 0);
        Capture cap;
        Legs ref, refz;
        run_rtl(xr, 160, 2, cap, clear_cycle);
        model(xr, 160, 2, ref);
        model(xz, 160, 2, refz);
        int lat_meas = g_lat["GDF_MEAS_TREE_LAT"];
        long first = clear_cycle + 1 - 2 - lat_meas;
        first += (16 - (first % 16 + 16) % 16) % 16;
        double e_meas = -1e9, e_data = -1e9;
        for (int k = 0; k < 8; k++)
            e_meas = std::max(e_meas, error_dbfs(cap.meas[k], refz.meas[k], 16, 8, first + 64 * 16, 64));
        e_data = error_dbfs(cap.p20, ref.p20, 16, 8, 4096, 64);
        std::printf("clear: measurement error %.1f dBFS, p20 error %.1f dBFS\n", e_meas, e_data);
        worst_err = std::max(worst_err, std::max(e_meas, e_data));
        // The last output before the clear still carries the old history.
        long before = first - 16;
        auto it = cap.meas[2].find(before);
        if (it == cap.meas[2].end() || std::abs(it->second - ref.meas[2][before / 16]) > 4.0)
            fail("measurement output before the clear differs from the uncleared model");
    }

    std::printf("worst error against the double-precision model %.1f dBFS, w160 %.1f dBFS, measurement legs %.1f dBFS\n",
                worst_err, g_worst_w160, g_worst_meas);
    std::printf("worst data tone gain error %.3f dB, measurement %.3f dB\n", worst_gain_data, worst_gain_meas);
    std::printf("worst p20 neighbour rejection %.2f dB, measurement leg rejection of a tone in another leg %.2f dB\n",
                worst_rej_data, worst_rej_meas);
    if (worst_err > -60.0) fail("error against the double-precision model above -60 dBFS");
    if (g_fail) {
        std::printf("FAIL chz_tree: %d check(s) failed\n", g_fail);
        return 1;
    }
    std::printf("PASS chz_tree\n");
    return 0;
}
