# top-level tests of duration patterns, hooked into the suite by dv/tests.mk
TOP_TESTS_PATTERN := \
  pattern_thresholds \
  pattern_join_blocks \
  pattern_flagged_recovery \
  pattern_flagged_between \
  pattern_overlap \
  pattern_short_hold \
  pattern_literal_pairs \
  pattern_linear \
  pattern_xor \
  pattern_buckets \
  pattern_abort \
  pattern_reset \
  pattern_ring_full \
  pattern_descriptor_errors

# of these, the tests of a minute or more of processor time
TOP_TESTS_PATTERN_SLOW := pattern_ring_full

# random pattern jobs and the design review's cases, in make test
TOP_TESTS_PATTERN_MORE := \
  pattern_random:1 \
  pattern_random:2 \
  pattern_random:3 \
  pattern_random:4 \
  pattern_two_flagged_heads \
  two_flagged_heads \
  pattern_time_gap \
  pattern_next_base \
  pattern_end_of_time \
  pattern_class_pairs \
  pattern_recovery_before_end \
  pattern_cancelling_hold \
  pattern_abort_at_start
TOP_TESTS += $(TOP_TESTS_PATTERN_MORE)

# pattern rates, run by make measure
TOP_TESTS_PATTERN_RELEASE := pattern_throughput pattern_dense
TOP_TESTS_RELEASE += $(TOP_TESTS_PATTERN_RELEASE)
