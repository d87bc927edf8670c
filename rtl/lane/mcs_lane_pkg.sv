package mcs_lane_pkg;

  import mcs_pkg::*;

  localparam int unsigned LineBytes = BeatBytes;
  localparam int unsigned LookaheadBytes = 16;
  localparam int unsigned SpanBytes = LineBytes + LookaheadBytes;
  localparam int unsigned WindowBytes = 2 * LineBytes;
  localparam int unsigned WindowIndexWidth = $clog2(WindowBytes);
  localparam int unsigned OffsetWidth = PayloadLengthWidth;

  // longest group: a step change of 11 bytes followed by a run of 9
  localparam int unsigned SliceBytes = 21;
  localparam int unsigned SliceIndexWidth = 5;
  localparam int unsigned SecondReach = 16;

  // varint limits
  localparam int unsigned DeltaMaxBytes = 5;
  localparam int unsigned CountMaxBytes = 3;
  localparam int unsigned StepMaxBytes = 10;
  localparam logic [7:0] DeltaLastMax = 8'h0f;
  localparam logic [7:0] CountLastMax = 8'h7f;
  localparam logic [7:0] StepLastMax = 8'h01;

  localparam int unsigned LiteralCountWidth = 7 * CountMaxBytes;
  localparam logic [LiteralCountWidth-1:0] MaxCount = LiteralCountWidth'(16'hffff);

  typedef enum logic [2:0] {
    KindRun,
    KindLiteral,
    KindStep,
    KindQuality,
    KindEnd,
    KindUnknown,
    KindXor,
    KindLinear
  } tag_kind_e;

  // what the second slot of a group holds
  typedef enum logic [2:0] {
    SlotRun,
    SlotDelta,
    SlotEnd,
    SlotUnknown,
    SlotCode,
    SlotRepeat,
    SlotLinear
  } slot_kind_e;

  // xor groups
  localparam int unsigned BitWindowBits = 96;
  localparam int unsigned FetchBytes = 8;
  localparam int unsigned BitPositionWidth = OffsetWidth + 3;
  localparam int unsigned LeadWidth = 5;
  localparam int unsigned SpanWidth = 6;
  localparam int unsigned RepeatCountWidth = 9;
  localparam int unsigned LongestCode = 12 + ValueWidth;

  // a code as the bit decoder reads it, placed later in the align stage
  typedef struct packed {
    logic [ValueWidth-1:0] bits;
    logic [LeadWidth-1:0] lead;
    logic [SpanWidth-1:0] length;
    logic [RepeatCountWidth-1:0] count;
  } code_t;

  // element lengths that a byte position would start, under both readings
  typedef struct packed {
    tag_kind_e tag_kind;
    logic [3:0] tag_length;
    logic tag_bad;
    logic [2:0] delta_length;
    logic delta_bad;
    logic [3:0] pair_length;
    logic pair_bad;
  } position_t;

  typedef struct packed {
    logic [LineBytes-1:0][7:0] data;
    position_t [LineBytes-1:0] position;
    logic last;
    logic read_error;
    logic filler;
  } line_t;

  // up to three elements retired by the parser in one cycle: a segment that
  // emits no sample (slot a), then a run, end marker or one or two deltas
  typedef struct packed {
    logic a_valid;
    tag_kind_e a_kind;
    status_e a_fault;
    logic b_valid;
    slot_kind_e b_kind;
    status_e b_fault;
    logic [SliceIndexWidth-1:0] b_start;
    logic c_valid;
    status_e c_fault;
    logic [SliceIndexWidth-1:0] c_start;
    logic [OffsetWidth-1:0] offset;
    logic [OffsetWidth-1:0] bad_offset;
    logic [SliceBytes-1:0][7:0] slice;
    code_t code;
  } group_t;

  // slots as they travel down the check pipeline, with their payload offsets
  typedef struct packed {
    logic a_valid;
    tag_kind_e a_kind;
    status_e a_fault;
    logic b_valid;
    slot_kind_e b_kind;
    status_e b_fault;
    logic c_valid;
    status_e c_fault;
    logic [OffsetWidth-1:0] a_offset;
    logic [OffsetWidth-1:0] b_offset;
    logic [OffsetWidth-1:0] c_offset;
    logic [OffsetWidth-1:0] bad_offset;
  } slots_t;

  typedef struct packed {
    slots_t slots;
    logic [TimeWidth-1:0] step;
    logic [QualityWidth-1:0] quality;
    logic [LiteralCountWidth-1:0] literal_count;
    logic [LiteralCountWidth-1:0] run_count;
    logic [ValueWidth-1:0] b_delta;
    logic [ValueWidth-1:0] c_delta;
  } fields_t;

  typedef struct packed {
    logic [3:0] length;
    logic bad;
  } extent_t;


  // bytes examined by a varint and whether one of them broke the limit
  function automatic extent_t varint_extent(input logic [StepMaxBytes-1:0][7:0] bytes,
                                            input int unsigned max_bytes,
                                            input logic [7:0] last_max);
    extent_t extent;
    logic done;
    extent = '{length: 4'(max_bytes), bad: 1'b0};
    done   = 1'b0;
    for (int unsigned k = 0; k < StepMaxBytes; k++) begin
      if (!done && k < max_bytes) begin
        if (k == max_bytes - 1) begin
          done = 1'b1;
          extent.length = 4'(k + 1);
          extent.bad = bytes[k] > last_max;
        end else if (!bytes[k][7]) begin
          done = 1'b1;
          extent.length = 4'(k + 1);
        end
      end
    end
    return extent;
  endfunction

  // value of a varint, with bytes after the terminating one masked off
  function automatic logic [63:0] varint_value(input logic [StepMaxBytes-1:0][7:0] bytes,
                                               input int unsigned max_bytes);
    logic [63:0] value;
    logic more;
    value = '0;
    more  = 1'b1;
    for (int unsigned k = 0; k < StepMaxBytes; k++) begin
      if (more && k < max_bytes) begin
        value = value | (64'(bytes[k][6:0]) << (7 * k));
        more  = bytes[k][7];
      end
    end
    return value;
  endfunction

  localparam int unsigned WideWidth = TimeWidth + SampleCountWidth;

  // count times slope, and the exact last value of a linear segment
  localparam int unsigned SlopeProductWidth = ValueWidth + SampleCountWidth;
  localparam int unsigned ExactWidth = SlopeProductWidth + 1;

  // the second slot of a tag at the pointer
  function automatic slot_kind_e tag_slot(input tag_kind_e kind);
    unique case (kind)
      KindRun: return SlotRun;
      KindLinear: return SlotLinear;
      KindEnd: return SlotEnd;
      default: return SlotUnknown;
    endcase
  endfunction

  // slots that emit samples and change the running value
  function automatic logic slot_samples(input slot_kind_e kind);
    return kind inside {SlotRun, SlotDelta, SlotCode, SlotRepeat, SlotLinear};
  endfunction

  function automatic logic [ValueWidth-1:0] unzigzag(input logic [ValueWidth-1:0] coded);
    return (coded >> 1) ^ {ValueWidth{coded[0]}};
  endfunction

endpackage
