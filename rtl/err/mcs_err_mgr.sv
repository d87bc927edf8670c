module mcs_err_mgr
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg,
  localparam int unsigned Lanes = Cfg.lanes
) (
  input  logic                                                     clk_i,
  input  logic                                                     rst_ni,
  input  reg_cfg_t                                                 cfg_i,
  input  job_t                                                     job_i,
  input  logic                                                     job_start_i,
  input  logic                                                     job_active_i,
  input  logic                                                     finish_i,
  output logic                                                     finish_done_o,
  input  logic                                                     scan_status_valid_i,
  input  status_event_t                                            scan_status_i,
  output logic                                                     scan_status_ready_o,
  input  logic                                                     commit_status_valid_i,
  input  status_event_t                                            commit_status_i,
  output logic                                                     commit_status_ready_o,
  input  logic                                                     host_abort_i,
  input  logic                                                     policy_abort_i,
  input  logic                                                     write_error_i,
  input  logic                                                     join_overflow_i,
  input  logic                                                     window_error_i,
  input  logic                                                     mem_timeout_i,
  output logic                                                     abort_o,
  input  logic                                                     scan_done_i,
  input  logic                                                     dispatch_idle_i,
  input  logic                                                     reorder_idle_i,
  input  logic                                                     read_idle_i,
  input  logic                                                     walk_idle_i,
  input  logic                                                     walk_stopped_i,
  input  logic          [          Lanes-1:0]                      lane_busy_i,
  input  logic          [          Lanes-1:0]                      lane_starved_i,
  input  logic          [          Lanes-1:0]                      lane_mem_wait_i,
  input  logic          [          Lanes-1:0]                      lane_window_wait_i,
  input  logic          [          Lanes-1:0][PayloadPosWidth-1:0] lane_window_number_i,
  input  logic          [          Lanes-1:0]                      lane_block_start_i,
  input  logic          [          Lanes-1:0][PayloadPosWidth-1:0] lane_block_number_i,
  output logic          [          Lanes-1:0]                      lane_timeout_o,
  output logic          [          Lanes-1:0][PayloadPosWidth-1:0] lane_timeout_number_o,
  output logic                                                     query_done_o,
  output job_code_e                                                query_code_o,
  output logic                                                     status_valid_o,
  output wr_cmd_t                                                  status_cmd_o,
  input  logic                                                     status_ready_i,
  output logic                                                     qlog_valid_o,
  output wr_cmd_t                                                  qlog_cmd_o,
  input  logic                                                     qlog_ready_i,
  input  logic                                                     qlog_ack_valid_i,
  output logic          [BigRingPtrWidth-1:0]                      qlog_tail_o,
  output logic          [               31:0]                      qlog_drops_o,
  output logic                                                     qlog_drop_event_o,
  output logic          [BlockCountWidth-1:0]                      blocks_ok_o,
  output logic          [BlockCountWidth-1:0]                      blocks_pruned_o,
  output logic          [BlockCountWidth-1:0]                      blocks_flagged_o,
  output logic          [BlockCountWidth-1:0]                      blocks_aborted_o,
  output logic          [               31:0]                      qlog_written_o
);

  localparam int unsigned InputDepth = 2;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned LineWidth = AddrWidth - BeatShift;
  localparam int unsigned FlushIdleCycles = 4;
  localparam int unsigned IdleWidth = $clog2(FlushIdleCycles + 1);
  localparam int unsigned DoneIdleCycles = 2;
  localparam int unsigned StopIdleCycles = 2;
  localparam int unsigned HalfWidth = AddrWidth / 2;

  // input queues
  logic scan_valid;
  status_event_t scan_event;
  logic scan_pop;
  logic commit_valid;
  status_event_t commit_event;
  logic commit_pop;
  logic [$clog2(InputDepth+1)-1:0] scan_level;
  logic [$clog2(InputDepth+1)-1:0] commit_level;
  logic prefer_commit_q;

  // selected event
  logic select_valid_q;
  status_event_t select_q;
  logic select_take;
  logic select_flagged;

  // addressed event
  logic event_valid_q;
  status_event_t event_q;
  logic [HalfWidth:0] address_low;
  logic [AddrWidth-1:0] status_base_q;
  logic [AddrWidth-1:HalfWidth] status_high_next_q;
  logic [AddrWidth-1:0] byte_addr_q;
  logic event_flagged_q;
  logic event_take;

  // gathered status line
  logic line_valid_q;
  logic [LineWidth-1:0] line_addr_q;
  logic [DataWidth-1:0] line_data_q;
  logic [BeatBytes-1:0] line_strb_q;
  logic [IdleWidth-1:0] quiet_q;
  logic out_valid_q;
  wr_cmd_t out_cmd_q;
  logic out_free;
  logic same_line;
  logic line_accept;
  logic line_flush;
  logic idle_flush;

  // quarantine log
  logic qlog_entry_ready;
  logic qlog_idle;

  // job outcome
  logic count_valid_q;
  status_e count_status_q;
  logic [BlockCountWidth-1:0] ok_q;
  logic [BlockCountWidth-1:0] pruned_q;
  logic [BlockCountWidth-1:0] flagged_q;
  logic [BlockCountWidth-1:0] aborted_q;
  logic abort_q;
  job_code_e cause_q;
  logic write_error_q;
  logic select_move;
  logic in_query;
  logic host_cause;
  logic policy_cause;
  logic policy_flag;
  logic write_cause;
  logic overflow_cause;
  logic window_cause;
  logic window_seen_q;
  logic stop_idle;
  logic [$clog2(StopIdleCycles+1)-1:0] stop_run_q;
  logic window_stop;
  logic pipeline_empty;
  logic all_idle;
  logic [$clog2(DoneIdleCycles+1)-1:0] idle_run_q;
  logic query_done_q;
  logic query_over_q;
  logic finishing_q;
  logic finish_done_q;

  // mem_timeout halts the engine in the front end, and the other fields belong to other units
  logic unused_inputs;
  assign unused_inputs = ^{mem_timeout_i, cfg_i, job_i};

  // status event queues
  mcs_fifo #(
    .data_t(status_event_t),
    .Depth (InputDepth)
  ) u_scan_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(scan_status_valid_i),
    .push_data_i (scan_status_i),
    .push_ready_o(scan_status_ready_o),
    .pop_valid_o (scan_valid),
    .pop_data_o  (scan_event),
    .pop_ready_i (scan_pop),
    .level_o     (scan_level)
  );

  mcs_fifo #(
    .data_t(status_event_t),
    .Depth (InputDepth)
  ) u_commit_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(commit_status_valid_i),
    .push_data_i (commit_status_i),
    .push_ready_o(commit_status_ready_o),
    .pop_valid_o (commit_valid),
    .pop_data_o  (commit_event),
    .pop_ready_i (commit_pop),
    .level_o     (commit_level)
  );

  // round-robin pick, one event per cycle
  assign select_take = !select_valid_q || event_take || !event_valid_q;

  always_comb begin
    scan_pop   = 1'b0;
    commit_pop = 1'b0;
    if (select_take) begin
      if (commit_valid && (prefer_commit_q || !scan_valid)) begin
        commit_pop = 1'b1;
      end else if (scan_valid) begin
        scan_pop = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_commit_q <= 1'b0;
      select_valid_q  <= 1'b0;
    end else begin
      if (scan_pop) begin
        prefer_commit_q <= 1'b1;
      end else if (commit_pop) begin
        prefer_commit_q <= 1'b0;
      end
      if (select_take) begin
        select_valid_q <= scan_pop || commit_pop;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_take) begin
      select_q <= commit_pop ? commit_event : scan_event;
    end
  end

  // byte address and per-job counts
  assign select_flagged = (select_q.status >= StatusDirReadError);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
    end else if (event_take || !event_valid_q) begin
      event_valid_q <= select_valid_q;
    end
  end

  // the index is added to the low half, and the high half is picked from a precomputed increment
  assign address_low = {1'b0, status_base_q[HalfWidth-1:0]} + {1'b0, HalfWidth'(select_q.index)};

  always_ff @(posedge clk_i) begin
    status_base_q <= job_i.status_addr;
    status_high_next_q <= status_base_q[AddrWidth-1:HalfWidth] + 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (event_take || !event_valid_q) begin
      event_q <= select_q;
      event_flagged_q <= select_flagged;
      byte_addr_q <= {
        address_low[HalfWidth] ? status_high_next_q : status_base_q[AddrWidth-1:HalfWidth],
        address_low[HalfWidth-1:0]
      };
    end
  end

  // counts follow a registered copy of the move, off the ready path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
    end else begin
      count_valid_q <= select_move;
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_move) begin
      count_status_q <= select_q.status;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_q <= '0;
      pruned_q <= '0;
      flagged_q <= '0;
      aborted_q <= '0;
    end else if (job_start_i) begin
      ok_q <= '0;
      pruned_q <= '0;
      flagged_q <= '0;
      aborted_q <= '0;
    end else if (count_valid_q) begin
      if (count_status_q >= StatusDirReadError) begin
        flagged_q <= flagged_q + 1'b1;
      end
      if (count_status_q == StatusOk) begin
        ok_q <= ok_q + 1'b1;
      end
      if (count_status_q == StatusPruned) begin
        pruned_q <= pruned_q + 1'b1;
      end
      if (count_status_q == StatusAborted) begin
        aborted_q <= aborted_q + 1'b1;
      end
    end
  end

  // status line gathering
  assign out_free = !out_valid_q || status_ready_i;
  assign same_line = line_valid_q && (line_addr_q == byte_addr_q[AddrWidth-1:BeatShift]);
  assign line_accept = event_valid_q && (!line_valid_q || same_line || out_free);
  assign event_take = line_accept && (!event_flagged_q || qlog_entry_ready);
  assign idle_flush = line_valid_q && !event_valid_q && out_free
      && (quiet_q == IdleWidth'(FlushIdleCycles) || finishing_q);
  assign line_flush = (event_take && line_valid_q && !same_line) || idle_flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= 1'b0;
      line_strb_q <= '0;
      quiet_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (event_take) begin
        line_valid_q <= 1'b1;
        line_strb_q <= (same_line ? line_strb_q : '0) | (BeatBytes'(1) << byte_addr_q[BeatShift-1:0]);
      end else if (idle_flush) begin
        line_valid_q <= 1'b0;
        line_strb_q  <= '0;
      end

      if (event_take) begin
        quiet_q <= '0;
      end else if (quiet_q != IdleWidth'(FlushIdleCycles)) begin
        quiet_q <= quiet_q + 1'b1;
      end

      if (line_flush) begin
        out_valid_q <= 1'b1;
      end else if (status_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (event_take) begin
      line_addr_q <= byte_addr_q[AddrWidth-1:BeatShift];
      line_data_q[8*byte_addr_q[BeatShift-1:0]+:8] <= event_q.status;
    end
    if (line_flush) begin
      out_cmd_q <= '{addr: {line_addr_q, BeatShift'(0)}, data: line_data_q, strb: line_strb_q};
    end
  end

  assign status_valid_o = out_valid_q;
  assign status_cmd_o   = out_cmd_q;

  // quarantine log
  mcs_qlog u_qlog (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .job_start_i     (job_start_i),
    .job_id_i        (job_i.job_id),
    .second_tag_i    (job_i.join_phase_b),
    .base_i          (cfg_i.qlog_base),
    .size_i          (cfg_i.qlog_size),
    .head_i          (cfg_i.qlog_head),
    .entry_valid_i   (line_accept && event_flagged_q),
    .entry_ready_o   (qlog_entry_ready),
    .entry_i         (event_q),
    .qlog_valid_o    (qlog_valid_o),
    .qlog_cmd_o      (qlog_cmd_o),
    .qlog_ready_i    (qlog_ready_i),
    .qlog_ack_valid_i(qlog_ack_valid_i),
    .tail_o          (qlog_tail_o),
    .drops_o         (qlog_drops_o),
    .drop_event_o    (qlog_drop_event_o),
    .written_o       (qlog_written_o),
    .idle_o          (qlog_idle)
  );

  // abort decision and completion code
  assign select_move = select_valid_q && (event_take || !event_valid_q);
  assign in_query = job_active_i && !query_over_q && !job_start_i;
  assign host_cause = host_abort_i && (job_start_i || (job_active_i && !query_over_q));
  assign policy_cause = in_query && policy_abort_i;
  assign policy_flag = in_query && job_i.abort_on_error && select_move && select_flagged;
  assign write_cause = in_query && write_error_i;
  assign overflow_cause = in_query && job_i.join_phase_b && join_overflow_i;
  assign window_cause = in_query && job_i.join_job && !job_i.join_phase_b && window_error_i;

  // a window read error stops the job only once every candidate passed on before it has committed
  assign stop_idle = window_seen_q && walk_stopped_i && dispatch_idle_i && reorder_idle_i;
  assign window_stop = in_query && stop_run_q == $bits(stop_run_q)'(StopIdleCycles);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_seen_q <= 1'b0;
      stop_run_q <= '0;
    end else if (job_start_i) begin
      window_seen_q <= 1'b0;
      stop_run_q <= '0;
    end else begin
      if (window_cause) begin
        window_seen_q <= 1'b1;
      end
      if (!stop_idle) begin
        stop_run_q <= '0;
      end else if (stop_run_q != $bits(stop_run_q)'(StopIdleCycles)) begin
        stop_run_q <= stop_run_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
      cause_q <= JobOk;
      write_error_q <= 1'b0;
    end else if (job_start_i) begin
      // the A phase of a join whose B phase failed aborts at once, and the front end picks its code
      abort_q <= host_cause || job_i.abort_at_start;
      cause_q <= host_cause ? JobAborted : JobOk;
      write_error_q <= 1'b0;
    end else begin
      if (host_cause || policy_cause || write_cause || overflow_cause || window_stop) begin
        abort_q <= 1'b1;
      end
      // a flag under the abort policy decides the code over a host abort
      if (policy_cause || policy_flag) begin
        cause_q <= JobPolicyAborted;
      end else if (cause_q == JobOk && overflow_cause) begin
        cause_q <= JobJoinOverflow;
      end else if (cause_q == JobOk && window_cause) begin
        cause_q <= JobWindowReadError;
      end else if (cause_q == JobOk && host_cause) begin
        cause_q <= JobAborted;
      end
      // late write errors, such as on the aggregate area, still decide the code
      if (write_error_i) begin
        write_error_q <= 1'b1;
      end
    end
  end

  assign abort_o = abort_q;
  assign query_code_o = write_error_q ? JobWriteError : cause_q;

  // query done once every unit has stayed idle and every status write is out
  assign pipeline_empty = (scan_level == '0) && (commit_level == '0) && !select_valid_q && !count_valid_q
      && !event_valid_q && !line_valid_q && !out_valid_q && qlog_idle;
  assign all_idle = scan_done_i && dispatch_idle_i && reorder_idle_i && read_idle_i && walk_idle_i
      && pipeline_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_run_q <= '0;
      query_done_q <= 1'b0;
      query_over_q <= 1'b0;
      finishing_q <= 1'b0;
      finish_done_q <= 1'b0;
    end else begin
      query_done_q <= 1'b0;
      if (job_start_i) begin
        idle_run_q <= '0;
        query_over_q <= 1'b0;
        finishing_q <= 1'b0;
        finish_done_q <= 1'b0;
      end else begin
        if (!all_idle || !job_active_i || query_over_q) begin
          idle_run_q <= '0;
        end else if (idle_run_q == $bits(idle_run_q)'(DoneIdleCycles - 1)) begin
          idle_run_q   <= '0;
          query_done_q <= 1'b1;
          query_over_q <= 1'b1;
        end else begin
          idle_run_q <= idle_run_q + 1'b1;
        end

        if (finish_i) begin
          finishing_q <= 1'b1;
        end else if (finishing_q && pipeline_empty) begin
          finishing_q   <= 1'b0;
          finish_done_q <= 1'b1;
        end
      end
    end
  end

  assign query_done_o = query_done_q;
  assign finish_done_o = finish_done_q;

  assign blocks_ok_o = ok_q;
  assign blocks_pruned_o = pruned_q;
  assign blocks_flagged_o = flagged_q;
  assign blocks_aborted_o = aborted_q;

  // lane watchdogs
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_watchdog
    mcs_watchdog u_watchdog (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (job_start_i),
      .limit_i         (cfg_i.watchdog_limit),
      .busy_i          (lane_busy_i[lane]),
      .starved_i       (lane_starved_i[lane]),
      .mem_wait_i      (lane_mem_wait_i[lane]),
      .window_wait_i   (lane_window_wait_i[lane]),
      .window_number_i (lane_window_number_i[lane]),
      .block_start_i   (lane_block_start_i[lane]),
      .block_number_i  (lane_block_number_i[lane]),
      .timeout_o       (lane_timeout_o[lane]),
      .timeout_number_o(lane_timeout_number_o[lane])
    );
  end

  // status path checks
  status_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_valid_o && !status_ready_i |=> status_valid_o && $stable(
    status_cmd_o
  ));

  one_byte_per_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    event_take && same_line |-> !line_strb_q[byte_addr_q[BeatShift-1:0]]);

  no_empty_status_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_valid_o |-> status_cmd_o.strb != '0);

  status_address_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_valid_q |-> $stable(
    job_i.status_addr
  ));

  known_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    select_valid_q |-> select_q.status != StatusNone);

  abort_held_until_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_o && !job_start_i |=> abort_o);

  query_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) query_done_o |-> query_over_q);

  no_status_after_query_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    query_over_q && !job_start_i |-> !scan_status_valid_i && !commit_status_valid_i);

  // an A phase that never runs gives every block exactly one ABORTED
  abort_at_start_only_aborted :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    select_valid_q && job_i.abort_at_start |-> select_q.status == StatusAborted);

  abort_at_start_fills_every_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    query_done_o && job_i.abort_at_start |-> aborted_q == job_i.block_count
      && ok_q == '0 && pruned_q == '0 && flagged_q == '0);

  // the walk holds its stopped candidate until the abort, so the query cannot end first
  no_done_before_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    window_seen_q && !abort_q |-> !query_done_o);

  window_stop_only_in_a_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    window_seen_q |-> job_i.join_job && !job_i.join_phase_b);

  // a scan event that waited through a commit pick is taken before the next commit
  scan_not_starved :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    commit_pop && scan_valid |=> !commit_pop until scan_pop);

endmodule
