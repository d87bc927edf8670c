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
    "result_ring_large_free", "qlog_drop",              "completion_ring_full",
    "abort_directory_pass",   "abort_query_phase",      "abort_ignored",
    "irq_timeout_set",        "irq_count_set",
    "xor_code_repeat",        "xor_code_reuse",         "xor_code_window",
    "xor_repeat_end_code",    "xor_repeat_end_count",   "xor_repeat_end_beat",
    "xor_repeat_over_32",     "xor_fault_integer_tag",  "xor_fault_zero_count",
    "xor_fault_count_overflow", "xor_fault_count_varint", "xor_fault_truncated_code",
    "xor_fault_truncated_string", "xor_fault_lead_len",  "xor_fault_reuse_first",
    "xor_fault_pad_bit",      "xor_fault_read_error_group", "xor_fault_read_error_string",
    "xor_fault_string_next_base", "xor_fault_value_range",
    "lane_four_blocks",       "credit_wait",            "lane_idle_credits_held",
    "linear_cuts_0",          "linear_cuts_1",          "linear_cuts_2",
    "linear_cuts_3_up",       "linear_cut_shared",      "linear_time_cut",
    "linear_bucket_cut",      "linear_time_value_same_cut", "linear_bucket_value_same_cut",
    "linear_only_block",      "linear_beat_straddle",   "linear_watchdog_behind_crossing",
    "linear_fault_slope_varint", "linear_fault_count_varint", "linear_fault_zero_count",
    "linear_fault_count_overflow", "linear_fault_value_first", "linear_fault_value_last",
    "linear_fault_value_wrap", "linear_fault_quality",  "linear_fault_time_next",
    "linear_fault_time_end",  "linear_fault_truncated", "linear_fault_read_error",
    "linear_fault_crc",       "linear_fault_sample_count", "linear_fault_float_tag",
    "join_job",               "join_b_flagged",         "join_b_quarantine",
    "join_empty_list",        "join_window_pruned",     "join_interval_across_gap",
    "join_edge_in_run",       "join_edge_between_samples", "join_linear_cut",
    "join_hold_cut_by_base",  "join_hold_limit",        "join_window_clipped",
    "join_overflow_final",    "join_overflow_rewound",  "join_window_reads_held",
    "join_abort_b_phase",     "join_abort_between_phases", "join_abort_a_phase",
    "join_reset_b_phase",     "join_reset_a_phase",     "join_then_plain",
    "join_four_blocks",       "join_watchdog_window",   "join_watchdog_earlier_block",
    "pattern_job",            "pattern_episode",        "pattern_joined_two",
    "pattern_joined_three",   "pattern_recovery_before_end", "pattern_hold_exact",
    "pattern_recovery_at_deadline", "pattern_no_limit", "pattern_wait_across_flagged",
    "pattern_wait_across_pruned", "pattern_extension_read_error", "pattern_extension_invalid",
    "pattern_class_pair",     "pattern_linear_both_edges", "pattern_xor_string",
    "pattern_flagged_head_recovery", "pattern_abort_waiting", "pattern_policy_waiting",
    "pattern_reset",          "pattern_ring_full",      "pattern_buckets",
    "pattern_then_plain",     "pattern_then_join",      "pattern_two_heads_episode",
    "pattern_two_heads_waiting", "two_heads_interval",  "pattern_time_gap_split",
    "pattern_next_base_time_order", "pattern_end_of_time", "pattern_pairs_backpressure",
    "pattern_short_hold_cancels", "pattern_abort_before_directory", "pattern_abort_at_start_taken",
    "pattern_abort_at_start_ignored_checking", "pattern_random_end_of_time", "pattern_random_flagged",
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
    const char* name = mcs::status_name(uint8_t(code));
    if (std::string(name) != "UNDEFINED" && std::string(name) != "NONE") {
      all[std::string("status_") + name] = 0;
    }
  }
  for (unsigned code = 0; code <= 8; ++code) all["completion_code_" + std::to_string(code)] = 0;
  for (const auto& hit : counts()) all[hit.first] += hit.second;
  for (const auto& point : all) {
    std::printf("cover %s %llu\n", point.first.c_str(), (unsigned long long)point.second);
  }
}

}  // namespace tb
