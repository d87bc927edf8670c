module mcs_wr_ring
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg,
  localparam int unsigned RecordShift = $clog2(ResultRecordBytes)
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  logic                                     job_start_i,
  input  logic                                     abort_i,
  input  logic           [AddrWidth-1:RecordShift] result_line_i,
  input  logic           [  BigRingIndexWidth-1:0] result_size_i,
  input  logic           [    BigRingPtrWidth-1:0] result_head_i,
  input  logic                                     res_valid_i,
  input  result_record_t                           res_i,
  output logic                                     res_ready_o,
  input  logic                                     res_commit_i,
  input  logic                                     res_rewind_i,
  output logic                                     write_valid_o,
  output logic           [AddrWidth-1:RecordShift] write_line_o,
  output result_record_t                           write_data_o,
  output logic                                     write_inside_o,
  input  logic                                     write_pop_i,
  input  logic                                     ack_i,
  output logic           [    BigRingPtrWidth-1:0] result_tail_o,
  output logic           [                   31:0] records_written_o,
  output logic           [                   31:0] records_dropped_o,
  output logic                                     idle_o
);

  localparam int unsigned SpaceWidth = BigRingIndexWidth + 2;
  localparam int unsigned CountWidth = $clog2(Cfg.write_outstanding) + 2;

  typedef logic [BigRingPtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    logic [AddrWidth-1:RecordShift] line;
    result_record_t data;
    logic in_ring;
  } write_t;

  typedef struct packed {
    logic   valid;
    count_t seq;
    ptr_t   tail;
  } pending_t;

  ptr_t spec_tail_q;
  ptr_t commit_tail_q;
  ptr_t visible_tail_q;
  logic [31:0] spec_count_q;
  logic [31:0] written_q;
  logic [31:0] dropped_q;

  logic signed [SpaceWidth-1:0] space;
  logic space_one_q;
  logic space_two_q;
  logic pushed_q;
  logic rewound_q;
  logic space_ok;

  logic queue_ready;
  logic [1:0] queue_level;
  logic accept;
  logic push;
  logic drop;
  write_t push_write;
  write_t head_write;
  ptr_t tail_next;

  count_t issue_seq_q;
  count_t ack_seq_q;
  pending_t older_q;
  pending_t latest_q;
  pending_t older_d;
  pending_t latest_d;
  ptr_t visible_d;

  // free space, one cycle late, so the last accepted record is subtracted again
  always_comb begin
    if (spec_tail_q[BigRingPtrWidth-1] == result_head_i[BigRingPtrWidth-1]) begin
      space = SpaceWidth'(result_size_i) - SpaceWidth'(spec_tail_q[BigRingIndexWidth-1:0])
          + SpaceWidth'(result_head_i[BigRingIndexWidth-1:0]);
    end else begin
      space = SpaceWidth'(result_head_i[BigRingIndexWidth-1:0])
          - SpaceWidth'(spec_tail_q[BigRingIndexWidth-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_one_q <= 1'b0;
      space_two_q <= 1'b0;
      pushed_q <= 1'b0;
      rewound_q <= 1'b0;
    end else begin
      space_one_q <= space >= SpaceWidth'(1);
      space_two_q <= space >= SpaceWidth'(2);
      pushed_q <= push;
      rewound_q <= res_rewind_i;
    end
  end

  assign space_ok = space_two_q || (space_one_q && !pushed_q);

  // the cycle after a rewind the space estimate is stale, so wait rather than drop
  assign res_ready_o = !rewound_q && (space_ok ? queue_ready : abort_i);
  assign accept = res_valid_i && res_ready_o;
  assign push = accept && space_ok;
  assign drop = accept && !space_ok;

  assign push_write = '{
      line: result_line_i + (AddrWidth - RecordShift)'(spec_tail_q[BigRingIndexWidth-1:0]),
      data: res_i,
      in_ring: spec_tail_q[BigRingIndexWidth-1:0] < result_size_i
    };

  mcs_fifo #(
    .data_t(write_t),
    .Depth (2)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(push),
    .push_data_i (push_write),
    .push_ready_o(queue_ready),
    .pop_valid_o (write_valid_o),
    .pop_data_o  (head_write),
    .pop_ready_i (write_pop_i),
    .level_o     (queue_level)
  );

  assign write_line_o   = head_write.line;
  assign write_data_o   = head_write.data;
  assign write_inside_o = head_write.in_ring;

  // ring pointers
  always_comb begin
    if ((spec_tail_q[BigRingIndexWidth-1:0] + 1'b1) >= result_size_i) begin
      tail_next = {~spec_tail_q[BigRingPtrWidth-1], BigRingIndexWidth'(0)};
    end else begin
      tail_next = spec_tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_tail_q <= '0;
      commit_tail_q <= '0;
      spec_count_q <= '0;
      written_q <= '0;
      dropped_q <= '0;
    end else begin
      if (push) begin
        spec_tail_q  <= tail_next;
        spec_count_q <= spec_count_q + 1'b1;
      end else if (res_rewind_i) begin
        spec_tail_q  <= commit_tail_q;
        spec_count_q <= '0;
      end else if (res_commit_i) begin
        commit_tail_q <= spec_tail_q;
        spec_count_q  <= '0;
      end

      if (job_start_i) begin
        written_q <= '0;
        dropped_q <= '0;
      end else begin
        if (res_commit_i && !push) begin
          written_q <= written_q + spec_count_q;
        end
        if (drop) begin
          dropped_q <= dropped_q + 1'b1;
        end
      end
    end
  end

  // visible tail follows each commit once every earlier record has its response
  always_comb begin
    older_d   = older_q;
    latest_d  = latest_q;
    visible_d = visible_tail_q;

    if (older_q.valid && (older_q.seq == ack_seq_q)) begin
      visible_d = older_q.tail;
      older_d.valid = 1'b0;
    end else if (!older_q.valid && latest_q.valid && (latest_q.seq == ack_seq_q)) begin
      visible_d = latest_q.tail;
      latest_d.valid = 1'b0;
    end

    // with both entries in use the newest commit replaces the younger one
    if (res_commit_i) begin
      if (latest_d.valid && (latest_d.seq == issue_seq_q)) begin
        latest_d.tail = spec_tail_q;
      end else begin
        if (latest_d.valid && !older_d.valid) begin
          older_d = latest_d;
        end
        latest_d = '{valid: 1'b1, seq: issue_seq_q, tail: spec_tail_q};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_seq_q <= '0;
      ack_seq_q <= '0;
      older_q <= '0;
      latest_q <= '0;
      visible_tail_q <= '0;
    end else begin
      if (push) begin
        issue_seq_q <= issue_seq_q + 1'b1;
      end
      if (ack_i) begin
        ack_seq_q <= ack_seq_q + 1'b1;
      end
      older_q <= older_d;
      latest_q <= latest_d;
      visible_tail_q <= visible_d;
    end
  end

  assign result_tail_o = visible_tail_q;
  assign records_written_o = written_q;
  assign records_dropped_o = dropped_q;
  assign idle_o = (queue_level == '0) && !older_q.valid && !latest_q.valid
      && (visible_tail_q == commit_tail_q);

  // checks
  commit_apart_from_records :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> !res_commit_i && !res_rewind_i);

  commit_apart_from_rewind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(res_commit_i && res_rewind_i));

  drop_only_under_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop |-> abort_i);

  acks_follow_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |-> ack_seq_q != issue_seq_q);

  pending_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    older_q.valid && latest_q.valid |-> older_q.seq != latest_q.seq);

  res_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_valid_i && !res_ready_o |=> res_valid_i);

endmodule
