# top-level tests of the as-of join, hooked into the suite by dv/tests.mk
TOP_TESTS_JOIN := \
  join_basic \
  join_edges_in_runs \
  join_edges_between_samples \
  join_short_windows \
  join_literal_gap \
  join_next_base \
  join_asof_limits \
  join_b_flagged_neighbours \
  join_b_step_back \
  join_a_bad_header \
  join_a_step_back \
  join_abort_walk \
  join_list_read_error \
  join_lane_window_error \
  join_linear_parts \
  join_xor_strings \
  join_overflow \
  join_overflow_speculative \
  join_host_abort_b \
  join_host_abort_a \
  join_reset_b \
  join_reset_a \
  join_abort_policy_a \
  join_abort_policy_b \
  join_buckets \
  join_then_plain \
  join_descriptor_errors \
  join_random:1 \
  join_random:2 \
  join_random:3 \
  join_random:4 \
  join_fuzz_b \
  join_four_blocks \
  join_random_four_blocks:1 \
  join_random_four_blocks:2 \
  join_overflow_open_window \
  join_overflow_next_final \
  join_list_error_last_beat \
  join_wide_range \
  join_step_limits \
  join_step_patterns \
  join_abort_between_overflow \
  join_b_untrusted_overlap \
  join_watchdog_window \
  join_watchdog_window_short \
  join_watchdog_window_policy \
  join_watchdog_b_payload \
  join_watchdog_earlier \
  join_watchdog_earlier_short \
  join_watchdog_earlier_policy

# release measurements, outside CI
TOP_TESTS_JOIN_RELEASE := join_throughput join_dense
