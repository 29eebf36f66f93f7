#pragma once
#include <cstdint>
#include <vector>

#include "check.h"
#include "demod.h"

struct MacPacket {
  int64_t start = -1, end = -1;  // cycles of rx_start and rx_end
  int reason = -1;
  int64_t report_cycle = -1;     // accepting report
  int64_t expected_end = -1;     // cycle of a normal rx_end from the reported PPDU end
};

struct CcaEvent {
  int64_t cycle;
  int primary, bitmap, sec20, sec40, sec80;
};

class Mac {
 public:
  std::vector<MacPacket> packets;
  std::vector<CcaEvent> cca;
  int64_t reset_cycle = 0;
  int cca_primary = 1, cca_bitmap = 0, cca_s20 = 0, cca_s40 = 0, cca_s80 = 0;

  bool open() const { return !packets.empty() && packets.back().end < 0; }
  void on_report(const Report &report);
  void observe(int64_t now, bool rx_start, bool rx_end, int reason, int primary, int bitmap, int s20,
               int s40, int s80, Checker &check);
  int count_reason(int reason) const;
  // primary busy at a cycle, from the recorded transitions
  int primary_at(int64_t cycle) const;

 private:
  std::vector<Report> accept_reports_;
};
