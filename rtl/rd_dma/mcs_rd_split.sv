module mcs_rd_split
  import mcs_pkg::*;
#(
  // payload commands queued behind the one being split: one for each block a lane holds
  // besides that one, so the payload port never holds the dispatcher's offer back
  parameter int unsigned QueueDepth = 3
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               flush_i,
  input  logic         [      AddrWidth-1:0] window_base_i,
  input  logic         [        AddrWidth:0] window_end_i,
  input  logic                               pay_valid_i,
  input  payload_cmd_t                       pay_i,
  output logic                               pay_ready_o,
  output logic                               burst_valid_o,
  output logic         [      AddrWidth-1:0] burst_addr_o,
  output logic         [BurstBeatsWidth-1:0] burst_beats_o,
  output logic                               burst_first_o,
  output logic                               burst_last_o,
  output logic         [PayloadPosWidth-1:0] burst_pos_o,
  input  logic                               burst_grant_i,
  output logic                               idle_o
);

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BurstShift = $clog2(BurstBytes);
  localparam int unsigned AddrSplit = 32;
  localparam int unsigned BurstBeats = BurstBytes / BeatBytes;
  localparam int unsigned PayloadBeatsWidth = PayloadLengthWidth - BeatShift + 1;

  typedef logic [PayloadBeatsWidth-1:0] payload_beats_t;
  typedef logic [BurstBeatsWidth-1:0] burst_beats_t;

  function automatic burst_beats_t clip_beats(input payload_beats_t left, input burst_beats_t room);
    return (left < payload_beats_t'(room)) ? burst_beats_t'(left) : room;
  endfunction

  logic head_valid;
  payload_cmd_t head;
  logic head_pop;
  logic [$clog2(QueueDepth+1)-1:0] queue_level;

  logic split_valid_q;
  logic [AddrWidth-1:0] split_addr_q;
  payload_beats_t split_left_q;
  burst_beats_t split_beats_q;
  logic split_first_q;
  logic [PayloadPosWidth-1:0] split_pos_q;
  logic [PayloadPosWidth-1:0] next_pos_q;
  logic split_last;
  logic [AddrWidth:0] split_end;

  payload_beats_t head_beats;
  burst_beats_t head_room;
  payload_beats_t left_after;

  // queued payload commands
  mcs_fifo #(
    .data_t(payload_cmd_t),
    .Depth (QueueDepth)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(pay_valid_i),
    .push_data_i (pay_i),
    .push_ready_o(pay_ready_o),
    .pop_valid_o (head_valid),
    .pop_data_o  (head),
    .pop_ready_i (head_pop),
    .level_o     (queue_level)
  );

  assign head_beats = payload_beats_t'(head.length[PayloadLengthWidth-1:BeatShift])
      + payload_beats_t'(head.length[BeatShift-1:0] != '0);
  assign split_end = {1'b0, split_addr_q} + ((AddrWidth + 1)'(split_left_q) << BeatShift);
  assign head_room = burst_beats_t'(BurstBeats) - burst_beats_t'(head.addr[BurstShift-1:BeatShift]);

  assign head_pop = head_valid && !split_valid_q && !flush_i;

  // burst walk
  assign split_last = (split_left_q == payload_beats_t'(split_beats_q));
  assign left_after = split_left_q - payload_beats_t'(split_beats_q);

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

  // payload numbers modulo 2 ** PayloadPosWidth (16) from the flush at job start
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
      split_addr_q  <= head.addr;
      split_left_q  <= head_beats;
      split_beats_q <= clip_beats(head_beats, head_room);
      split_first_q <= 1'b1;
    end else if (burst_grant_i) begin
      // every burst after the first starts on a 1 KiB boundary; the carry into the upper
      // half is the and of the lower half, so no carry chain spans the whole address
      split_addr_q[AddrWidth-1:AddrSplit] <= split_addr_q[AddrWidth-1:AddrSplit]
          + (AddrWidth - AddrSplit)'(&split_addr_q[AddrSplit-1:BurstShift]);
      split_addr_q[AddrSplit-1:0] <= {split_addr_q[AddrSplit-1:BurstShift] + 1'b1, BurstShift'(0)};
      split_left_q <= left_after;
      split_beats_q <= clip_beats(left_after, burst_beats_t'(BurstBeats));
      split_first_q <= 1'b0;
    end
  end

  assign burst_valid_o = split_valid_q;
  assign burst_addr_o = split_addr_q;
  assign burst_beats_o = split_beats_q;
  assign burst_first_o = split_first_q;
  assign burst_last_o = split_last;
  assign burst_pos_o = split_pos_q;
  assign idle_o = !split_valid_q && (queue_level == '0);

  // checks
  grant_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_grant_i |-> burst_valid_o);

  payload_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pay_valid_i |-> pay_i.length != '0);

  payload_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pay_valid_i |-> pay_i.addr[BeatShift-1:0] == '0);

  burst_within_kib :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    split_valid_q |-> (burst_beats_t'(split_addr_q[BurstShift-1:BeatShift]) + split_beats_q)
                      <= burst_beats_t'(BurstBeats));

  // the scanner's window check keeps every payload inside the job window
  payload_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    split_valid_q |-> split_addr_q >= window_base_i && split_end <= window_end_i);

  burst_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) split_valid_q |-> split_beats_q != '0);

endmodule
