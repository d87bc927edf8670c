module mcs_reorder
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg,
  localparam int unsigned Lanes = Cfg.lanes
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // only the error policy and the join phase of the job are used
  // verilator lint_off UNUSEDSIGNAL
  input  job_t                            job_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                            job_start_i,
  input  logic                            abort_i,
  input  logic                            order_valid_i,
  input  order_t                          order_i,
  output logic                            order_ready_o,
  input  logic          [      Lanes-1:0] rec_valid_i,
  input  record_t       [      Lanes-1:0] rec_i,
  output logic          [      Lanes-1:0] rec_pop_o,
  input  logic          [      Lanes-1:0] sum_valid_i,
  input  summary_t      [      Lanes-1:0] sum_i,
  output logic          [      Lanes-1:0] sum_pop_o,
  output logic                            commit_valid_o,
  output commit_t                         commit_o,
  input  logic                            commit_ready_i,
  output logic                            status_valid_o,
  output status_event_t                   status_o,
  input  logic                            status_ready_i,
  output logic                            credit_valid_o,
  output logic          [LaneIdWidth-1:0] credit_lane_o,
  output logic                            policy_abort_o,
  input  logic                            window_commit_done_i,
  input  logic                            window_overflow_i,
  input  logic                            window_room_i,
  output logic                            idle_o
);

  localparam logic [7:0] FlagThreshold = 8'h10;

  typedef enum logic [1:0] {
    ReorderFetch,
    ReorderStream,
    ReorderEnd
  } reorder_state_e;

  reorder_state_e state_q;
  order_t head_q;
  logic [SeqWidth-1:0] expected_seq_q;
  logic hold_q;
  logic window_wait_q;
  logic window_passed_q;

  logic commit_valid_q;
  commit_t commit_q;
  logic status_valid_q;
  status_event_t status_q;
  logic credit_valid_q;
  logic [LaneIdWidth-1:0] credit_lane_q;
  logic policy_abort_q;

  logic commit_free;
  logic status_free;
  logic head_rec_valid;
  record_t head_rec;
  logic head_sum_valid;
  summary_t head_sum;

  // next-cycle actions
  logic commit_load;
  commit_t commit_next;
  logic status_load;
  status_event_t status_next;
  logic order_pop;
  logic rec_pop;
  logic sum_pop;
  logic credit_return;
  logic flag_seen;
  logic join_b;
  logic window_clear;
  logic window_hold;
  logic window_final;
  logic end_sent;
  logic entry_start;
  reorder_state_e state_next;

  assign commit_free = !commit_valid_q || commit_ready_i;
  assign status_free = !status_valid_q || status_ready_i;

  assign head_rec_valid = rec_valid_i[head_q.lane];
  assign head_rec = rec_i[head_q.lane];
  assign head_sum_valid = sum_valid_i[head_q.lane];
  assign head_sum = sum_i[head_q.lane];

  // In the B phase of a join the next block waits until the window writer has applied the
  // commit of the last one, so that a final overflow stops the stream before it moves on. It
  // need not wait while the writer has room for more windows than can still reach that commit.
  assign join_b = job_i.join_job && job_i.join_phase_b;
  assign window_clear = window_commit_done_i && !window_overflow_i;
  assign window_hold = window_wait_q && !window_clear && (!window_room_i || window_commit_done_i);
  assign window_final = window_wait_q && window_commit_done_i && window_overflow_i;

  always_comb begin
    commit_load = 1'b0;
    commit_next = '0;
    commit_next.index = head_q.index;
    status_load = 1'b0;
    status_next = '0;
    status_next.index = head_q.index;
    order_pop = 1'b0;
    rec_pop = 1'b0;
    sum_pop = 1'b0;
    credit_return = 1'b0;
    flag_seen = 1'b0;
    state_next = state_q;

    unique case (state_q)
      ReorderFetch: begin
        status_next.index = order_i.index;
        commit_next.index = order_i.index;
        if (order_valid_i) begin
          if (abort_i) begin
            if (status_free) begin
              status_load = 1'b1;
              status_next.status = StatusAborted;
              order_pop = 1'b1;
            end
          end else if (hold_q || window_hold) begin
            // a flag under the abort policy or a final overflow stops the stream until abort
          end else if (order_i.status != StatusNone) begin
            if (status_free) begin
              status_load = 1'b1;
              status_next.status = order_i.status;
              order_pop = 1'b1;
              flag_seen = (order_i.status >= FlagThreshold);
            end
          end else if (commit_free) begin
            commit_load = 1'b1;
            commit_next.kind = CommitStart;
            state_next = ReorderStream;
          end
        end
      end

      ReorderStream, ReorderEnd: begin
        if (abort_i) begin
          // the lane queues are flushed under abort, so end the head without reading them
          if (commit_free && status_free) begin
            commit_load = 1'b1;
            commit_next.kind = CommitEnd;
            commit_next.summary.status = StatusAborted;
            status_load = 1'b1;
            status_next.status = StatusAborted;
            order_pop = 1'b1;
            state_next = ReorderFetch;
          end
        end else if (state_q == ReorderStream) begin
          if (head_rec_valid && commit_free) begin
            rec_pop = 1'b1;
            if (head_rec.kind == RecordBlockEnd) begin
              state_next = ReorderEnd;
            end else begin
              commit_load = 1'b1;
              commit_next.kind = CommitRecord;
              commit_next.record = head_rec;
            end
          end
        end else if (head_sum_valid && commit_free && status_free) begin
          commit_load = 1'b1;
          commit_next.kind = CommitEnd;
          commit_next.summary = head_sum;
          status_load = 1'b1;
          status_next.status = head_sum.status;
          status_next.offset = head_sum.offset;
          sum_pop = 1'b1;
          order_pop = 1'b1;
          credit_return = 1'b1;
          flag_seen = (head_sum.status >= FlagThreshold);
          state_next = ReorderFetch;
        end
      end

      default: state_next = ReorderFetch;
    endcase
  end

  assign order_ready_o = order_pop;
  assign end_sent = commit_load && (commit_next.kind == CommitEnd) && join_b && !abort_i;
  assign entry_start = (state_q == ReorderFetch) && (order_pop || commit_load) && !abort_i;

  always_comb begin
    rec_pop_o = '0;
    sum_pop_o = '0;
    rec_pop_o[head_q.lane] = rec_pop;
    sum_pop_o[head_q.lane] = sum_pop;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ReorderFetch;
      head_q <= '0;
      expected_seq_q <= '0;
      hold_q <= 1'b0;
      window_wait_q <= 1'b0;
      window_passed_q <= 1'b0;
      commit_valid_q <= 1'b0;
      status_valid_q <= 1'b0;
      credit_valid_q <= 1'b0;
      credit_lane_q <= '0;
      policy_abort_q <= 1'b0;
    end else if (job_start_i) begin
      state_q <= ReorderFetch;
      head_q <= '0;
      expected_seq_q <= '0;
      hold_q <= 1'b0;
      window_wait_q <= 1'b0;
      window_passed_q <= 1'b0;
      commit_valid_q <= 1'b0;
      status_valid_q <= 1'b0;
      credit_valid_q <= 1'b0;
      policy_abort_q <= 1'b0;
    end else begin
      state_q <= state_next;
      if (state_q == ReorderFetch && state_next == ReorderStream) begin
        head_q <= order_i;
      end
      if (order_pop) begin
        expected_seq_q <= expected_seq_q + 1'b1;
      end

      if (commit_load) begin
        commit_valid_q <= 1'b1;
      end else if (commit_ready_i) begin
        commit_valid_q <= 1'b0;
      end

      if (status_load) begin
        status_valid_q <= 1'b1;
      end else if (status_ready_i) begin
        status_valid_q <= 1'b0;
      end

      credit_valid_q <= credit_return;
      if (credit_return) begin
        credit_lane_q <= head_q.lane;
      end

      policy_abort_q <= flag_seen && job_i.abort_on_error && !abort_i;
      // a final overflow holds the stream as the abort policy does
      if ((flag_seen && job_i.abort_on_error) || window_final) begin
        hold_q <= 1'b1;
      end

      if (end_sent) begin
        window_wait_q <= 1'b1;
      end else if (window_commit_done_i) begin
        window_wait_q <= 1'b0;
      end

      // an entry started on the writer's room before the report came
      if (end_sent || window_commit_done_i) begin
        window_passed_q <= 1'b0;
      end else if (window_wait_q && entry_start) begin
        window_passed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_load) begin
      commit_q <= commit_next;
    end
    if (status_load) begin
      status_q <= status_next;
    end
  end

  assign commit_valid_o = commit_valid_q;
  assign commit_o = commit_q;
  assign status_valid_o = status_valid_q;
  assign status_o = status_q;
  assign credit_valid_o = credit_valid_q;
  assign credit_lane_o = credit_lane_q;
  assign policy_abort_o = policy_abort_q;

  assign idle_o = (state_q == ReorderFetch) && !order_valid_i && !commit_valid_q &&
                  !status_valid_q && !((hold_q || window_wait_q) && !abort_i);

  // assertions
  commits_in_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_pop |-> order_i.seq == expected_seq_q);

  one_status_per_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_pop == status_load);

  head_is_queue_front :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q != ReorderFetch |-> order_valid_i && order_i == head_q);

  credit_only_for_lane_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_return |-> head_q.status == StatusNone && 32'(head_q.lane) < Lanes);

  records_only_for_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_pop_o != '0 |-> state_q == ReorderStream && !abort_i);

  no_queue_read_under_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_i |-> rec_pop_o == '0 && sum_pop_o == '0);

  stream_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == ReorderStream && head_rec_valid && commit_free && !abort_i |-> rec_pop);

  end_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == ReorderEnd && head_sum_valid && commit_free && status_free && !abort_i |-> order_pop);

  commit_valid_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    commit_valid_o && !commit_ready_i |=> commit_valid_o);

  status_valid_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    status_valid_o && !status_ready_i |=> status_valid_o);

  window_wait_only_in_b_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i) window_wait_q |-> join_b);

  one_window_commit_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_sent |-> !window_wait_q);

  no_block_before_window_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_hold && !abort_i |-> !order_pop && !commit_load);

  no_entry_past_final_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_final && !hold_q && !abort_i |-> !window_passed_q);

  no_commit_after_policy_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q && !abort_i |-> !commit_load);

endmodule
