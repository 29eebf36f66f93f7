#include "mac.h"

void Mac::on_report(const Report &report) {
  bool starts = (report.kind == FB_LSIG && report.format != FMT_HT_GF) ||
                (report.kind == FB_HTSIG && report.format == FMT_HT_GF) || report.kind == FB_HDR;
  if (report.ok && starts) accept_reports_.push_back(report);
  if (accept_reports_.size() > 64) accept_reports_.erase(accept_reports_.begin());
}

void Mac::observe(int64_t now, bool rx_start, bool rx_end, int reason, int primary, int bitmap,
                  int s20, int s40, int s80, Checker &check) {
  if (rx_end && rx_start) check.error("mac: rx_start and rx_end in one cycle %lld", (long long)now);
  if (rx_end) {
    if (!open()) {
      check.error("mac: rx_end without rx_start at cycle %lld", (long long)now);
    } else {
      MacPacket &packet = packets.back();
      packet.end = now;
      packet.reason = reason;
      if (reason > 5) check.error("mac: rx_end_reason %d out of range", reason);
      if (reason == 0 && packet.expected_end >= 0 && now != packet.expected_end)
        check.error("mac: normal rx_end at cycle %lld, reported PPDU end gives %lld", (long long)now,
                    (long long)packet.expected_end);
    }
  }
  if (rx_start) {
    if (open()) check.error("mac: rx_start at cycle %lld while a PPDU is open", (long long)now);
    MacPacket packet;
    packet.start = now;
    // the accepting report is the latest one sent shortly before
    for (auto it = accept_reports_.rbegin(); it != accept_reports_.rend(); ++it) {
      if (it->cycle < now && now - it->cycle <= 32) {
        packet.report_cycle = it->cycle;
        packet.expected_end = std::max(it->ppdu_end, now + 1);
        break;
      }
    }
    if (packet.report_cycle < 0)
      check.error("mac: rx_start at cycle %lld without an accepting report in the 32 cycles before",
                  (long long)now);
    packets.push_back(packet);
  }
  if (primary != cca_primary || bitmap != cca_bitmap || s20 != cca_s20 || s40 != cca_s40 ||
      s80 != cca_s80) {
    cca.push_back({now, primary, bitmap, s20, s40, s80});
    cca_primary = primary;
    cca_bitmap = bitmap;
    cca_s20 = s20;
    cca_s40 = s40;
    cca_s80 = s80;
  }
}

int Mac::count_reason(int reason) const {
  int count = 0;
  for (const auto &packet : packets)
    if (packet.end >= 0 && packet.reason == reason) count++;
  return count;
}

int Mac::primary_at(int64_t cycle) const {
  int value = 1;
  for (const auto &event : cca) {
    if (event.cycle > cycle) break;
    value = event.primary;
  }
  return value;
}
