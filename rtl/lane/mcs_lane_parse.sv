module mcs_lane_parse
  import mcs_pkg::*;
  import mcs_lane_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   start_i,
  input  logic      [      OffsetWidth-1:0]      length_i,
  input  logic                                   halt_i,
  input  logic                                   credit_i,
  input  logic      [                  1:0]      window_valid_i,
  input  logic                                   window_head_last_i,
  input  logic      [                  1:0]      window_read_error_i,
  input  logic      [      WindowBytes-1:0][7:0] window_data_i,
  input  position_t [      WindowBytes-1:0]      window_position_i,
  input  logic                                   bit_pop_i,
  input  logic                                   resume_i,
  input  logic      [   WindowIndexWidth:0]      resume_pointer_i,
  output logic                                   pop_o,
  output logic                                   group_valid_o,
  output group_t                                 group_o,
  output logic      [      OffsetWidth-1:0]      consumed_o,
  output logic      [      OffsetWidth-1:0]      line_base_o,
  output logic                                   xor_start_o,
  output logic      [LiteralCountWidth-1:0]      xor_count_o,
  output logic                                   issue_o
);

  localparam int unsigned LocalWidth = WindowIndexWidth + 1;
  localparam logic [LocalWidth-1:0] LineLocal = LocalWidth'(LineBytes);
  localparam logic [LocalWidth-1:0] NoLimit = '1;

  logic running_q;
  logic [WindowIndexWidth-1:0] pointer_q;
  logic [OffsetWidth-1:0] line_base_q;
  logic [OffsetWidth-1:0] length_left_q;
  logic [LiteralCountWidth-1:0] literal_left_q;
  logic literal_fresh_q;
  logic bit_mode_q;
  logic enter_bits;

  logic window_ready;
  logic issue;
  position_t [SecondReach-1:0] near;
  logic [SliceBytes-1:0][7:0] slice;
  logic [LocalWidth-1:0] length_limit;
  logic [LocalWidth-1:0] bad_limit;

  position_t first;
  position_t second;
  logic in_literal;
  logic [LiteralCountWidth-1:0] literal_count;
  logic [3:0] a_length;
  logic a_bad;
  logic b_want;
  logic [3:0] b_length;
  logic b_bad;
  logic c_want;
  logic [3:0] c_length;
  logic c_bad;
  logic [LocalWidth-1:0] a_stop;
  logic [LocalWidth-1:0] b_stop;
  logic [LocalWidth-1:0] c_stop;
  logic [LocalWidth-1:0] next_pointer;
  logic at_end;
  logic after_end;
  logic terminal;
  logic [LiteralCountWidth-1:0] literal_next;
  logic literal_fresh_next;
  logic literal_pair;
  logic [LiteralCountWidth-1:0] literal_used;
  group_t group;
  group_t group_sent;

  // status of an element that ends before byte stop, in the order bytes are examined
  function automatic status_e slot_fault(
    input logic [LocalWidth-1:0] stop, input logic [LocalWidth-1:0] bad_at,
    input logic [LocalWidth-1:0] length_at, input logic varint_bad, input logic unknown);
    if (stop > bad_at) begin
      return StatusPayloadReadError;
    end else if (stop > length_at) begin
      return StatusTruncated;
    end else if (varint_bad) begin
      return StatusBadVarint;
    end else if (unknown) begin
      return StatusUnknownSegment;
    end
    return StatusNone;
  endfunction

  // window seen from the pointer
  always_comb begin
    for (int unsigned j = 0; j < SecondReach; j++) begin
      near[j] = window_position_i[WindowIndexWidth'(pointer_q+WindowIndexWidth'(j))];
    end
    for (int unsigned j = 0; j < SliceBytes; j++) begin
      slice[j] = window_data_i[WindowIndexWidth'(pointer_q+WindowIndexWidth'(j))];
    end
  end

  assign window_ready = window_valid_i[0] && (window_valid_i[1] || window_head_last_i);
  assign issue = running_q && window_ready && credit_i && !halt_i && !bit_mode_q;

  // limits inside the window, where the second line belongs to the block unless the first is last
  assign length_limit = (length_left_q > OffsetWidth'(NoLimit)) ? NoLimit
                                                                 : LocalWidth'(length_left_q);
  always_comb begin
    bad_limit = NoLimit;
    if (window_read_error_i[0]) begin
      bad_limit = '0;
    end else if (!window_head_last_i && window_read_error_i[1]) begin
      bad_limit = LineLocal;
    end
  end

  // a fresh count still holds the two values of the group that read it
  assign in_literal = literal_fresh_q ? (literal_left_q != LiteralCountWidth'(2))
                                      : (literal_left_q != '0);
  assign literal_pair = literal_fresh_q ? (literal_left_q >= LiteralCountWidth'(4))
                                        : (literal_left_q >= LiteralCountWidth'(2));
  assign first = near[0];

  always_comb begin
    literal_count = LiteralCountWidth'(slice[1][6:0]);
    if (slice[1][7]) begin
      literal_count[13:7] = slice[2][6:0];
      if (slice[2][7]) begin
        literal_count[20:14] = slice[3][6:0];
      end
    end
  end

  // group shape
  always_comb begin
    group = '0;
    a_length = '0;
    a_bad = 1'b0;
    b_want = 1'b0;
    b_length = '0;
    b_bad = 1'b0;
    c_want = 1'b0;
    c_length = '0;
    c_bad = 1'b0;
    second = first;

    if (in_literal) begin
      b_want = 1'b1;
      group.b_kind = SlotDelta;
      b_length = 4'(first.delta_length);
      b_bad = first.delta_bad;
      c_want = literal_pair;
      c_length = first.pair_length - 4'(first.delta_length);
      c_bad = first.pair_bad;
    end else if (first.tag_kind inside {KindStep, KindQuality, KindLiteral, KindXor}) begin
      group.a_valid = 1'b1;
      group.a_kind = first.tag_kind;
      a_length = first.tag_length;
      a_bad = first.tag_bad;
      second = near[a_length];
      group.b_start = SliceIndexWidth'(a_length);
      if (first.tag_kind == KindLiteral) begin
        b_want = literal_count != '0;
        group.b_kind = SlotDelta;
        b_length = 4'(second.delta_length);
        b_bad = second.delta_bad;
        c_want = literal_count >= LiteralCountWidth'(2);
        c_length = second.pair_length - 4'(second.delta_length);
        c_bad = second.pair_bad;
      end else if (first.tag_kind != KindXor) begin
        b_want = second.tag_kind inside {KindRun, KindLinear, KindEnd, KindUnknown};
        group.b_kind = tag_slot(second.tag_kind);
        b_length = second.tag_length;
        b_bad = second.tag_bad;
      end
    end else begin
      b_want = 1'b1;
      group.b_kind = tag_slot(first.tag_kind);
      b_length = first.tag_length;
      b_bad = first.tag_bad;
    end

    // element faults, later slots dropped behind a fault
    a_stop = LocalWidth'(pointer_q) + LocalWidth'(a_length);
    group.a_fault = slot_fault(a_stop, bad_limit, length_limit, a_bad, 1'b0);
    group.b_valid = b_want && !(group.a_valid && group.a_fault != StatusNone);
    b_stop = LocalWidth'(pointer_q) + LocalWidth'(group.b_start) + LocalWidth'(b_length);
    group.b_fault = slot_fault(b_stop, bad_limit, length_limit, b_bad, group.b_kind == SlotUnknown);
    group.c_valid = c_want && group.b_valid && group.b_fault == StatusNone;
    group.c_start = group.b_start + SliceIndexWidth'(b_length);
    c_stop = b_stop + LocalWidth'(c_length);
    group.c_fault = slot_fault(c_stop, bad_limit, length_limit, c_bad, 1'b0);

    if (!group.a_valid) begin
      group.a_fault = StatusNone;
    end
    if (!group.b_valid) begin
      group.b_fault = StatusNone;
    end
    if (!group.c_valid) begin
      group.c_fault = StatusNone;
    end

    group.offset = line_base_q + OffsetWidth'(pointer_q);
    group.bad_offset = line_base_q + ((bad_limit == '0) ? '0 : OffsetWidth'(LineBytes));
    group.slice = slice;
  end

  // an element that starts at or past the payload length is the truncated one, whatever the
  // window holds there. the second line can be stale or belong to the next block, so neither
  // the kind nor the length read there may decide. the pointer loop keeps the raw group.
  assign at_end = LocalWidth'(pointer_q) >= length_limit;
  assign after_end = group.a_valid && group.a_fault == StatusNone && group.a_kind != KindXor &&
                     a_stop >= length_limit;

  always_comb begin
    group_sent = group;
    if (at_end || after_end) begin
      group_sent.b_valid = 1'b1;
      group_sent.b_kind  = SlotUnknown;
      group_sent.c_valid = 1'b0;
      group_sent.c_fault = StatusNone;
    end
    if (at_end) begin
      group_sent.a_valid = 1'b0;
      group_sent.a_fault = StatusNone;
      group_sent.b_start = '0;
      group_sent.b_fault = (LocalWidth'(pointer_q) >= bad_limit) ? StatusPayloadReadError
                                                                 : StatusTruncated;
    end else if (after_end) begin
      group_sent.b_fault = (a_stop >= bad_limit) ? StatusPayloadReadError : StatusTruncated;
    end
  end

  assign terminal = at_end || after_end || (group.a_fault != StatusNone) ||
                    (group.b_fault != StatusNone) || (group.c_fault != StatusNone) ||
                    (group.b_valid && group.b_kind == SlotEnd);
  assign next_pointer = group.c_valid ? c_stop : group.b_valid ? b_stop : a_stop;
  // an xor header hands the parse to the bit decoder until the group's byte boundary
  assign enter_bits = issue && !terminal && !in_literal && first.tag_kind == KindXor;
  assign pop_o = issue && !terminal && !window_head_last_i && next_pointer >= LineLocal;

  // only used when the group is clean, so the wanted slots stand in for the valid ones.
  // a new count is kept as read and its group's two values are taken off by the next
  // group, which keeps a subtract off the pointer loop.
  always_comb begin
    literal_used = LiteralCountWidth'(3'({literal_fresh_q, literal_pair}) + 3'd1);
    literal_next = literal_left_q;
    literal_fresh_next = literal_fresh_q;
    if (in_literal) begin
      literal_next = literal_left_q - literal_used;
      literal_fresh_next = 1'b0;
    end else if (first.tag_kind == KindLiteral) begin
      literal_next = c_want ? literal_count : '0;
      literal_fresh_next = c_want;
    end
  end

  // parse loop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      pointer_q <= '0;
      line_base_q <= '0;
      length_left_q <= '0;
      literal_left_q <= '0;
      literal_fresh_q <= 1'b0;
      bit_mode_q <= 1'b0;
      group_valid_o <= 1'b0;
      xor_start_o <= 1'b0;
    end else begin
      group_valid_o <= issue;
      xor_start_o   <= enter_bits;
      if (start_i) begin
        running_q <= 1'b1;
        pointer_q <= '0;
        line_base_q <= '0;
        length_left_q <= length_i;
        literal_left_q <= '0;
        literal_fresh_q <= 1'b0;
        bit_mode_q <= 1'b0;
      end else if (halt_i) begin
        running_q  <= 1'b0;
        bit_mode_q <= 1'b0;
      end else if (bit_mode_q) begin
        if (bit_pop_i) begin
          line_base_q   <= line_base_q + OffsetWidth'(LineBytes);
          length_left_q <= length_left_q - OffsetWidth'(LineBytes);
        end
        if (resume_i) begin
          pointer_q  <= WindowIndexWidth'(resume_pointer_i);
          bit_mode_q <= 1'b0;
        end
      end else if (issue) begin
        if (terminal) begin
          running_q <= 1'b0;
        end else begin
          pointer_q <= WindowIndexWidth'(pop_o ? next_pointer - LineLocal : next_pointer);
          literal_left_q <= literal_next;
          literal_fresh_q <= literal_fresh_next;
          bit_mode_q <= enter_bits;
          if (pop_o) begin
            line_base_q   <= line_base_q + OffsetWidth'(LineBytes);
            length_left_q <= length_left_q - OffsetWidth'(LineBytes);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      group_o <= group_sent;
    end
    if (enter_bits) begin
      xor_count_o <= literal_count;
    end
  end

  assign consumed_o = line_base_q + OffsetWidth'(pointer_q);
  assign line_base_o = line_base_q;
  assign issue_o = issue;

  // pointer stays inside the window, groups never outrun the block
  pointer_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    running_q |-> pointer_q <= WindowIndexWidth'(LineBytes));

  clean_group_inside_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue && !terminal |-> next_pointer <= length_limit);

  // only the block's last line can leave the pointer at the payload length
  end_only_in_last_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue && at_end |-> window_head_last_i);

  bit_mode_stands_still :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bit_mode_q |-> !issue && !pop_o);

  resume_inside_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bit_mode_q && resume_i |-> resume_pointer_i < (WindowIndexWidth + 1)'(LineBytes) ||
    (window_head_last_i && resume_pointer_i == (WindowIndexWidth + 1)'(LineBytes)));

  // a linear segment at the pointer never waits while the parse can issue
  linear_taken_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    running_q && window_ready && credit_i && !halt_i && !bit_mode_q && !in_literal &&
    first.tag_kind == KindLinear |-> issue && group.b_valid && group.b_kind == SlotLinear);

  no_start_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !running_q || halt_i);

endmodule
