#pragma once
#include <array>
#include <cstdint>
#include <memory>
#include <string>

#include "Vgdf_top.h"
#include "check.h"
#include "gdf_top_model.h"

class Scoreboard {
 public:
  enum Port {
    PORT_P20 = 0,
    PORT_S20,
    PORT_P40,
    PORT_P80,
    PORT_W160,
    PORT_RFIC,
    PORT_RX_START,
    PORT_RX_END,
    PORT_OFDM_EN,
    PORT_DSSS_EN,
    PORT_CCA_PRIMARY,
    PORT_CCA_BITMAP,
    PORT_CCA_SECONDARY,
    PORT_APB,
    NUM_PORTS
  };

  explicit Scoreboard(Checker &check, bool every = false);
  bool ready() const { return model_ != nullptr; }

  // First cycle after reset
  void restart();
  // Inputs and outputs of the current cycle, before the rising edge
  void cycle(const Vgdf_top &dut, int64_t now);
  void summary() const;

  uint64_t beats_compared() const { return beats_; }
  uint64_t reads_compared() const { return reads_; }
  uint64_t divergences() const;
  const gdf::TopModel &model() const { return *model_; }

 private:
  void diverge(Port port, int64_t now, const char *format, ...) __attribute__((format(printf, 4, 5)));
  void compare_stream(int s, const Vgdf_top &dut, const gdf::TopOut &expected, int64_t now);

  Checker &check_;
  std::unique_ptr<gdf::ChzCoefficients> coefficients_;
  std::unique_ptr<gdf::TopModel> model_;
  std::array<gdf::ConfigWord, gdf::kConfigWords> shape_{};
  bool running_ = false;
  bool every_ = false;  // print every divergence, not only the first of each port
  std::array<uint64_t, NUM_PORTS> count_{};
  uint64_t beats_ = 0, lane_beats_ = 0, reads_ = 0, cycles_ = 0;
};
