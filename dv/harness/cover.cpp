#include "cover.h"

#include <cstdio>
#include <map>

#include "mcs_model.h"

namespace tb {

namespace {

const char* const kPoints[] = {
    "read_slots_all_busy",    "read_interleaved",       "read_out_of_order",
    "read_error_first_beat",  "read_error_mid_burst",   "read_error_last_beat",
    "read_32_beats",          "read_ends_at_1k",        "write_error_response",
    "write_data_before_address", "writes_over_64_outstanding", "lite_address_first",
    "lite_data_first",        "lite_together",          "reset_reads_in_flight",
    "reset_writes_in_flight", "result_ring_wrap",       "result_ring_full_wait",
    "qlog_drop",              "completion_ring_full",   "abort_directory_pass",
    "abort_query_phase",      "abort_ignored",          "irq_timeout_set",
    "irq_count_set",
};

std::map<std::string, uint64_t>& counts() {
  static std::map<std::string, uint64_t> table;
  return table;
}

}  // namespace

void cover(const std::string& point) { ++counts()[point]; }

void print_cover() {
  std::map<std::string, uint64_t> all;
  for (const char* point : kPoints) all[point] = 0;
  for (unsigned code = 1; code < 0x50; ++code) {
    // the model still names the payload window code, which the specification no longer has
    if (code == mcs::kStatusPayloadWindow) continue;
    const char* name = mcs::status_name(uint8_t(code));
    if (std::string(name) != "UNDEFINED" && std::string(name) != "NONE") {
      all[std::string("status_") + name] = 0;
    }
  }
  for (unsigned code = 0; code <= 6; ++code) all["completion_code_" + std::to_string(code)] = 0;
  for (const auto& hit : counts()) all[hit.first] += hit.second;
  for (const auto& point : all) {
    std::printf("cover %s %llu\n", point.first.c_str(), (unsigned long long)point.second);
  }
}

}  // namespace tb
