#include "scoreboard.h"

#include <cinttypes>
#include <cstdarg>
#include <stdexcept>
#include <string>

#include "regs.h"

namespace {

const char *const kPortName[Scoreboard::NUM_PORTS] = {
    "p20",    "s20",    "p40",        "p80",      "w160", "rfic", "rx_start", "rx_end",
    "ofdm_en", "dsss_en", "cca_primary_busy", "cca_ed_bitmap", "cca_secondary", "apb"};

const char *const kCoefficients = "dv/tests/cases/chz_coef.json";

std::array<gdf::ConfigWord, gdf::kConfigWords> config_shape() {
  std::array<gdf::ConfigWord, gdf::kConfigWords> shape{};
  for (const Register &entry : register_map()) {
    if (!entry.shadowed) continue;
    const uint32_t word = (entry.addr - gdf::kConfigBase) >> 2;
    if (entry.addr < gdf::kConfigBase || word >= (uint32_t)gdf::kConfigWords) continue;
    shape[word].writable = entry.mask(Access::RW);
    shape[word].reset = entry.reset_value();
  }
  return shape;
}

uint32_t chain_field(uint64_t word, int chain, int width) {
  return (uint32_t)((word >> (width * chain)) & ((1ull << width) - 1));
}

}  // namespace

Scoreboard::Scoreboard(Checker &check, bool every) : check_(check), every_(every) {
  try {
    coefficients_.reset(new gdf::ChzCoefficients(gdf::ChzCoefficients::load(kCoefficients)));
    shape_ = config_shape();
    model_.reset(new gdf::TopModel(*coefficients_, shape_));
  } catch (const std::exception &error) {
    model_.reset();
    check_.error("scoreboard: reference model not built (%s)", error.what());
  }
}

void Scoreboard::restart() {
  if (!model_) return;
  model_->reset();
  running_ = true;
}

uint64_t Scoreboard::divergences() const {
  uint64_t total = 0;
  for (uint64_t count : count_) total += count;
  return total;
}

void Scoreboard::diverge(Port port, int64_t now, const char *format, ...) {
  const bool first = count_[port]++ == 0;
  if (!first && !every_) return;
  char detail[320];
  va_list args;
  va_start(args, format);
  vsnprintf(detail, sizeof detail, format, args);
  va_end(args);
  if (!first) {
    if (count_[port] <= 200) std::printf("scoreboard: %s at cycle %lld: %s\n", kPortName[port], (long long)now, detail);
    return;
  }
  std::string config;
  for (int w = 1; w < gdf::kConfigWords; w++) {
    const uint32_t addr = gdf::kConfigBase + 4 * w;
    if (model_->active(addr) == shape_[w].reset) continue;
    char word[32];
    std::snprintf(word, sizeof word, " 0x%03x=0x%08x", addr, model_->active(addr));
    config += word;
  }
  if (config.empty()) config = " none";
  const int64_t swap = model_->last_swap();
  char since[48] = "no swap since reset";
  if (swap >= 0) std::snprintf(since, sizeof since, "swap %lld cycles before", (long long)(model_->cycle() - 1 - swap));
  check_.error("scoreboard: %s at cycle %lld (TS 0x%06llx): %s; model MODE 0x%08x (%s), state %s, ENABLE %d",
               kPortName[port], (long long)now, (unsigned long long)((model_->cycle() - 1) & 0xffffff), detail,
               model_->mode(), since, state_name((int)model_->state()), model_->enabled());
  if (divergences() == 1) std::printf("scoreboard: active words other than their reset value:%s\n", config.c_str());
}

void Scoreboard::compare_stream(int s, const Vgdf_top &dut, const gdf::TopOut &expected, int64_t now) {
  struct Pins {
    bool valid;
    const uint32_t *data;
    uint64_t user;
    bool last;
  };
  const Pins pins[gdf::kStreams] = {
      {(bool)dut.p20_tvalid, dut.p20_tdata.data(), dut.p20_tuser, (bool)dut.p20_tlast},
      {(bool)dut.s20_tvalid, dut.s20_tdata.data(), dut.s20_tuser, (bool)dut.s20_tlast},
      {(bool)dut.p40_tvalid, dut.p40_tdata.data(), dut.p40_tuser, (bool)dut.p40_tlast},
      {(bool)dut.p80_tvalid, dut.p80_tdata.data(), dut.p80_tuser, (bool)dut.p80_tlast},
      {(bool)dut.w160_tvalid, dut.w160_tdata.data(), dut.w160_tuser, (bool)dut.w160_tlast},
  };
  const Pins &seen = pins[s];
  const gdf::Beat &beat = expected.beat[s];
  const Port port = (Port)(PORT_P20 + s);
  if (seen.valid != expected.tvalid[s]) {
    diverge(port, now, "tvalid expected %d seen %d (expected TS 0x%06x)", expected.tvalid[s], seen.valid,
            beat.ts());
    return;
  }
  if (!seen.valid) return;
  beats_++;
  if (seen.user != beat.tuser || seen.last != beat.tlast) {
    diverge(port, now, "tuser expected 0x%09" PRIx64 " tlast %d, seen 0x%09" PRIx64 " tlast %d", beat.tuser,
            beat.tlast, seen.user, seen.last);
    return;
  }
  if (!expected.lanes_defined[s]) return;
  lane_beats_++;
  for (int n = 0; n < gdf::kMaxChains; n++)
    if (seen.data[n] != beat.lane[n]) {
      diverge(port, now, "TS 0x%06x lane %d expected 0x%08x seen 0x%08x", beat.ts(), n, beat.lane[n],
              seen.data[n]);
      return;
    }
}

void Scoreboard::cycle(const Vgdf_top &dut, int64_t now) {
  if (!model_ || !running_) return;
  gdf::TopIn in;
  in.adc_valid = dut.adc_valid;
  for (int n = 0; n < gdf::kMaxChains; n++) {
    in.adc_i[n] = (int)chain_field(dut.adc_i, n, 12);
    in.adc_q[n] = (int)chain_field(dut.adc_q, n, 12);
  }
  in.psel = dut.psel;
  in.penable = dut.penable;
  in.pwrite = dut.pwrite;
  in.paddr = dut.paddr;
  in.pwdata = dut.pwdata;
  in.pstrb = dut.pstrb;
  in.fb_valid = dut.fb_valid;
  in.fb_rx_num = dut.fb_rx_num;
  in.fb_kind = dut.fb_kind;
  in.fb_ok = dut.fb_ok;
  in.fb_format = dut.fb_format;
  in.fb_bw = dut.fb_bw;
  in.fb_bss_color = dut.fb_bss_color;
  in.fb_ppdu_end = dut.fb_ppdu_end;
  in.fb_field_end = dut.fb_field_end;
  in.tready[0] = dut.p20_tready;
  in.tready[1] = dut.s20_tready;
  in.tready[2] = dut.p40_tready;
  in.tready[3] = dut.p80_tready;
  in.tready[4] = dut.w160_tready;

  gdf::TopOut expected;
  model_->step(in, expected);
  cycles_++;

  // STREAMS
  for (int s = 0; s < gdf::kStreams; s++) compare_stream(s, dut, expected, now);

  // RFIC GAIN PORT
  uint32_t index = 0, lna = 0;
  for (int n = 0; n < gdf::kMaxChains; n++) {
    index |= expected.rfic_index[n] << (7 * n);
    lna |= expected.rfic_lna[n] << (2 * n);
  }
  if (dut.rfic_gain_strobe != expected.rfic_strobe || dut.rfic_gain_index != index || dut.rfic_lna_state != lna)
    diverge(PORT_RFIC, now, "strobe/index/lna expected 0x%x/0x%07x/0x%02x seen 0x%x/0x%07x/0x%02x",
            expected.rfic_strobe, index, lna, dut.rfic_gain_strobe, dut.rfic_gain_index, dut.rfic_lna_state);

  // MAC OUTPUTS
  if (dut.rx_start != expected.rx_start)
    diverge(PORT_RX_START, now, "expected %d seen %d", expected.rx_start, dut.rx_start);
  if (dut.rx_end != expected.rx_end || (expected.rx_end && dut.rx_end_reason != expected.rx_end_reason))
    diverge(PORT_RX_END, now, "rx_end/reason expected %d/%u seen %d/%u", expected.rx_end, expected.rx_end_reason,
            dut.rx_end, dut.rx_end_reason);
  if (dut.ofdm_en != expected.ofdm_en) diverge(PORT_OFDM_EN, now, "expected %d seen %d", expected.ofdm_en, dut.ofdm_en);
  if (dut.dsss_en != expected.dsss_en) diverge(PORT_DSSS_EN, now, "expected %d seen %d", expected.dsss_en, dut.dsss_en);
  if (dut.cca_primary_busy != expected.cca_primary_busy)
    diverge(PORT_CCA_PRIMARY, now, "expected %d seen %d", expected.cca_primary_busy, dut.cca_primary_busy);
  if (dut.cca_ed_bitmap != expected.cca_ed_bitmap)
    diverge(PORT_CCA_BITMAP, now, "expected 0x%02x seen 0x%02x", expected.cca_ed_bitmap, dut.cca_ed_bitmap);
  uint32_t secondary = (expected.cca_sec20_busy ? 1 : 0) | (expected.cca_sec40_busy ? 2 : 0) |
                       (expected.cca_sec80_busy ? 4 : 0);
  uint32_t secondary_seen = (dut.cca_sec20_busy ? 1 : 0) | (dut.cca_sec40_busy ? 2 : 0) | (dut.cca_sec80_busy ? 4 : 0);
  if (secondary != secondary_seen)
    diverge(PORT_CCA_SECONDARY, now, "sec80/40/20 expected %u%u%u seen %u%u%u", secondary >> 2, (secondary >> 1) & 1,
            secondary & 1, secondary_seen >> 2, (secondary_seen >> 1) & 1, secondary_seen & 1);

  // APB
  if (dut.pready != expected.pready || (expected.pready && dut.pslverr != expected.pslverr))
    diverge(PORT_APB, now, "pready/pslverr at 0x%03x expected %d/%d seen %d/%d", in.paddr, expected.pready,
            expected.pslverr, dut.pready, dut.pslverr);
  else if (expected.pready && !in.pwrite) {
    reads_++;
    if (dut.prdata != expected.prdata)
      diverge(PORT_APB, now, "read of 0x%03x expected 0x%08x seen 0x%08x", in.paddr, expected.prdata, dut.prdata);
  }
}

void Scoreboard::summary() const {
  if (!model_) {
    std::printf("scoreboard: not run, the reference model was not built\n");
    return;
  }
  std::printf("scoreboard: %llu cycles, %llu beats (%llu with lanes), %llu register reads, %llu divergences",
              (unsigned long long)cycles_, (unsigned long long)beats_, (unsigned long long)lane_beats_,
              (unsigned long long)reads_, (unsigned long long)divergences());
  for (int p = 0; p < NUM_PORTS; p++)
    if (count_[p]) std::printf(", %s %llu", kPortName[p], (unsigned long long)count_[p]);
  std::printf("\n");
}
