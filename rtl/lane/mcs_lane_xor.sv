module mcs_lane_xor
  import mcs_pkg::*;
  import mcs_lane_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                start_i,
  input  logic   [      OffsetWidth-1:0]      length_i,
  input  logic                                halt_i,
  input  logic                                credit_i,
  input  logic                                enter_i,
  input  logic   [LiteralCountWidth-1:0]      count_i,
  input  logic   [      OffsetWidth-1:0]      enter_offset_i,
  input  logic   [      OffsetWidth-1:0]      line_base_i,
  input  logic   [                  1:0]      window_valid_i,
  input  logic   [                  1:0]      window_last_i,
  input  logic   [                  1:0]      window_read_error_i,
  input  logic   [      WindowBytes-1:0][7:0] window_data_i,
  output logic                                pop_o,
  output logic                                resume_o,
  output logic   [   WindowIndexWidth:0]      resume_pointer_o,
  output logic                                group_valid_o,
  output group_t                              group_o,
  output logic                                active_o,
  output logic                                waiting_o,
  output logic   [      OffsetWidth-1:0]      element_offset_o
);

  localparam int unsigned OccupancyWidth = $clog2(BitWindowBits + 1);
  localparam int unsigned AheadWidth = WindowIndexWidth + 1;
  localparam int unsigned FetchCountWidth = $clog2(FetchBytes + 1);
  localparam int unsigned ZeroWidth = $clog2(ValueWidth + 1);
  localparam int unsigned ReadBytes = (1 << AheadWidth) + FetchBytes;
  localparam logic [AheadWidth-1:0] LineLocal = AheadWidth'(LineBytes);
  localparam logic [AheadWidth-1:0] WindowLocal = AheadWidth'(WindowBytes);
  localparam logic [BitPositionWidth-1:0] NoLimit = '1;
  localparam int unsigned BeatBits = 8 * LineBytes;

  typedef enum logic [2:0] {
    BitIdle,
    BitCodes,
    BitPad,
    BitReturn,
    BitStopped
  } phase_e;

  phase_e phase_q;
  logic [BitPositionWidth-1:0] position_q;
  logic [BitPositionWidth-1:0] length_bits_q;
  logic [BitWindowBits-1:0] bits_q;
  logic [OccupancyWidth-1:0] occupancy_q;
  logic [FetchBytes-1:0][7:0] fetch_q;
  logic [FetchCountWidth-1:0] fetch_count_q;
  logic [AheadWidth-1:0] ahead_q;
  logic [LiteralCountWidth-1:0] left_q;
  logic few_left_q;
  logic have_window_q;
  logic [LeadWidth-1:0] lead_q;
  logic [SpanWidth-1:0] length_q;
  logic [SpanWidth-1:0] reuse_span_q;
  logic string_open_q;
  logic [RepeatCountWidth-1:0] string_count_q;
  logic [OffsetWidth-1:0] string_offset_q;

  logic [AheadWidth-1:0] data_end;
  logic block_end;
  logic exhausted;
  logic [OccupancyWidth-1:0] free;
  logic [FetchCountWidth-1:0] room;
  logic [FetchCountWidth-1:0] take;
  logic [OccupancyWidth-1:0] filled;
  logic [BitWindowBits-1:0] placed;
  logic [AheadWidth-1:0] read_index;
  logic [FetchBytes-1:0][7:0] read_bytes;
  logic [FetchCountWidth-1:0] read_count;
  logic [FetchBytes-1:0][7:0] first_bytes;

  logic [ValueWidth-1:0] stops;
  logic [ZeroWidth-1:0] zeros;
  logic repeat_code;
  logic reuse_code;
  logic fresh_code;
  logic [SpanWidth-1:0] fresh_length;
  logic [SpanWidth-1:0] span;
  logic [SpanWidth-1:0] shift;
  logic ready;
  logic advance;
  logic step;
  logic pad_go;

  logic [BitPositionWidth-1:0] bad_bits;
  logic [BitPositionWidth-1:0] examined_end;
  logic [SpanWidth-1:0] examined;
  logic bad_xor;
  status_e fault;
  logic last_code;
  logic ended_by_one;
  logic [(1<<ZeroWidth)-1:0] string_stop;
  logic at_boundary;
  logic string_ends;
  logic [RepeatCountWidth-1:0] string_total;
  logic emit;
  logic [LiteralCountWidth-1:0] left_next;

  logic [2:0] pad_length;
  logic pad_bad;
  logic [BitPositionWidth-1:0] aligned_position;
  logic [OffsetWidth-1:0] consumed_byte;
  logic [OffsetWidth-1:0] consumed_local;
  logic [OffsetWidth-1:0] resume_local;
  logic resume_now;
  group_t group;

  // bytes of the two window lines that belong to the block
  always_comb begin
    if (!window_valid_i[0]) begin
      data_end = '0;
    end else if (window_last_i[0] || !window_valid_i[1]) begin
      data_end = LineLocal;
    end else begin
      data_end = WindowLocal;
    end
  end

  assign block_end = window_valid_i[0] &&
                     (window_last_i[0] || (window_valid_i[1] && window_last_i[1]));
  assign exhausted = block_end && (ahead_q == data_end) && (fetch_count_q == '0);

  // refill in whole bytes at the occupancy before the shift
  assign free = OccupancyWidth'(BitWindowBits) - occupancy_q;
  assign room = (free >= OccupancyWidth'(8 * FetchBytes)) ? FetchCountWidth'(FetchBytes)
                                                          : FetchCountWidth'(free[OccupancyWidth-1:3]);
  assign filled = occupancy_q + OccupancyWidth'(8 * take);
  assign take = (phase_q != BitCodes) ? '0 : (fetch_count_q < room) ? fetch_count_q : room;

  always_comb begin
    logic [FetchBytes-1:0][7:0] taken;
    for (int unsigned k = 0; k < FetchBytes; k++) begin
      taken[k] = (FetchCountWidth'(k) < take) ? fetch_q[k] : 8'h00;
    end
    placed = BitWindowBits'(taken) << occupancy_q;
  end

  // read-ahead, from the window as it is before this cycle's pop
  assign read_index = enter_i ? AheadWidth'(enter_offset_i - line_base_i) : ahead_q + AheadWidth'(take);

  always_comb begin
    logic [ReadBytes-1:0][7:0] padded;
    padded = {((ReadBytes - WindowBytes) * 8)'(0), window_data_i};
    read_bytes = padded[read_index+:FetchBytes];
    if (read_index >= data_end) begin
      read_count = '0;
    end else if (data_end - read_index >= AheadWidth'(FetchBytes)) begin
      read_count = FetchCountWidth'(FetchBytes);
    end else begin
      read_count = FetchCountWidth'(data_end - read_index);
    end
  end

  // the first bytes of a group go straight into the bit window
  always_comb begin
    for (int unsigned k = 0; k < FetchBytes; k++) begin
      first_bytes[k] = (FetchCountWidth'(k) < read_count) ? read_bytes[k] : 8'h00;
    end
  end

  // code at the bottom of the window
  assign repeat_code  = !bits_q[0];
  assign reuse_code   = bits_q[1:0] == 2'b01;
  assign fresh_code   = bits_q[1:0] == 2'b11;
  assign fresh_length = SpanWidth'(bits_q[11:7]) + SpanWidth'(1);

  // a repeat string stops at a one, at the group's last code or at the beat boundary
  always_comb begin
    logic [ValueWidth-1:0] left_stop;
    logic [ValueWidth-1:0] boundary_stop;
    left_stop = few_left_q ? (ValueWidth'(1) << left_q[4:0]) : '0;
    boundary_stop = '0;
    if (position_q[7:5] == 3'b111 && position_q[4:0] != '0) begin
      boundary_stop = ValueWidth'(1) << (5'd0 - position_q[4:0]);
    end
    stops = bits_q[ValueWidth-1:0] | left_stop | boundary_stop;
    zeros = ZeroWidth'(ValueWidth);
    for (int k = ValueWidth - 1; k >= 0; k--) begin
      if (stops[k]) begin
        zeros = ZeroWidth'(k);
      end
    end
  end

  always_comb begin
    if (repeat_code) begin
      span = SpanWidth'(zeros);
    end else if (reuse_code) begin
      span = reuse_span_q;
    end else begin
      span = SpanWidth'(12) + fresh_length;
    end
  end

  assign ready = (occupancy_q >= OccupancyWidth'(LongestCode)) || exhausted;
  // a halt takes priority at the registers, which keeps the timeout port off the shift
  assign advance = (phase_q == BitCodes) && ready && credit_i;
  assign step = advance && !halt_i;
  assign pad_go = (phase_q == BitPad) && credit_i && !halt_i;
  assign shift = advance ? span : '0;

  // faults, in the order the bits are examined
  always_comb begin
    bad_bits = NoLimit;
    if (window_valid_i[0] && window_read_error_i[0]) begin
      bad_bits = {line_base_i, 3'b000};
    end else if (window_valid_i[1] && !window_last_i[0] && window_read_error_i[1]) begin
      bad_bits = {line_base_i + OffsetWidth'(LineBytes), 3'b000};
    end
  end

  // a string that a one ends is only complete once that one is read
  assign string_stop  = (1 << ZeroWidth)'(bits_q[ValueWidth:0]);
  assign ended_by_one = string_stop[zeros] && !last_code && !at_boundary;

  always_comb begin
    bad_xor  = 1'b0;
    examined = span;
    if (repeat_code && ended_by_one) begin
      examined = span + SpanWidth'(1);
    end
    if (reuse_code && !have_window_q) begin
      bad_xor  = 1'b1;
      examined = SpanWidth'(2);
    end else if (fresh_code && (LeadWidth + 1)'(bits_q[6:2]) + fresh_length > (LeadWidth + 1)'(ValueWidth)) begin
      bad_xor  = 1'b1;
      examined = SpanWidth'(12);
    end
    examined_end = position_q + BitPositionWidth'(examined);
    if (examined_end > bad_bits) begin
      fault = StatusPayloadReadError;
    end else if (examined_end > length_bits_q) begin
      fault = StatusTruncated;
    end else if (bad_xor && !repeat_code) begin
      fault = StatusBadXor;
    end else begin
      fault = StatusNone;
    end
  end

  // a repeat string of more than 32 codes is counted across cycles and sent once
  assign last_code = left_q == LiteralCountWidth'(repeat_code ? zeros : ZeroWidth'(1));
  assign at_boundary = (position_q[7:0] + 8'(zeros)) == 8'd0;
  assign string_ends = (zeros != ZeroWidth'(ValueWidth)) || bits_q[ValueWidth] || at_boundary ||
                       last_code;
  assign string_total = string_count_q + RepeatCountWidth'(zeros);
  assign emit = step && (!repeat_code || string_ends || fault != StatusNone);
  assign left_next = left_q - (repeat_code ? LiteralCountWidth'(zeros) : LiteralCountWidth'(1));

  // pad bits share a byte with the last code
  assign pad_length = 3'd0 - position_q[2:0];
  assign pad_bad = (bits_q[7:0] & ((8'd1 << pad_length) - 8'd1)) != 8'd0;
  assign aligned_position = {
    position_q[BitPositionWidth-1:3] + OffsetWidth'(position_q[2:0] != 3'd0), 3'b000
  };

  assign consumed_byte = position_q[BitPositionWidth-1:3];
  assign consumed_local = consumed_byte - line_base_i;
  assign resume_local = aligned_position[BitPositionWidth-1:3] - line_base_i;
  always_comb begin
    resume_now = 1'b0;
    if (pad_go && !pad_bad) begin
      resume_now = resume_local < OffsetWidth'(LineBytes) || window_last_i[0];
    end else if (phase_q == BitReturn && !halt_i) begin
      resume_now = consumed_local < OffsetWidth'(LineBytes) || window_last_i[0];
    end
  end

  assign resume_o = resume_now;
  assign resume_pointer_o = (phase_q == BitPad) ? (WindowIndexWidth + 1)'(resume_local)
                                                : (WindowIndexWidth + 1)'(consumed_local);

  // lines go only once every bit in them is consumed
  assign pop_o = (phase_q != BitIdle) && !halt_i && window_valid_i[0] && !window_last_i[0] &&
                 (consumed_local >= OffsetWidth'(LineBytes));

  // element of the code, the repeat string or the pad fault
  always_comb begin
    group = '0;
    group.b_valid = 1'b1;
    group.bad_offset = bad_bits[BitPositionWidth-1:3];
    group.offset = consumed_byte;
    if (phase_q == BitPad) begin
      group.b_kind  = SlotCode;
      group.b_fault = StatusBadXor;
    end else if (repeat_code) begin
      group.b_kind = SlotRepeat;
      group.b_fault = fault;
      group.code.count = string_total;
      if (string_open_q) begin
        group.offset = string_offset_q;
      end
    end else begin
      group.b_kind = SlotCode;
      group.b_fault = fault;
      group.code.count = RepeatCountWidth'(1);
      if (reuse_code) begin
        group.code.bits   = bits_q[2+:ValueWidth];
        group.code.lead   = lead_q;
        group.code.length = length_q;
      end else begin
        group.code.bits   = bits_q[12+:ValueWidth];
        group.code.lead   = bits_q[6:2];
        group.code.length = fresh_length;
      end
    end
  end

  // bit loop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= BitIdle;
      position_q <= '0;
      length_bits_q <= '0;
      bits_q <= '0;
      occupancy_q <= '0;
      fetch_count_q <= '0;
      ahead_q <= '0;
      left_q <= '0;
      few_left_q <= 1'b0;
      have_window_q <= 1'b0;
      lead_q <= '0;
      length_q <= '0;
      reuse_span_q <= '0;
      string_open_q <= 1'b0;
      string_count_q <= '0;
      string_offset_q <= '0;
      group_valid_o <= 1'b0;
    end else begin
      group_valid_o <= emit || (pad_go && pad_bad);
      if (start_i) begin
        length_bits_q <= {length_i, 3'b000};
      end
      if (start_i || halt_i) begin
        phase_q <= BitIdle;
        fetch_count_q <= '0;
        string_open_q <= 1'b0;
        string_count_q <= '0;
      end else if (enter_i) begin
        phase_q <= (count_i == '0) ? BitPad : BitCodes;
        position_q <= {enter_offset_i, 3'b000};
        bits_q <= BitWindowBits'(first_bytes);
        occupancy_q <= OccupancyWidth'(8 * read_count);
        fetch_count_q <= '0;
        ahead_q <= read_index + AheadWidth'(read_count);
        left_q <= count_i;
        few_left_q <= count_i < LiteralCountWidth'(ValueWidth);
        have_window_q <= 1'b0;
        string_open_q <= 1'b0;
        string_count_q <= '0;
      end else if (phase_q != BitIdle) begin
        position_q <= position_q + BitPositionWidth'(shift);
        bits_q <= (bits_q | placed) >> shift;
        // a code cut past the last line's end shifts in zeros and empties the window
        occupancy_q <= (filled > OccupancyWidth'(shift)) ? filled - OccupancyWidth'(shift) : '0;
        fetch_count_q <= read_count;
        ahead_q <= read_index - (pop_o ? LineLocal : '0);
        if (step) begin
          left_q <= left_next;
          few_left_q <= left_next < LiteralCountWidth'(ValueWidth);
          if (fault != StatusNone) begin
            phase_q <= BitStopped;
          end else if (left_next == '0) begin
            phase_q <= BitPad;
          end
          if (fresh_code) begin
            have_window_q <= 1'b1;
            lead_q <= bits_q[6:2];
            length_q <= fresh_length;
            reuse_span_q <= SpanWidth'(2) + fresh_length;
          end
          if (repeat_code) begin
            if (string_ends) begin
              string_open_q  <= 1'b0;
              string_count_q <= '0;
            end else begin
              string_open_q  <= 1'b1;
              string_count_q <= string_total;
              if (!string_open_q) begin
                string_offset_q <= consumed_byte;
              end
            end
          end
        end
        if (pad_go) begin
          position_q <= aligned_position;
          if (pad_bad) begin
            phase_q <= BitStopped;
          end else if (resume_now) begin
            phase_q <= BitIdle;
          end else begin
            phase_q <= BitReturn;
          end
        end
        if (phase_q == BitReturn && resume_now) begin
          phase_q <= BitIdle;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_q <= read_bytes;
    if (emit || pad_go) begin
      group_o <= group;
    end
  end

  assign active_o = phase_q != BitIdle;
  assign waiting_o = (phase_q == BitCodes) && !ready && (fetch_count_q == '0);
  assign element_offset_o = string_open_q ? string_offset_q : consumed_byte;

  // bit window occupancy and read-ahead
  occupancy_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy_q <= OccupancyWidth'(BitWindowBits));

  bits_above_occupancy_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_q == BitCodes |-> (bits_q >> occupancy_q) == '0);

  window_ends_on_byte :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_q == BitCodes |-> position_q[2:0] + occupancy_q[2:0] == 3'd0);

  read_ahead_follows_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_q == BitCodes |->
    {line_base_i + OffsetWidth'(ahead_q), 3'b000} == position_q + BitPositionWidth'(occupancy_q));

  code_inside_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step && !exhausted |-> OccupancyWidth'(span) <= occupancy_q);

  // a line leaves the window only behind the consumed bit position
  release_behind_consumed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_o |-> consumed_byte >= line_base_i + OffsetWidth'(LineBytes));

  read_ahead_inside_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_q <= WindowLocal);

  // elements only with room downstream, and a string never spans two beats
  element_needs_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit || (pad_go && pad_bad) |-> credit_i && !halt_i);

  string_inside_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    string_open_q |-> string_offset_q[OffsetWidth-1:5] == consumed_byte[OffsetWidth-1:5] &&
    string_count_q <= RepeatCountWidth'(BeatBits));

  enter_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enter_i |-> phase_q == BitIdle);

endmodule
