ifndef MODEL_SRCS
-include dv/model/model.mk
endif

TB_LANES ?= 8
# a result queue depth other than the product's, for builds that reach queue-full paths
TB_QUEUE_DEPTH ?=
# blocks per lane (lane credits) other than the product's four, for make credit-compare
TB_LANE_BLOCKS ?=
TB_DEFINES := -CFLAGS -DMCS_TB_LANES=$(TB_LANES) +define+MCS_TB_LANES=$(TB_LANES) \
  $(if $(TB_QUEUE_DEPTH),+define+MCS_TB_QUEUE_DEPTH=$(TB_QUEUE_DEPTH)) \
  $(if $(TB_LANE_BLOCKS),+define+MCS_TB_LANE_BLOCKS=$(TB_LANE_BLOCKS))
TOP_RTL_F ?= $(SIM_F)
TOP_DIR := $(BUILD)/top
TOP_BIN := $(TOP_DIR)/Vmcs_tb
TOP_CPP := $(sort $(wildcard dv/harness/*.cpp))
TOP_HDR := $(wildcard dv/harness/*.h) dv/model/mcs_model.h

# the one-lane build runs a subset
TOP_TESTS_ONE_LANE := \
  basic_job \
  structural_codes \
  directory_codes \
  interval_multi_block \
  host_abort \
  payload_read_error \
  watchdog_reenable \
  random_jobs:1 \
  random_jobs:2 \
  powerup_truncated:2 \
  powerup_truncated:3 \
  powerup_truncated:4 \
  powerup_cut_archive:2 \
  job_fields_value_type:1 \
  job_fields_abort \
  job_fields_join_limits

# dense bucket jobs on result queues of eight records, where the aggregate lane's
# summary can overtake a bucket partial still held between the slice units
TOP_TESTS_SMALL_QUEUE := \
  bucket_random_dense:1 \
  bucket_random_dense:2

# name, or name:seed for a test run on more than one seed
TOP_TESTS := \
  registers_reset \
  basic_job \
  segment_types \
  structural_codes \
  directory_codes \
  crc_mismatch \
  flipped_bytes \
  float_specials \
  time_edge_run \
  interval_multi_block \
  recording_gap \
  pruning_terms \
  timestamp_overflow \
  last_block_window_end \
  back_to_back_edge_match \
  descriptor_errors \
  config_error \
  payload_read_error \
  directory_read_error \
  header_changed \
  abort_policy \
  write_error_job \
  write_error_completion \
  dropped_read \
  watchdog_held_block \
  watchdog_abort_policy \
  watchdog_first_candidate \
  watchdog_read_timeout \
  watchdog_reenable \
  watchdog_reenable_timeout \
  descriptor_read_error_fields \
  host_abort \
  host_abort_reads_in_flight \
  abort_at_completion \
  abort_result_ring_full \
  result_ring_exact \
  result_ring_large \
  qlog_full \
  qlog_drops_race \
  completion_ring_full \
  irq_coalesce \
  registers_busy \
  registers_w1c_race \
  reset_mid_traffic \
  reset_mid_traffic:2 \
  reset_mid_traffic:3 \
  powerup_truncated:1 \
  powerup_truncated:2 \
  powerup_truncated:3 \
  powerup_truncated:4 \
  powerup_truncated:5 \
  powerup_truncated:6 \
  powerup_truncated:7 \
  powerup_truncated:8 \
  powerup_truncated:9 \
  powerup_truncated:10 \
  powerup_truncated:11 \
  powerup_truncated:12 \
  powerup_cut_archive:1 \
  powerup_cut_archive:2 \
  powerup_cut_archive:3 \
  powerup_cut_archive:4 \
  powerup_cut_archive:5 \
  powerup_cut_archive:6 \
  powerup_cut_archive:7 \
  powerup_cut_archive:8 \
  powerup_cut_archive:9 \
  powerup_cut_archive:10 \
  powerup_cut_archive:11 \
  powerup_cut_archive:12 \
  random_jobs:1 \
  random_jobs:2 \
  random_jobs:3 \
  random_jobs:4 \
  random_jobs:5 \
  random_jobs:6 \
  random_jobs:7 \
  random_jobs:8 \
  fuzz_corpus \
  throughput \
  pruning_measure \
  bucket_edge_run \
  bucket_span_all \
  bucket_outside \
  bucket_order_step_back \
  bucket_flagged_head \
  bucket_stale_jobs \
  bucket_counts \
  bucket_width_one \
  bucket_width_huge \
  bucket_abort_host \
  bucket_abort_policy \
  bucket_write_error \
  bucket_float_specials \
  bucket_no_deadlock \
  bucket_random_dense:1 \
  bucket_random_dense:2 \
  bucket_random_dense:3 \
  bucket_random_dense:4 \
  bucket_watchdog_partial \
  bucket_ring_exact \
  bucket_abort_streaming \
  xor_mixed \
  xor_repeat_strings \
  xor_windows \
  xor_faults \
  xor_faults_abort \
  xor_beat_end \
  xor_watchdog_slow \
  xor_abort \
  xor_job_start \
  xor_reset \
  xor_random_jobs:1 \
  xor_random_jobs:2 \
  xor_random_jobs:3 \
  xor_random_jobs:4 \
  linear_crossings \
  linear_bands \
  linear_slopes \
  linear_many_edges \
  linear_cut_coincide \
  linear_sum_extreme \
  linear_cut_limits \
  linear_aggregates \
  linear_join \
  linear_mixed \
  linear_faults \
  linear_faults_abort \
  linear_abort:1 \
  linear_abort:2 \
  linear_reset \
  linear_job_start \
  linear_watchdog \
  linear_random_jobs:1 \
  linear_random_jobs:2 \
  linear_random_jobs:3 \
  linear_random_jobs:4 \
  random_four_blocks:1 \
  random_four_blocks:2 \
  random_four_blocks:4 \
  credit_four_blocks \
  next_base_buckets \
  next_base_intervals \
  next_base_join \
  next_base_intact \
  next_base_pruned \
  next_base_order \
  next_base_abort_policy \
  next_base_random:1 \
  next_base_random:2 \
  job_fields_value_type:1 \
  job_fields_value_type:2 \
  job_fields_abort \
  job_fields_bucket_counts \
  job_fields_idle_lanes \
  job_fields_join_limits

# functional tests of a minute or more of processor time, which start after the
# measurements and ahead of the other tests, longest first
TOP_TESTS_SLOW := \
  random_four_blocks:4 \
  random_four_blocks:1 \
  linear_sum_extreme \
  bucket_ring_exact \
  random_four_blocks:2 \
  linear_watchdog \
  xor_beat_end \
  xor_watchdog_slow \
  abort_at_completion \
  result_ring_exact \
  linear_cut_coincide

# measurements that make test runs beside the tests, each with the measurement limit and
# ahead of the other runs, longest first; the corpus of 20,000 blocks runs as four corpora
# of 5,000 blocks on seeds of their own, so that they run side by side (an entry
# name:seed:+name=value passes the plusarg to the test)
TOP_TESTS_MEASURE := \
  throughput:5 \
  fuzz_corpus:2:+blocks=5000 \
  fuzz_corpus:3:+blocks=5000 \
  fuzz_corpus:4:+blocks=5000 \
  fuzz_corpus:5:+blocks=5000

# further seeds and rates, run by make measure before a release, longest first
TOP_TESTS_RELEASE := \
  throughput:2 \
  throughput:3 \
  throughput:4 \
  throughput:6 \
  throughput:7 \
  throughput:8 \
  linear_throughput \
  bucket_throughput \
  xor_rate \
  linear_dense

# the as-of join's tests, in make test, and its rates, in make measure
include dv/tests_join.mk
TOP_TESTS += $(TOP_TESTS_JOIN)
TOP_TESTS_RELEASE += $(TOP_TESTS_JOIN_RELEASE)

# the duration pattern tests, in make test
include dv/tests_pattern.mk
TOP_TESTS += $(TOP_TESTS_PATTERN)
TOP_TESTS_SLOW += $(TOP_TESTS_PATTERN_SLOW)

# TOP_COVERAGE=1 builds the harness with line coverage, whose counts each run writes where
# +coverage= names; make test runs the eight-lane tests so, and make coverage sums them
TOP_COVERAGE ?=
TOP_BUILD_CMD := $(if $(TOP_COVERAGE),$(COV_VERILATE) $(COV_OPTS),$(SIM_VERILATE) $(SIM_OPTS))

$(TOP_BIN): $(wildcard rtl/*/*.sv rtl/*/*.f) $(TOP_RTL_F) dv/tb/mcs_tb.sv $(TOP_CPP) $(TOP_HDR) $(MODEL_SRCS)
	mkdir -p $(TOP_DIR)
	$(TOP_BUILD_CMD) $(TB_DEFINES) --top-module mcs_tb -f $(TOP_RTL_F) dv/tb/mcs_tb.sv \
	  $(TOP_CPP) $(MODEL_SRCS) --Mdir $(TOP_DIR) -o Vmcs_tb > $(TOP_DIR)/build.log 2>&1 \
	  || (tail -n 40 $(TOP_DIR)/build.log; exit 1)

.PHONY: top
top: $(TOP_BIN)

top-%: $(TOP_BIN)
	$(TOP_BIN) $(SIM_RUN_OPTS) +test=$* +seed=$(SEED)

print-%:
	@echo '$($*)'

# every unit testbench as its name, top and arguments, one a line, for the run scripts
print-units:
	@$(foreach unit,$(UNIT_TESTS),echo '$(strip $(unit) $($(unit)_TOP) $($(unit)_ARGS))';)
