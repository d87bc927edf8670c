module mcs_job_ctrl
  import mcs_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  enable_i,
  input  logic       [           AddrWidth-1:0] sq_base_i,
  input  logic       [        RingPtrWidth-1:0] sq_tail_i,
  input  logic       [        RingPtrWidth-1:0] cq_head_i,
  input  logic                                  abort_write_i,
  input  logic       [      RingIndexWidth-1:0] abort_index_i,
  input  logic                                  mem_timeout_i,
  output logic                                  fetch_start_o,
  output logic                                  fetch_second_o,
  output logic                                  fetch_extension_o,
  output logic       [           AddrWidth-1:0] fetch_base_o,
  output logic       [      RingIndexWidth-1:0] fetch_index_o,
  input  logic                                  fetch_data_done_i,
  input  logic                                  fetch_done_i,
  input  job_code_e                             fetch_code_i,
  input  job_t                                  fetch_job_i,
  input  logic       [                    15:0] fetch_job_id_i,
  input  logic       [                    31:0] fetch_block_count_i,
  input  logic                                  fetch_join_i,
  input  logic                                  fetch_pattern_i,
  input  logic       [           AddrWidth-1:0] fetch_second_addr_i,
  input  logic       [           AddrWidth-1:0] fetch_join_base_i,
  input  logic       [           AddrWidth-1:0] fetch_join_size_i,
  input  logic       [           TimeWidth-1:0] fetch_asof_limit_i,
  output logic                                  job_start_o,
  output job_t                                  job_o,
  output logic                                  job_active_o,
  output logic                                  host_abort_o,
  input  logic                                  query_done_i,
  input  job_code_e                             query_code_i,
  output logic                                  finish_o,
  input  logic                                  finish_done_i,
  input  logic                                  write_idle_i,
  input  job_stats_t                            stats_i,
  input  logic       [JoinWindowIndexWidth-1:0] windows_written_i,
  input  logic                                  join_overflow_i,
  output logic                                  cq_start_o,
  output logic       [        RingPtrWidth-1:0] cq_tail_o,
  output logic       [                    15:0] cq_job_id_o,
  output job_code_e                             cq_code_o,
  output logic       [      RingIndexWidth-1:0] cq_sq_index_o,
  output logic       [                    31:0] cq_block_count_o,
  output job_stats_t                            cq_stats_o,
  output logic                                  cq_join_o,
  output logic       [JoinWindowIndexWidth-1:0] cq_windows_o,
  output logic       [     BlockCountWidth-1:0] cq_second_flagged_o,
  input  logic                                  cq_done_i,
  input  logic                                  cq_error_i,
  output logic                                  busy_o,
  output logic       [        RingPtrWidth-1:0] sq_head_o,
  output logic       [                    31:0] jobs_done_o,
  output logic                                  mem_timeout_o,
  output logic                                  cq_write_error_o,
  output logic                                  completion_o,
  output logic                                  fatal_o
);


  localparam int unsigned HalfWidth = 32;

  typedef enum logic [2:0] {
    StIdle,
    StFetch,
    StFetchSecond,
    StRun,
    StFinish,
    StSwitch,
    StComplete,
    StCqWait
  } state_e;

  state_e state_q;
  state_e state_d;

  logic [RingPtrWidth-1:0] sq_head_q;
  logic [RingPtrWidth-1:0] cq_tail_q;
  logic [31:0] jobs_done_q;
  logic mem_timeout_q;
  logic cq_write_error_q;
  logic halted;
  logic job_start_q;
  logic active_q;
  logic finish_q;
  logic started_q;
  job_t job_q;
  job_code_e code_q;
  logic [15:0] job_id_q;
  logic [31:0] block_count_q;
  logic [RingIndexWidth-1:0] sq_index_q;
  logic [RingPtrWidth-1:0] cq_used;
  logic cq_full;
  logic sq_pending;
  logic mem_timeout_set;
  logic cq_error_set;

  // fetch outcomes
  logic first_done;
  logic second_done;
  logic plain_start;
  logic join_fetch;
  logic extension_fetch;
  logic second_start;
  logic phase_start;
  logic any_start;
  logic phase_end;

  // join job state
  logic join_q;
  logic second_fetch_q;
  logic [AddrWidth-1:0] second_addr_q;
  job_t first_job_q;
  job_t first_job;
  job_t second_job;
  job_code_e second_code_q;
  logic overflow_q;
  logic between_abort_q;
  logic between_abort;
  logic [JoinWindowIndexWidth-1:0] windows_q;
  logic [BlockCountWidth-1:0] second_flagged_q;

  // pattern job state
  logic pattern_q;
  job_t pattern_job;
  logic [31:0] second_qlog_q;
  logic [63:0] second_payload_q;
  logic [63:0] second_header_q;
  logic [31:0] qlog_total_q;
  logic [HalfWidth:0] payload_low_q;
  logic [HalfWidth:0] header_low_q;
  logic [63:0] payload_total_q;
  logic [63:0] header_total_q;
  job_code_e join_code;
  job_stats_t join_stats;

  assign halted = mem_timeout_q || cq_write_error_q;
  assign sq_pending = (sq_tail_i != sq_head_q);
  assign cq_used = cq_tail_q - cq_head_i;
  assign cq_full = (cq_used == RingPtrWidth'(RingEntries));

  // a join job reads its B descriptor and a pattern job its extension only after its own
  // descriptor passes, and the ring size check comes last
  assign first_done = (state_q == StFetch) && fetch_done_i;
  assign second_done = (state_q == StFetchSecond) && fetch_done_i;
  assign join_fetch = first_done && fetch_join_i
      && (fetch_code_i == JobOk || fetch_code_i == JobConfigError);
  assign extension_fetch = first_done && fetch_pattern_i
      && (fetch_code_i == JobOk || fetch_code_i == JobConfigError);
  assign plain_start = first_done && !fetch_join_i && !fetch_pattern_i && (fetch_code_i == JobOk);
  assign second_start = second_done && (fetch_code_i == JobOk);
  assign phase_start = (state_q == StSwitch);
  assign any_start = plain_start || second_start || phase_start;
  assign phase_end = (state_q == StFinish) && finish_done_i && write_idle_i;

  // sequencing
  always_comb begin
    state_d = state_q;
    fetch_start_o = 1'b0;
    cq_start_o = 1'b0;
    unique case (state_q)
      StIdle: begin
        if (enable_i && !halted && sq_pending) begin
          fetch_start_o = 1'b1;
          state_d = StFetch;
        end
      end
      StFetch: begin
        if (join_fetch || extension_fetch) begin
          state_d = StFetchSecond;
        end else if (fetch_done_i) begin
          state_d = (fetch_code_i == JobOk) ? StRun : StComplete;
        end
      end
      StFetchSecond: begin
        fetch_start_o = second_fetch_q;
        if (fetch_done_i) begin
          state_d = (fetch_code_i == JobOk) ? StRun : StComplete;
        end
      end
      StRun: begin
        if (query_done_i) begin
          state_d = StFinish;
        end
      end
      StFinish: begin
        if (phase_end) begin
          state_d = job_q.join_phase_b ? StSwitch : StComplete;
        end
      end
      StSwitch: begin
        state_d = StRun;
      end
      // a job halted by a read timeout never completes, because its read may still land
      StComplete: begin
        if (!cq_full && !mem_timeout_q) begin
          cq_start_o = 1'b1;
          state_d = StCqWait;
        end
      end
      StCqWait: begin
        if (cq_done_i) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      job_start_q <= 1'b0;
      active_q <= 1'b0;
      finish_q <= 1'b0;
      started_q <= 1'b0;
      join_q <= 1'b0;
      second_fetch_q <= 1'b0;
      pattern_q <= 1'b0;
      between_abort_q <= 1'b0;
      second_code_q <= JobOk;
      overflow_q <= 1'b0;
    end else begin
      state_q <= state_d;
      job_start_q <= any_start;
      finish_q <= (state_q == StRun) && query_done_i;
      second_fetch_q <= join_fetch || extension_fetch;
      if (any_start) begin
        active_q <= 1'b1;
      end else if (query_done_i) begin
        active_q <= 1'b0;
      end
      if (first_done) begin
        started_q <= plain_start;
        join_q <= fetch_join_i;
        pattern_q <= extension_fetch;
      end else if (second_done) begin
        started_q <= second_start;
      end
      if (first_done) begin
        between_abort_q <= 1'b0;
      end else if (between_abort) begin
        between_abort_q <= 1'b1;
      end
      if (phase_end && job_q.join_phase_b) begin
        second_code_q <= query_code_i;
        overflow_q <= join_overflow_i;
      end
    end
  end

  // phase jobs of a join: B under its own descriptor with the job's identity, then A
  always_comb begin
    second_job = fetch_job_i;
    second_job.job_id = first_job_q.job_id;
    second_job.sq_index = first_job_q.sq_index;
    second_job.abort_on_error = first_job_q.abort_on_error;
    second_job.bucket_count = '0;
    second_job.bucket_origin = '0;
    second_job.bucket_width = '0;
    second_job.aggregate_addr = '0;
    second_job.join_job = 1'b1;
    second_job.join_phase_b = 1'b1;
    second_job.join_base = fetch_join_base_i;
    second_job.join_size = fetch_join_size_i;
    second_job.asof_limit = fetch_asof_limit_i;
  end

  // a pattern job keeps its own descriptor's fields and takes the extension's
  always_comb begin
    pattern_job = first_job_q;
    pattern_job.pattern_job = 1'b1;
    pattern_job.pattern_addr = fetch_job_i.pattern_addr;
    pattern_job.hold_min = fetch_job_i.hold_min;
    pattern_job.recovery_wait = fetch_job_i.recovery_wait;
    pattern_job.recovery_mask = fetch_job_i.recovery_mask;
  end

  always_comb begin
    first_job = first_job_q;
    first_job.join_job = 1'b1;
    first_job.abort_at_start = (second_code_q != JobOk) || overflow_q || between_abort_q
        || between_abort;
    first_job.join_base = job_q.join_base;
    first_job.join_size = job_q.join_size;
    first_job.asof_limit = job_q.asof_limit;
    first_job.window_total = windows_q;
  end

  // job context for the completion entry
  always_ff @(posedge clk_i) begin
    if (first_done) begin
      job_id_q <= fetch_job_id_i;
      block_count_q <= fetch_block_count_i;
      code_q <= fetch_code_i;
      second_addr_q <= fetch_second_addr_i;
      if (plain_start) begin
        job_q <= fetch_job_i;
      end
      if (join_fetch || extension_fetch) begin
        first_job_q <= fetch_job_i;
      end
    end
    if (second_done) begin
      code_q <= fetch_code_i;
      if (second_start) begin
        job_q <= pattern_q ? pattern_job : second_job;
      end
    end
    if (phase_start) begin
      job_q <= first_job;
    end
    if (state_q == StIdle) begin
      sq_index_q <= sq_head_q[RingIndexWidth-1:0];
    end
    if (state_q == StFinish) begin
      code_q <= job_q.join_job ? join_code : query_code_i;
    end
  end

  // B phase outcome, kept for the A phase and the completion entry
  always_ff @(posedge clk_i) begin
    if (phase_end && job_q.join_phase_b) begin
      windows_q <= windows_written_i;
      second_flagged_q <= stats_i.blocks_flagged;
      second_qlog_q <= stats_i.qlog_written;
      second_payload_q <= stats_i.payload_bytes;
      second_header_q <= stats_i.header_bytes;
    end
  end

  // counters are still after query_done, so totals two cycles behind are exact at completion
  always_ff @(posedge clk_i) begin
    qlog_total_q <= stats_i.qlog_written + second_qlog_q;
    payload_low_q <= {1'b0, stats_i.payload_bytes[HalfWidth-1:0]}
        + {1'b0, second_payload_q[HalfWidth-1:0]};
    header_low_q <= {1'b0, stats_i.header_bytes[HalfWidth-1:0]}
        + {1'b0, second_header_q[HalfWidth-1:0]};
    payload_total_q <= {
      stats_i.payload_bytes[63:HalfWidth] + second_payload_q[63:HalfWidth]
          + HalfWidth'(payload_low_q[HalfWidth]),
      payload_low_q[HalfWidth-1:0]
    };
    header_total_q <= {
      stats_i.header_bytes[63:HalfWidth] + second_header_q[63:HalfWidth]
          + HalfWidth'(header_low_q[HalfWidth]),
      header_low_q[HalfWidth-1:0]
    };
  end

  // an abort after the B phase keeps the A phase from running, unless an overflow came first
  assign between_abort = abort_write_i && (abort_index_i == job_q.sq_index) && job_q.join_phase_b
      && ((state_q == StRun && query_done_i) || state_q == StFinish || state_q == StSwitch)
      && !join_overflow_i && !overflow_q;

  // write error, then policy abort, then the first of host abort, overflow and window read error
  always_comb begin
    if (second_code_q == JobWriteError || query_code_i == JobWriteError) begin
      join_code = JobWriteError;
    end else if (second_code_q == JobPolicyAborted || query_code_i == JobPolicyAborted) begin
      join_code = JobPolicyAborted;
    end else if (second_code_q != JobOk) begin
      join_code = second_code_q;
    end else if (between_abort_q) begin
      join_code = JobAborted;
    end else if (overflow_q) begin
      join_code = JobJoinOverflow;
    end else begin
      join_code = query_code_i;
    end
  end

  // ring pointers and counters
  assign mem_timeout_set = mem_timeout_i && !mem_timeout_q;
  assign cq_error_set = (state_q == StCqWait) && cq_done_i && cq_error_i && !cq_write_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_head_q <= '0;
      cq_tail_q <= '0;
      jobs_done_q <= '0;
      mem_timeout_q <= 1'b0;
      cq_write_error_q <= 1'b0;
    end else begin
      if (state_q == StFetch && fetch_data_done_i) begin
        sq_head_q <= sq_head_q + 1'b1;
      end
      if (state_q == StCqWait && cq_done_i) begin
        if (cq_error_i) begin
          cq_write_error_q <= 1'b1;
        end else begin
          cq_tail_q   <= cq_tail_q + 1'b1;
          jobs_done_q <= jobs_done_q + 1'b1;
        end
      end
      if (mem_timeout_i) begin
        mem_timeout_q <= 1'b1;
      end
    end
  end

  // job interface
  assign job_start_o = job_start_q;
  assign job_o = job_q;
  assign job_active_o = active_q;
  assign finish_o = finish_q;

  // an abort in the cycle of query_done would otherwise land after the code is fixed
  assign host_abort_o = abort_write_i && job_active_o && !query_done_i
      && (abort_index_i == job_q.sq_index);

  // fetch and completion writer inputs
  assign fetch_second_o = second_fetch_q && !pattern_q;
  assign fetch_extension_o = second_fetch_q && pattern_q;
  assign fetch_base_o = second_fetch_q ? second_addr_q : sq_base_i;
  assign fetch_index_o = second_fetch_q ? '0 : sq_head_q[RingIndexWidth-1:0];
  assign cq_tail_o = cq_tail_q;
  assign cq_job_id_o = job_id_q;
  assign cq_code_o = code_q;
  assign cq_sq_index_o = sq_index_q;
  assign cq_block_count_o = block_count_q;

  // a join counts the quarantine entries and bytes of both tags
  always_comb begin
    join_stats = stats_i;
    join_stats.qlog_written = qlog_total_q;
    join_stats.payload_bytes = payload_total_q;
    join_stats.header_bytes = header_total_q;
  end

  assign cq_stats_o = !started_q ? '0 : (join_q ? join_stats : stats_i);
  assign cq_join_o = join_q;
  assign cq_windows_o = (started_q && join_q) ? windows_q : '0;
  assign cq_second_flagged_o = (started_q && join_q) ? second_flagged_q : '0;

  // status
  assign busy_o = (state_q != StIdle) || fetch_start_o;
  assign sq_head_o = sq_head_q;
  assign jobs_done_o = jobs_done_q;
  assign mem_timeout_o = mem_timeout_q;
  assign cq_write_error_o = cq_write_error_q;
  assign completion_o = (state_q == StCqWait) && cq_done_i && !cq_error_i;
  assign fatal_o = mem_timeout_set || cq_error_set;

  // sequencing checks
  start_needs_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_o |-> state_q == StRun && started_q);

  no_query_done_while_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) query_done_i |-> state_q == StRun);

  head_never_passes_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_start_o && state_q == StIdle |-> sq_head_q != sq_tail_i);

  completion_waits_for_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_start_o |-> !cq_full);

  job_held_between_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !job_start_o |-> $stable(job_q));

  second_fetch_only_for_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_second_o |-> state_q == StFetchSecond && join_q);

  extension_fetch_only_for_pattern :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_extension_o |-> state_q == StFetchSecond && pattern_q && !join_q);

  pattern_job_after_extension :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_o && job_o.pattern_job |-> !job_o.join_job && $past(
    state_q == StFetchSecond && pattern_q
  ));

  pattern_fields_only_in_pattern_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_o && !job_o.pattern_job |-> job_o.pattern_addr == '0 && job_o.hold_min == '0
        && job_o.recovery_wait == '0 && job_o.recovery_mask == '0);

  plain_job_has_no_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_o && !job_o.join_job |-> !job_o.join_phase_b && !job_o.abort_at_start && !join_q);

  first_phase_is_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_o && job_o.join_job |-> job_o.join_phase_b == $past(
    state_q == StFetchSecond
  ));

  b_phase_has_no_buckets :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_o && job_o.join_phase_b |-> job_o.bucket_count == '0 && !job_o.abort_at_start);

  a_phase_after_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_start |-> job_q.join_phase_b && started_q);

endmodule
