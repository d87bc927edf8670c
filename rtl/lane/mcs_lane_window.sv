module mcs_lane_window
  import mcs_pkg::*;
  import mcs_lane_pkg::*;
#(
  parameter int unsigned FifoLines = 128
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              flush_i,
  input  logic                              value_int_i,
  input  logic                              beat_valid_i,
  input  lane_beat_t                        beat_i,
  output logic                              line_free_o,
  input  logic                              pop_i,
  input  logic                              drop_i,
  output logic       [            1:0]      valid_o,
  output logic       [            1:0]      last_o,
  output logic       [            1:0]      read_error_o,
  output logic       [            1:0]      filler_o,
  output logic       [WindowBytes-1:0][7:0] data_o,
  output position_t  [WindowBytes-1:0]      position_o,
  output logic                              empty_o,
  output logic                              last_held_o
);

  localparam int unsigned LevelWidth = $clog2(FifoLines + 1);
  localparam int unsigned LastCountWidth = 3;

  typedef struct packed {
    logic [LineBytes-1:0][7:0] data;
    logic last;
    logic read_error;
    logic filler;
  } raw_line_t;

  raw_line_t push_line;
  logic input_push;
  logic input_ready;
  logic input_valid;
  raw_line_t input_line;
  logic input_pop;
  logic [LevelWidth-1:0] input_level;

  logic pending_open;
  logic pending_valid_q;
  raw_line_t pending_q;
  logic predecode_valid;
  logic [SpanBytes-1:0][7:0] span;
  line_t predecoded;
  logic line_ready;
  logic line_valid;
  line_t line_head;
  logic line_take;
  logic [1:0] line_level;

  logic expect_first_q;
  logic [LastCountWidth-1:0] lasts_q;

  line_t [1:0] window_q;
  logic [1:0] window_valid_q;
  line_t [1:0] shifted;
  logic [1:0] shifted_valid;

  // input fifo
  assign push_line = '{
      data: beat_i.data,
      last: beat_i.last,
      read_error: beat_i.read_error,
      filler: beat_i.filler
    };
  assign input_push = beat_valid_i && !flush_i;

  mcs_fifo #(
    .data_t(raw_line_t),
    .Depth (FifoLines)
  ) u_input_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(input_push),
    .push_data_i (push_line),
    .push_ready_o(input_ready),
    .pop_valid_o (input_valid),
    .pop_data_o  (input_line),
    .pop_ready_i (input_pop),
    .level_o     (input_level)
  );

  // a line is predecoded once the first bytes of its successor are known
  assign predecode_valid = pending_valid_q && (pending_q.last || input_valid);
  assign span = {
    pending_q.last ? (LookaheadBytes * 8)'(0) : input_line.data[LookaheadBytes-1:0], pending_q.data
  };
  // the pending line loads on its own enable, to keep its fanout off the fifo pop
  assign pending_open = !pending_valid_q || (predecode_valid && line_ready);
  assign input_pop = input_valid && pending_open;
  assign line_free_o = input_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
    end else if (flush_i) begin
      pending_valid_q <= 1'b0;
    end else if (input_pop) begin
      pending_valid_q <= 1'b1;
    end else if (predecode_valid && line_ready) begin
      pending_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pending_open) begin
      pending_q <= input_line;
    end
  end

  mcs_lane_predecode u_predecode (
    .value_int_i(value_int_i),
    .span_i     (span),
    .position_o (predecoded.position)
  );

  assign predecoded.data = pending_q.data;
  assign predecoded.last = pending_q.last;
  assign predecoded.read_error = pending_q.read_error;
  assign predecoded.filler = pending_q.filler;

  mcs_fifo #(
    .data_t(line_t),
    .Depth (2)
  ) u_line_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(predecode_valid),
    .push_data_i (predecoded),
    .push_ready_o(line_ready),
    .pop_valid_o (line_valid),
    .pop_data_o  (line_head),
    .pop_ready_i (line_take),
    .level_o     (line_level)
  );

  // two-line window, refilled from the line fifo behind a pop
  always_comb begin
    shifted = window_q;
    shifted_valid = window_valid_q;
    if (pop_i) begin
      shifted[0] = window_q[1];
      shifted_valid = {1'b0, window_valid_q[1]};
    end
  end

  assign line_take = line_valid && !shifted_valid[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= '0;
    end else if (flush_i) begin
      window_valid_q <= '0;
    end else if (line_take) begin
      window_valid_q <= shifted_valid[0] ? 2'b11 : 2'b01;
    end else begin
      window_valid_q <= shifted_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    window_q <= shifted;
    if (line_take) begin
      if (shifted_valid[0]) begin
        window_q[1] <= line_head;
      end else begin
        window_q[0] <= line_head;
      end
    end
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    assign last_o[slot] = window_q[slot].last;
    assign read_error_o[slot] = window_q[slot].read_error;
    assign filler_o[slot] = window_q[slot].filler;
    assign data_o[slot*LineBytes+:LineBytes] = window_q[slot].data;
    assign position_o[slot*LineBytes+:LineBytes] = window_q[slot].position;
  end

  assign valid_o = window_valid_q;

  // last lines held anywhere from the input fifo to the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lasts_q <= '0;
    end else if (flush_i) begin
      lasts_q <= '0;
    end else begin
      lasts_q <= lasts_q + LastCountWidth'(input_push && beat_i.last)
                 - LastCountWidth'(drop_i && window_q[0].last);
    end
  end

  // a pending line that is not last cannot move until its successor arrives
  assign empty_o = (input_level == '0) && (line_level == '0);
  assign last_held_o = (lasts_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_first_q <= 1'b1;
    end else if (flush_i) begin
      expect_first_q <= 1'b1;
    end else if (beat_valid_i) begin
      expect_first_q <= beat_i.last;
    end
  end

  // beat framing, credit overrun and pop of an empty window
  first_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    input_push |-> beat_i.first == expect_first_q);

  full_unless_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    input_push |-> (beat_i.bytes != '0) && (beat_i.last || beat_i.bytes == 6'(LineBytes)));

  input_not_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) input_push |-> input_ready);

  // only the discard drops a block's last line, so the count leaves the parse loop out
  last_dropped_by_discard :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i && window_q[0].last |-> drop_i);

  pop_needs_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> window_valid_q[0]);

  line_level_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_level <= 2'd2);

  level_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) input_level <= LevelWidth'(FifoLines));

  lasts_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lasts_q != '1);

endmodule
