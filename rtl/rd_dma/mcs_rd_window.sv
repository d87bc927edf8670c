module mcs_rd_window
  import mcs_pkg::*;
#(
  // window commands queued behind the one being split, one for each block a lane holds
  parameter int unsigned QueueDepth = 3,
  // lines of the lane's window queue, the longest window burst
  parameter int unsigned BurstLines = 16
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              flush_i,
  input  logic        [      AddrWidth-1:0] join_base_i,
  input  logic        [        AddrWidth:0] join_end_i,
  input  logic                              win_valid_i,
  input  window_cmd_t                       win_i,
  output logic                              win_ready_o,
  output logic                              burst_valid_o,
  output logic        [      AddrWidth-1:0] burst_addr_o,
  output logic        [BurstBeatsWidth-1:0] burst_beats_o,
  output logic                              burst_first_o,
  output logic                              burst_last_o,
  output logic                              burst_outside_o,
  output logic        [PayloadPosWidth-1:0] burst_pos_o,
  input  logic                              burst_grant_i,
  output logic                              idle_o
);

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned WindowShift = $clog2(JoinWindowBytes);
  localparam int unsigned LineShift = $clog2(BurstLines);
  localparam int unsigned SpanShift = BeatShift + LineShift;
  localparam int unsigned AddrSplit = 32;
  localparam int unsigned WindowBeatsWidth = JoinWindowIndexWidth;

  typedef logic [WindowBeatsWidth-1:0] window_beats_t;
  typedef logic [BurstBeatsWidth-1:0] burst_beats_t;

  typedef struct packed {
    window_cmd_t cmd;
    logic in_area;
  } entry_t;

  function automatic burst_beats_t clip_beats(input window_beats_t left, input burst_beats_t room);
    return (left < window_beats_t'(room)) ? burst_beats_t'(left) : room;
  endfunction

  logic [AddrWidth:0] win_end;
  entry_t win_entry;

  logic head_valid;
  entry_t head;
  logic head_pop;
  logic [$clog2(QueueDepth+1)-1:0] queue_level;
  window_beats_t head_beats;
  burst_beats_t head_room;

  logic split_valid_q;
  logic [AddrWidth-1:0] split_addr_q;
  window_beats_t split_left_q;
  burst_beats_t split_beats_q;
  logic split_first_q;
  logic split_in_area_q;
  logic [PayloadPosWidth-1:0] split_pos_q;
  logic [PayloadPosWidth-1:0] next_pos_q;
  logic split_last;
  window_beats_t left_after;

  // join area check on entry, by whole windows
  assign win_end = {1'b0, win_i.addr} + ((AddrWidth + 1)'(win_i.count) << WindowShift);
  assign win_entry = '{
      cmd: win_i,
      in_area: (win_i.addr >= join_base_i) && (win_end <= join_end_i)
    };

  mcs_fifo #(
    .data_t(entry_t),
    .Depth (QueueDepth)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(win_valid_i),
    .push_data_i (win_entry),
    .push_ready_o(win_ready_o),
    .pop_valid_o (head_valid),
    .pop_data_o  (head),
    .pop_ready_i (head_pop),
    .level_o     (queue_level)
  );

  // whole beats from the aligned beat of the first window, which may be the second of its beat
  assign head_beats = window_beats_t'(head.cmd.count[WindowBeatsWidth-1:1])
      + window_beats_t'(head.cmd.count[0] || head.cmd.addr[WindowShift]);
  assign head_room = burst_beats_t'(BurstLines)
      - burst_beats_t'(head.cmd.addr[SpanShift-1:BeatShift]);

  assign head_pop = head_valid && !split_valid_q && !flush_i;

  // burst walk, every burst inside one aligned span of the queue's size
  assign split_last = (split_left_q == window_beats_t'(split_beats_q));
  assign left_after = split_left_q - window_beats_t'(split_beats_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
    end else if (flush_i) begin
      split_valid_q <= 1'b0;
    end else if (head_pop) begin
      split_valid_q <= 1'b1;
    end else if (burst_grant_i && split_last) begin
      split_valid_q <= 1'b0;
    end
  end

  // numbered as the lane's payloads, one window command per payload
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_pos_q <= '0;
      next_pos_q  <= '0;
    end else if (flush_i) begin
      split_pos_q <= '0;
      next_pos_q  <= '0;
    end else if (head_pop) begin
      split_pos_q <= next_pos_q;
      next_pos_q  <= next_pos_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop) begin
      split_addr_q <= {head.cmd.addr[AddrWidth-1:BeatShift], BeatShift'(0)};
      split_left_q <= head_beats;
      split_beats_q <= clip_beats(head_beats, head_room);
      split_first_q <= 1'b1;
      split_in_area_q <= head.in_area;
    end else if (burst_grant_i) begin
      // the carry into the upper half is the and of the lower half, as in the payload split
      split_addr_q[AddrWidth-1:AddrSplit] <= split_addr_q[AddrWidth-1:AddrSplit]
          + (AddrWidth - AddrSplit)'(&split_addr_q[AddrSplit-1:SpanShift]);
      split_addr_q[AddrSplit-1:0] <= {split_addr_q[AddrSplit-1:SpanShift] + 1'b1, SpanShift'(0)};
      split_left_q <= left_after;
      split_beats_q <= clip_beats(left_after, burst_beats_t'(BurstLines));
      split_first_q <= 1'b0;
    end
  end

  assign burst_valid_o = split_valid_q;
  assign burst_addr_o = split_addr_q;
  assign burst_beats_o = split_beats_q;
  assign burst_first_o = split_first_q;
  assign burst_last_o = split_last;
  assign burst_outside_o = !split_in_area_q;
  assign burst_pos_o = split_pos_q;
  assign idle_o = !split_valid_q && (queue_level == '0);

  // checks
  grant_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_grant_i |-> burst_valid_o);

  windows_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_valid_i |-> win_i.count != '0);

  windows_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    win_valid_i |-> win_i.addr[WindowShift-1:0] == '0);

  burst_within_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    split_valid_q |-> split_beats_q != '0
        && (burst_beats_t'(split_addr_q[SpanShift-1:BeatShift]) + split_beats_q)
           <= burst_beats_t'(BurstLines));

  // the last beat read holds a window of the area, so reads end at most 16 bytes past it
  burst_in_area :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    split_valid_q && split_in_area_q |-> split_addr_q >= {join_base_i[AddrWidth-1:BeatShift],
        BeatShift'(0)} && ({1'b0, split_addr_q} + ((AddrWidth + 1)'(split_beats_q - 1'b1)
        << BeatShift)) < join_end_i);

`ifndef SYNTHESIS
  initial
    assert (BurstLines == (1 << LineShift) && BurstLines * BeatBytes <= BurstBytes)
    else $fatal(1, "window bursts must be a power of two of beats within 1 KiB");
`endif

endmodule
