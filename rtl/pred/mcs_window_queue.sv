module mcs_window_queue
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
#(
  parameter int unsigned Lines      = 16,
  parameter int unsigned BlockDepth = 8
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  logic                                     flush_i,
  input  logic                                     block_valid_i,
  input  logic                                     block_odd_i,
  input  logic          [JoinWindowIndexWidth-1:0] block_count_i,
  input  logic          [           TimeWidth-1:0] block_base_i,
  output logic                                     block_ready_o,
  input  logic                                     beat_valid_i,
  input  drain_beat_t                              beat_i,
  output logic                                     line_free_o,
  output logic                                     win_valid_o,
  output window_token_t                            win_o,
  input  logic                                     win_ready_i,
  input  logic                                     win_drop_i,
  output logic                                     skip_valid_o,
  output payload_skip_t                            skip_o,
  output logic          [     PayloadPosWidth-1:0] wait_pos_o
);

  localparam int unsigned LineLevelWidth = $clog2(Lines + 1);
  localparam int unsigned BlockLevelWidth = $clog2(BlockDepth + 1);
  localparam int unsigned WindowBits = $bits(window_t);

  typedef logic [DataWidth-1:0] line_t;
  typedef logic [JoinWindowIndexWidth-1:0] window_count_t;

  typedef struct packed {
    logic read_error;
    logic filler;
    logic first;
    logic last;
  } frame_t;

  typedef struct packed {
    logic odd;
    window_count_t count;
    logic [TimeWidth-1:0] base;
  } range_t;

  // lines and their framing, apart so that the lines stay at 4,096 bits in flops
  logic beat_push;
  logic line_push_ready;
  logic frame_push_ready;
  logic line_valid;
  logic frame_valid;
  line_t line;
  frame_t frame;
  logic line_pop;
  logic [LineLevelWidth-1:0] line_level;
  logic [LineLevelWidth-1:0] frame_level;

  // window ranges of the blocks, in dispatch order
  logic range_valid;
  range_t range_head;
  logic range_pop;
  logic [BlockLevelWidth-1:0] range_level;

  // extraction
  logic active_q;
  logic half_q;
  logic line_first_q;
  window_count_t left_q;
  logic [TimeWidth-1:0] prev_end_q;
  logic [TimeWidth-1:0] base_q;
  logic activate;
  logic none_emit;
  logic window_emit;
  logic window_last;
  window_t window;
  logic order_bad;
  logic length_bad;
  logic window_bad;
  window_t kept;
  logic token_free;

  // rest of a block dropped after its last window used, and the read's position
  logic drop_start;
  logic drop_q;
  logic drop_pop;
  logic drop_done;
  logic [PayloadPosWidth-1:0] pos_q;
  logic [PayloadPosWidth-1:0] next_pos_q;
  logic skip_valid_q;

  logic token_valid_q;
  window_token_t token_q;

  // the slice takes only its own lane's window beats
  logic unused_beat;

  assign beat_push   = beat_valid_i && !flush_i;
  assign unused_beat = ^beat_i.lane;

  mcs_fifo #(
    .data_t(line_t),
    .Depth (Lines)
  ) u_lines (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(beat_push),
    .push_data_i (beat_i.data),
    .push_ready_o(line_push_ready),
    .pop_valid_o (line_valid),
    .pop_data_o  (line),
    .pop_ready_i (line_pop),
    .level_o     (line_level)
  );

  mcs_fifo #(
    .data_t(frame_t),
    .Depth (Lines)
  ) u_frames (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .flush_i(flush_i),
    .push_valid_i(beat_push),
    .push_data_i(
    '{
      read_error: beat_i.read_error,
      filler: beat_i.filler,
      first: beat_i.first,
      last: beat_i.last
    }
    ),
    .push_ready_o(frame_push_ready),
    .pop_valid_o(frame_valid),
    .pop_data_o(frame),
    .pop_ready_i(line_pop),
    .level_o(frame_level)
  );

  mcs_fifo #(
    .data_t(range_t),
    .Depth (BlockDepth)
  ) u_ranges (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(block_valid_i),
    .push_data_i ('{odd: block_odd_i, count: block_count_i, base: block_base_i}),
    .push_ready_o(block_ready_o),
    .pop_valid_o (range_valid),
    .pop_data_o  (range_head),
    .pop_ready_i (range_pop),
    .level_o     (range_level)
  );

  // block start, and the single token of a block without windows
  assign token_free = !token_valid_q || win_ready_i;
  assign activate = !active_q && range_valid && (range_head.count != '0);
  assign none_emit = !active_q && range_valid && (range_head.count == '0) && token_free;
  assign range_pop = activate || none_emit;

  // Window checks, with a bad window replaced by an empty one at the last end so that the
  // windows handed on never go back in time. A filler stands in for the windows of a block that
  // timed out, which end with the watchdog's status, so it is emptied but not flagged.
  assign window = window_t'(line[half_q*WindowBits+:WindowBits]);
  assign order_bad = window.start_time < prev_end_q;
  assign length_bad = window.end_time <= window.start_time;
  assign window_bad = !frame.filler && (frame.read_error || order_bad || length_bad);
  assign kept = (window_bad || frame.filler) ?
    '{end_time: prev_end_q, start_time: prev_end_q}
    : window;

  assign window_emit = active_q && !drop_q && line_valid && token_free;
  assign window_last = (left_q == window_count_t'(1));
  assign line_pop = (window_emit && (half_q || window_last)) || drop_pop;
  assign line_free_o = line_pop;

  // The splitter pops a block's last window used with a drop, and the block's remaining lines
  // then leave one per cycle up to the last line of its read. A window taken into the token
  // register in the same cycle is dropped with them.
  assign drop_start = win_ready_i && win_drop_i && token_valid_q && !token_q.last && !flush_i;
  assign drop_pop = drop_q && line_valid && !flush_i;
  assign drop_done = drop_pop && frame.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      half_q <= 1'b0;
      left_q <= '0;
      line_first_q <= 1'b0;
    end else if (flush_i) begin
      active_q <= 1'b0;
      half_q <= 1'b0;
      left_q <= '0;
      line_first_q <= 1'b0;
    end else if (activate) begin
      active_q <= 1'b1;
      half_q <= range_head.odd;
      left_q <= range_head.count;
      line_first_q <= 1'b1;
    end else if (drop_done) begin
      active_q <= 1'b0;
    end else if (window_emit) begin
      active_q <= !window_last;
      half_q <= !half_q;
      left_q <= left_q - 1'b1;
      line_first_q <= line_first_q && !line_pop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
      pos_q <= '0;
      next_pos_q <= '0;
      skip_valid_q <= 1'b0;
    end else if (flush_i) begin
      drop_q <= 1'b0;
      pos_q <= '0;
      next_pos_q <= '0;
      skip_valid_q <= 1'b0;
    end else begin
      if (drop_done) begin
        drop_q <= 1'b0;
      end else if (drop_start && !(window_emit && window_last)) begin
        drop_q <= 1'b1;
      end
      if (activate) begin
        pos_q <= next_pos_q;
        next_pos_q <= next_pos_q + 1'b1;
      end
      skip_valid_q <= drop_start;
    end
  end

  // the read of the dropped windows stops, as a payload skip does
  assign skip_valid_o = skip_valid_q && !flush_i;
  assign skip_o = '{pos: pos_q};

  // block of the window the splitter waits for
  assign wait_pos_o = (active_q && !drop_q) ? pos_q : next_pos_q;

  always_ff @(posedge clk_i) begin
    if (activate) begin
      prev_end_q <= '0;
      base_q <= range_head.base;
    end else if (window_emit) begin
      prev_end_q <= kept.end_time;
    end
  end

  // token register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= 1'b0;
    end else if (flush_i) begin
      token_valid_q <= 1'b0;
    end else if (token_free) begin
      token_valid_q <= (window_emit && !drop_start) || none_emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_free) begin
      if (window_emit) begin
        token_q <= '{
          window: kept,
          bad: window_bad,
          last: window_last,
          none: 1'b0,
          after_base: window.start_time >= base_q
        };
      end else begin
        token_q <= '{window: '0, bad: 1'b0, last: 1'b1, none: 1'b1, after_base: 1'b1};
      end
    end
  end

  assign win_valid_o = token_valid_q && !flush_i;
  assign win_o = token_q;

  // the read dma reserves a line for every beat, so a beat always finds room
  beat_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_push |-> line_push_ready);

  beat_is_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_push |-> beat_i.window);

  fifos_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_valid == frame_valid && line_level == frame_level && line_push_ready == frame_push_ready);

  range_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_valid_i |-> block_ready_o);

  token_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    win_valid_o && !win_ready_i |=> win_valid_o && $stable(
    win_o
  ));

  // each block's window read is framed by first and last
  first_line_framed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_emit |-> frame.first == line_first_q);

  last_line_framed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_pop && !drop_q |-> frame.last == window_last);

  // a drop comes only with a window of the block in extraction, and holds back its tokens
  drop_inside_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_start |-> active_q && !drop_q);

  no_token_while_dropping :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_q |-> !window_emit && !activate);

  drop_skips_own_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    drop_start |=> skip_valid_o && skip_o.pos == $past(
    pos_q
  ));

  kept_windows_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_emit |-> kept.start_time >= prev_end_q && kept.end_time >= kept.start_time);

  block_levels_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) range_level <= BlockLevelWidth'(BlockDepth));

endmodule
