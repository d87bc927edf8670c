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
