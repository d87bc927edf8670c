module fv_reorder
  import mcs_pkg::*;
(
  input logic       clk_i,
  input logic       order_push_i,
  input logic       order_final_i,
  input logic       order_lane_i,
  input logic       abort_i,
  input logic [1:0] rec_push_i,
  input logic [1:0] rec_end_i,
  input logic [1:0] sum_push_i,
  input logic [1:0] sum_flagged_i,
  input logic       commit_ready_i,
  input logic       status_ready_i,
  input logic       abort_on_error_i,
  input logic       phase_b_i,
  input logic       window_done_i,
  input logic       window_overflow_i
);

  localparam int unsigned Lanes = 2;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned InFlight = 4;
  localparam mcs_cfg_t Cfg = '{
    lanes: Lanes,
    read_slots: 16,
    ring_entries: 64,
    lane_fifo_lines: 128,
    result_queue_depth: QueueDepth,
    blocks_in_flight: InFlight,
    write_outstanding: 256,
    terms: 8,
    products: 8,
    max_buckets: 1024,
    lane_blocks: 4,
    window_fifo_lines: 16
  };
  // fetch and start, three records, the block end and the commit end
  localparam int unsigned CommitBound = QueueDepth + 2;
  // entries are numbered modulo 8, which is more than the entries that can be outstanding
  localparam int unsigned CountWidth = 3;

  // reset and job start
  logic rst_n = 1'b0;
  logic started_q = 1'b0;
  logic job_start;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
    started_q <= rst_n;
  end

  assign job_start = rst_n && !started_q;

  logic abort_on_error_q;
  logic phase_b_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      abort_on_error_q <= abort_on_error_i;
      phase_b_q <= phase_b_i;
    end
  end

  job_t job;

  always_comb begin
    job = '0;
    job.abort_on_error = abort_on_error_q;
    job.join_job = phase_b_q;
    job.join_phase_b = phase_b_q;
  end

  // dispatch-order queue fed by the environment, indices count up from zero
  logic [CountWidth-1:0] pushed_q;
  order_t order_entry;
  logic order_push_ready;
  logic order_valid;
  order_t order;
  logic order_ready;
  logic [$clog2(InFlight+1)-1:0] order_level;

  always_comb begin
    order_entry = '0;
    order_entry.seq = SeqWidth'(pushed_q);
    order_entry.index = BlockIndexWidth'(pushed_q);
    order_entry.lane = order_final_i ? '0 : LaneIdWidth'(order_lane_i);
    order_entry.status = order_final_i ? StatusHeaderChanged : StatusNone;
  end

  mcs_fifo #(
    .data_t(order_t),
    .Depth (InFlight)
  ) u_order_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .flush_i     (job_start),
    .push_valid_i(order_push_i),
    .push_data_i (order_entry),
    .push_ready_o(order_push_ready),
    .pop_valid_o (order_valid),
    .pop_data_o  (order),
    .pop_ready_i (order_ready),
    .level_o     (order_level)
  );

  // lane queues
  logic [Lanes-1:0] rec_ready;
  logic [Lanes-1:0] sum_ready;
  logic [Lanes-1:0] head_rec_valid;
  record_t [Lanes-1:0] head_rec;
  logic [Lanes-1:0] head_rec_pop;
  logic [Lanes-1:0] head_sum_valid;
  summary_t [Lanes-1:0] head_sum;
  logic [Lanes-1:0] head_sum_pop;
  logic [Lanes-1:0][7:0] queue_level;
  logic [Lanes-1:0] queue_stall;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_queue
    record_t  record;
    summary_t summary;

    always_comb begin
      record = '0;
      record.kind = rec_end_i[lane] ? RecordBlockEnd : RecordInterval;
      summary = '0;
      summary.status = sum_flagged_i[lane] ? StatusCrcMismatch : StatusOk;
    end

    mcs_result_queue #(
      .Cfg(Cfg)
    ) u_result_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .flush_i         (abort_i | job_start),
      .rec_valid_i     (rec_push_i[lane]),
      .rec_i           (record),
      .rec_ready_o     (rec_ready[lane]),
      .sum_valid_i     (sum_push_i[lane]),
      .sum_i           (summary),
      .sum_ready_o     (sum_ready[lane]),
      .head_rec_valid_o(head_rec_valid[lane]),
      .head_rec_o      (head_rec[lane]),
      .head_rec_pop_i  (head_rec_pop[lane]),
      .head_sum_valid_o(head_sum_valid[lane]),
      .head_sum_o      (head_sum[lane]),
      .head_sum_pop_i  (head_sum_pop[lane]),
      .level_o         (queue_level[lane]),
      .stall_o         (queue_stall[lane])
    );
  end

  logic commit_valid;
  commit_t commit;
  logic status_valid;
  status_event_t status;
  logic credit_valid;
  logic [LaneIdWidth-1:0] credit_lane;
  logic policy_abort;
  logic idle;

  mcs_reorder #(
    .Cfg(Cfg)
  ) u_reorder (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .job_i               (job),
    .job_start_i         (job_start),
    .abort_i             (abort_i),
    .order_valid_i       (order_valid),
    .order_i             (order),
    .order_ready_o       (order_ready),
    .rec_valid_i         (head_rec_valid),
    .rec_i               (head_rec),
    .rec_pop_o           (head_rec_pop),
    .sum_valid_i         (head_sum_valid),
    .sum_i               (head_sum),
    .sum_pop_o           (head_sum_pop),
    .commit_valid_o      (commit_valid),
    .commit_o            (commit),
    .commit_ready_i      (commit_ready_i),
    .status_valid_o      (status_valid),
    .status_o            (status),
    .status_ready_i      (status_ready_i),
    .credit_valid_o      (credit_valid),
    .credit_lane_o       (credit_lane),
    .policy_abort_o      (policy_abort),
    .window_commit_done_i(window_done_i),
    .window_overflow_i   (window_overflow_i),
    .window_room_i       (1'b0),
    .idle_o              (idle)
  );

  logic order_fire;
  logic status_fire;
  logic commit_fire;

  assign order_fire  = order_push_i && order_push_ready;
  assign status_fire = status_valid && status_ready_i;
  assign commit_fire = commit_valid && commit_ready_i;

  // environment and monitors
  logic abort_seen_q;
  logic policy_seen_q;
  logic [CountWidth-1:0] statuses_q;
  logic in_block_q;
  logic [CountWidth-1:0] block_q;
  logic [CountWidth-1:0] assigned_q[Lanes];
  logic [CountWidth-1:0] ended_q[Lanes];
  logic [CountWidth-1:0] summed_q[Lanes];
  logic [CountWidth-1:0] ends_queued_q[Lanes];
  logic [CountWidth-1:0] held_q[Lanes];
  logic [CountWidth-1:0] wait_q;
  logic owed_q;
  logic [CountWidth-1:0] ended_index_q;
  logic overflow_seen_q;
  logic head_ready;
  logic head_lane;

  assign head_lane = order.lane[0];
  assign head_ready = order_valid && (order.status == StatusNone) &&
                      (ends_queued_q[head_lane] != '0) && head_sum_valid[head_lane];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      abort_seen_q <= 1'b0;
      policy_seen_q <= 1'b0;
      statuses_q <= '0;
      in_block_q <= 1'b0;
      block_q <= '0;
      wait_q <= '0;
      owed_q <= 1'b0;
      ended_index_q <= '0;
      overflow_seen_q <= 1'b0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        assigned_q[lane] <= '0;
        ended_q[lane] <= '0;
        summed_q[lane] <= '0;
        ends_queued_q[lane] <= '0;
        held_q[lane] <= '0;
      end
    end else begin
      if (order_fire) begin
        pushed_q <= pushed_q + 1'b1;
      end
      abort_seen_q  <= abort_seen_q || abort_i;
      policy_seen_q <= policy_abort;
      if (status_fire) begin
        statuses_q <= statuses_q + 1'b1;
      end
      if (commit_fire && commit.kind == CommitStart) begin
        in_block_q <= 1'b1;
        block_q <= commit.index[CountWidth-1:0];
      end
      if (commit_fire && commit.kind == CommitEnd) begin
        in_block_q <= 1'b0;
      end
      // the window writer answers each commit of the B phase once
      if (commit_fire && commit.kind == CommitEnd && phase_b_q && !abort_i && !abort_seen_q) begin
        owed_q <= 1'b1;
        ended_index_q <= commit.index[CountWidth-1:0];
      end else if (window_done_i) begin
        owed_q <= 1'b0;
      end
      overflow_seen_q <= window_done_i && window_overflow_i && owed_q;
      wait_q <= (order_ready || !head_ready || abort_i || !commit_ready_i || !status_ready_i
                 || owed_q) ? '0 : wait_q + 1'b1;

      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (order_fire && !order_final_i && order_lane_i == lane[0]) begin
          assigned_q[lane] <= assigned_q[lane] + 1'b1;
        end
        if (rec_push_i[lane] && rec_end_i[lane]) begin
          ended_q[lane] <= ended_q[lane] + 1'b1;
        end
        if (sum_push_i[lane]) begin
          summed_q[lane] <= summed_q[lane] + 1'b1;
        end
        ends_queued_q[lane] <= ends_queued_q[lane] +
            CountWidth'(rec_push_i[lane] && rec_end_i[lane]) -
            CountWidth'(head_rec_pop[lane] && head_rec[lane].kind == RecordBlockEnd);
        held_q[lane] <= held_q[lane] +
            CountWidth'(order_fire && !order_final_i && order_lane_i == lane[0]) -
            CountWidth'(credit_valid && credit_lane == LaneIdWidth'(lane));
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      assume (!abort_seen_q || abort_i);
      assume (!policy_seen_q || abort_i);
      // a final overflow is answered with abort like a policy stop
      assume (!overflow_seen_q || abort_i);
      assume (!window_done_i || (owed_q && phase_b_q));
`ifdef FV_BOUNDED
      // the bounded checks need no B phase, whose hold the unbounded run proves
      assume (!phase_b_q);
`endif
      assume (!job_start || (!abort_i && !order_push_i));

      // a lane holds Cfg.lane_blocks blocks, and pushes only for blocks it holds
      assume (!order_push_i || order_final_i || held_q[order_lane_i] < CountWidth'(Cfg.lane_blocks));
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        assume (!rec_push_i[lane] || (rec_ready[lane] && !abort_i && !job_start));
        assume (!rec_push_i[lane] || (assigned_q[lane] != ended_q[lane]));
        assume (!sum_push_i[lane] || (sum_ready[lane] && !abort_i && !job_start));
        assume (!sum_push_i[lane] || (summed_q[lane] != ended_q[lane]));
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && started_q) begin
      // every entry gets exactly one status, in queue order
      assert (!status_fire || status.index == BlockIndexWidth'(statuses_q));
      assert (CountWidth'(pushed_q - statuses_q) <= CountWidth'(InFlight + 1));
      assert (!(idle && !order_valid) || statuses_q == pushed_q);

      // only the head streams, framed by start and end
      assert (!(commit_fire && commit.kind == CommitStart) || !in_block_q);
      assert (!(commit_fire && commit.kind != CommitStart) ||
              (in_block_q && commit.index == BlockIndexWidth'(block_q)));
      assert (!(commit_fire && commit.kind == CommitStart) ||
              CountWidth'(commit.index[CountWidth-1:0] - statuses_q) <= CountWidth'(InFlight));
      assert (!(head_rec_pop != '0) || !abort_i);

      assert (!credit_valid || credit_lane < LaneIdWidth'(Lanes));

      // in the B phase nothing after a block moves until the writer has answered its commit
      assert (!(commit_fire && commit.kind == CommitStart) || !owed_q || abort_i || abort_seen_q);
      assert (!(commit_fire && commit.kind == CommitEnd) || !owed_q || abort_i || abort_seen_q);
      assert (!status_fire || !owed_q || abort_i || abort_seen_q ||
              status.index[CountWidth-1:0] == ended_index_q);
      assert (!(owed_q && !abort_i) || !idle);
    end
  end

`ifdef FV_BOUNDED
  // These two need invariants over the queue contents that the unbounded engine does not
  // find in reasonable time, so they are checked to the depth set in reorder.sby.
  always @(posedge clk_i) begin
    if (rst_n && started_q) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        assert (!(credit_valid && credit_lane == LaneIdWidth'(lane)) || held_q[lane] != '0);
      end

      // a head whose records and summary are queued commits within the bound
      assert (wait_q <= CountWidth'(CommitBound));
    end
  end
`endif

endmodule
