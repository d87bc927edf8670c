module fv_dispatch
  import mcs_pkg::*;
#(
  // join jobs are left out of the unbounded proof, which does not finish with the
  // join's candidate queue, and are checked by a bounded run of their own
  parameter bit JoinJobs = 1'b1
) (
  input logic            clk_i,
  input logic            cand_valid_i,
  input logic            cand_final_i,
  input logic [1:0]      cand_length_i,
  input logic [1:0]      lane_ready_i,
  input logic [1:0]      integ_ready_i,
  input logic [1:0]      pay_ready_i,
  input logic [1:0]      win_ready_i,
  input logic            join_i,
  input logic            cand_windows_i,
  input logic [1:0][7:0] queue_level_i,
  input logic            order_ready_i,
  input logic            credit_valid_i,
  input logic            credit_lane_i,
  input logic            abort_i
);

  localparam int unsigned Lanes = 2;
  localparam int unsigned InFlight = 4;
  localparam mcs_cfg_t Cfg = '{
    lanes: Lanes,
    read_slots: 16,
    ring_entries: 64,
    lane_fifo_lines: 128,
    result_queue_depth: 4,
    blocks_in_flight: InFlight,
    write_outstanding: 256,
    terms: 8,
    products: 8,
    max_buckets: 1024,
    lane_blocks: 4,
    window_fifo_lines: 16
  };
  // candidates are numbered modulo 8, more than can be between the ports and the queue output,
  // and modulo 16 with the join's candidate queue
  localparam int unsigned CountWidth = JoinJobs ? 4 : 3;
  localparam int unsigned JoinQueueDepth = 8;
  // the dispatcher's ring of payload lengths, one per credit
  localparam int unsigned LengthIndexWidth = $clog2(Cfg.lane_blocks);
  // wide enough for a lane's credits and blocks added without a wrap
  localparam int unsigned SumWidth = CountWidth + 1;

  logic rst_n = 1'b0;
  logic started_q = 1'b0;
  logic job_start;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
    started_q <= rst_n;
  end

  assign job_start = rst_n && !started_q;

  logic [CountWidth-1:0] taken_q;
  job_t job;
  block_t cand;

  always_comb begin
    job = '0;
    job.join_job = join_i;
    cand = '0;
    cand.index = BlockIndexWidth'(taken_q);
    cand.status = cand_final_i ? StatusHeaderReadError : StatusNone;
    cand.payload_length = PayloadLengthWidth'(cand_length_i) + 1'b1;
    cand.window_count = JoinWindowIndexWidth'(cand_windows_i);
  end

  logic cand_ready;
  logic [Lanes-1:0] lane_valid;
  block_t [Lanes-1:0] lane_block;
  logic [Lanes-1:0] integ_valid;
  logic [Lanes-1:0] pay_valid;
  payload_cmd_t [Lanes-1:0] pay_cmd;
  logic [Lanes-1:0] win_valid;
  window_cmd_t [Lanes-1:0] win_cmd;
  logic order_valid;
  order_t order;
  logic idle;

  mcs_dispatch #(
    .Cfg(Cfg)
  ) u_dispatch (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .job_i         (job),
    .job_start_i   (job_start),
    .abort_i       (abort_i),
    .cand_valid_i  (cand_valid_i),
    .cand_i        (cand),
    .cand_ready_o  (cand_ready),
    .lane_valid_o  (lane_valid),
    .lane_block_o  (lane_block),
    .lane_ready_i  (lane_ready_i),
    .integ_valid_o (integ_valid),
    .integ_ready_i (integ_ready_i),
    .pay_valid_o   (pay_valid),
    .pay_o         (pay_cmd),
    .pay_ready_i   (pay_ready_i),
    .win_valid_o   (win_valid),
    .win_o         (win_cmd),
    .win_ready_i   (win_ready_i),
    .order_valid_o (order_valid),
    .order_o       (order),
    .order_ready_i (order_ready_i),
    .credit_valid_i(credit_valid_i),
    .credit_lane_i (LaneIdWidth'(credit_lane_i)),
    .queue_level_i (queue_level_i),
    .idle_o        (idle)
  );

  logic cand_fire;
  logic order_fire;

  assign cand_fire  = cand_valid_i && cand_ready;
  assign order_fire = order_valid && order_ready_i;

  logic abort_seen_q;
  logic [CountWidth-1:0] popped_q;
  logic [CountWidth-1:0] held_q[Lanes];
  logic [CountWidth-1:0] lane_taken_q;
  logic [CountWidth-1:0] integ_taken_q;
  logic [CountWidth-1:0] pay_taken_q;
  logic [CountWidth-1:0] win_taken_q;
  logic [CountWidth-1:0] win_owed_q;
  logic join_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      abort_seen_q <= 1'b0;
      popped_q <= '0;
      lane_taken_q <= '0;
      integ_taken_q <= '0;
      pay_taken_q <= '0;
      win_taken_q <= '0;
      win_owed_q <= '0;
      join_q <= 1'b0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        held_q[lane] <= '0;
      end
    end else begin
      if (cand_fire) begin
        taken_q <= taken_q + 1'b1;
      end
      abort_seen_q <= abort_seen_q || abort_i;
      if (order_fire) begin
        popped_q <= popped_q + 1'b1;
      end
      lane_taken_q <= lane_taken_q + CountWidth'(|(lane_valid & lane_ready_i));
      integ_taken_q <= integ_taken_q + CountWidth'(|(integ_valid & integ_ready_i));
      pay_taken_q <= pay_taken_q + CountWidth'(|(pay_valid & pay_ready_i));
      win_taken_q <= win_taken_q + CountWidth'(|(win_valid & win_ready_i));
      // a block launched in the A phase with windows owes one window command
      win_owed_q <= win_owed_q + CountWidth'(u_dispatch.launch && join_q &&
                                             u_dispatch.hold_q.window_count != '0);
      if (job_start) begin
        join_q <= join_i;
      end
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        held_q[lane] <= held_q[lane] + CountWidth'(lane_valid[lane] && lane_ready_i[lane]) -
            CountWidth'(credit_valid_i && credit_lane_i == lane[0]);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      assume (!abort_seen_q || abort_i);
      assume (!job_start || (!abort_i && !cand_valid_i));
      assume (JoinJobs || !join_i);
      // the reorder unit returns a credit only for a block its lane has taken
      assume (!credit_valid_i || (held_q[credit_lane_i] != '0 && !abort_i));
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && started_q) begin
      // every candidate leaves as one dispatch-order entry, in order and numbered
      assert (!order_fire || order.index == BlockIndexWidth'(popped_q));
      assert (!order_fire || order.seq[CountWidth-1:0] == popped_q);
      assert (CountWidth'(taken_q - popped_q) <=
              CountWidth'(InFlight + 1 + (join_q ? JoinQueueDepth : 0)));
      assert (CountWidth'(taken_q - popped_q) ==
              CountWidth'(u_dispatch.queue_level) + CountWidth'(u_dispatch.hold_valid_q) +
              CountWidth'(u_dispatch.order_level));
      assert (!(idle && !order_valid) || taken_q == popped_q);

      // one offer at a time on one lane, carrying its own sequence number
      assert ((lane_valid & (lane_valid - 1'b1)) == '0);
      assert ((integ_valid & (integ_valid - 1'b1)) == '0);
      assert ((pay_valid & (pay_valid - 1'b1)) == '0);
      assert ((win_valid & (win_valid - 1'b1)) == '0);
      assert (!(|lane_valid && |integ_valid) || lane_valid == integ_valid);
      assert (!(|lane_valid && |pay_valid) || lane_valid == pay_valid);
      assert (!(|lane_valid && |win_valid) || lane_valid == win_valid);
      assert (!(|pay_valid && |win_valid) || pay_valid == win_valid);
      assert (!(|lane_valid) ||
              lane_block[0].seq[CountWidth-1:0] == lane_block[0].index[CountWidth-1:0]);

      // the three ports take every block once, and the window port every block launched with
      // windows in the A phase, and no block outside it
      assert (abort_seen_q || !idle ||
              (lane_taken_q == integ_taken_q && lane_taken_q == pay_taken_q));
      assert (abort_seen_q || !idle || win_taken_q == win_owed_q);
      assert (join_q || win_valid == '0);

      // Cfg.lane_blocks credits per lane
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        assert (held_q[lane] <= CountWidth'(Cfg.lane_blocks));
      end

      // Helper invariants over the dispatcher's credit state, proved with the rest, without
      // which the proof at four credits per lane does not finish in 600 s: a lane's credits,
      // its block on offer, the blocks it holds and a credit on its way back add up to
      // Cfg.lane_blocks until an abort drops an offer, and the ring of payload lengths holds
      // one entry per credit taken.
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        assert (SumWidth'(u_dispatch.credit_q[lane]) + SumWidth'(held_q[lane]) +
                SumWidth'(u_dispatch.pending_q.lane && u_dispatch.offer_lane_q == lane[0]) +
                SumWidth'(u_dispatch.returned_valid_q && u_dispatch.returned_lane_q == lane[0])
                == SumWidth'(Cfg.lane_blocks) || abort_seen_q);
        assert (32'(u_dispatch.credit_q[lane]) <= Cfg.lane_blocks);
        assert (LengthIndexWidth'(u_dispatch.length_write_q[lane] - u_dispatch.length_read_q[lane])
                == LengthIndexWidth'(Cfg.lane_blocks - 32'(u_dispatch.credit_q[lane])));
      end

      // helpers for the window port: the phase taken at the start, and one command owed while
      // the window port is pending
      assert (u_dispatch.join_q == join_q);
      assert (abort_seen_q || win_owed_q - win_taken_q == CountWidth'(u_dispatch.pending_q.win));
    end
  end

endmodule
