module mcs_job_ctrl
  import mcs_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            enable_i,
  input  logic       [     AddrWidth-1:0] sq_base_i,
  input  logic       [  RingPtrWidth-1:0] sq_tail_i,
  input  logic       [  RingPtrWidth-1:0] cq_head_i,
  input  logic                            abort_write_i,
  input  logic       [RingIndexWidth-1:0] abort_index_i,
  input  logic                            mem_timeout_i,
  output logic                            fetch_start_o,
  output logic       [     AddrWidth-1:0] fetch_base_o,
  output logic       [RingIndexWidth-1:0] fetch_index_o,
  input  logic                            fetch_data_done_i,
  input  logic                            fetch_done_i,
  input  job_code_e                       fetch_code_i,
  input  job_t                            fetch_job_i,
  input  logic       [              15:0] fetch_job_id_i,
  input  logic       [              31:0] fetch_block_count_i,
  output logic                            job_start_o,
  output job_t                            job_o,
  output logic                            job_active_o,
  output logic                            host_abort_o,
  input  logic                            query_done_i,
  input  job_code_e                       query_code_i,
  output logic                            finish_o,
  input  logic                            finish_done_i,
  input  logic                            write_idle_i,
  input  job_stats_t                      stats_i,
  output logic                            cq_start_o,
  output logic       [  RingPtrWidth-1:0] cq_tail_o,
  output logic       [              15:0] cq_job_id_o,
  output job_code_e                       cq_code_o,
  output logic       [RingIndexWidth-1:0] cq_sq_index_o,
  output logic       [              31:0] cq_block_count_o,
  output job_stats_t                      cq_stats_o,
  input  logic                            cq_done_i,
  input  logic                            cq_error_i,
  output logic                            busy_o,
  output logic       [  RingPtrWidth-1:0] sq_head_o,
  output logic       [              31:0] jobs_done_o,
  output logic                            mem_timeout_o,
  output logic                            cq_write_error_o,
  output logic                            completion_o,
  output logic                            fatal_o
);


  typedef enum logic [2:0] {
    StIdle,
    StFetch,
    StRun,
    StFinish,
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

  assign halted = mem_timeout_q || cq_write_error_q;
  assign sq_pending = (sq_tail_i != sq_head_q);
  assign cq_used = cq_tail_q - cq_head_i;
  assign cq_full = (cq_used == RingPtrWidth'(RingEntries));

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
        if (finish_done_i && write_idle_i) begin
          state_d = StComplete;
        end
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
    end else begin
      state_q <= state_d;
      job_start_q <= (state_q == StFetch) && fetch_done_i && (fetch_code_i == JobOk);
      finish_q <= (state_q == StRun) && query_done_i;
      if ((state_q == StFetch) && fetch_done_i && (fetch_code_i == JobOk)) begin
        active_q <= 1'b1;
      end else if (query_done_i) begin
        active_q <= 1'b0;
      end
      if (state_q == StFetch && fetch_done_i) begin
        started_q <= (fetch_code_i == JobOk);
      end
    end
  end

  // job context for the completion entry
  always_ff @(posedge clk_i) begin
    if (state_q == StFetch && fetch_done_i) begin
      job_id_q <= fetch_job_id_i;
      block_count_q <= fetch_block_count_i;
      code_q <= fetch_code_i;
      if (fetch_code_i == JobOk) begin
        job_q <= fetch_job_i;
      end
    end
    if (state_q == StIdle) begin
      sq_index_q <= sq_head_q[RingIndexWidth-1:0];
    end
    if (state_q == StFinish) begin
      code_q <= query_code_i;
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

  // completion writer inputs
  assign fetch_base_o = sq_base_i;
  assign fetch_index_o = sq_head_q[RingIndexWidth-1:0];
  assign cq_tail_o = cq_tail_q;
  assign cq_job_id_o = job_id_q;
  assign cq_code_o = code_q;
  assign cq_sq_index_o = sq_index_q;
  assign cq_block_count_o = block_count_q;
  assign cq_stats_o = started_q ? stats_i : '0;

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_start_o |-> sq_head_q != sq_tail_i);

  completion_waits_for_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_start_o |-> !cq_full);

  job_held_between_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !job_start_o |-> $stable(job_q));

endmodule
