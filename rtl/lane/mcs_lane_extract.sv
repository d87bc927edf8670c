module mcs_lane_extract
  import mcs_pkg::*;
  import mcs_lane_pkg::*;
(
  input  logic    clk_i,
  input  logic    rst_ni,
  input  logic    flush_i,
  input  logic    group_valid_i,
  input  group_t  group_i,
  output logic    aligned_valid_o,
  output logic    fields_valid_o,
  output fields_t fields_o
);

  // any five-bit start plus a longest varint stays inside the padded slice
  localparam int unsigned PaddedBytes = (1 << SliceIndexWidth) + StepMaxBytes;
  localparam int unsigned RunBytes = 1 + DeltaMaxBytes + CountMaxBytes;

  typedef struct packed {
    slots_t slots;
    logic [StepMaxBytes-1:0][7:0] a_bytes;
    logic [RunBytes-1:0][7:0] b_bytes;
    logic [DeltaMaxBytes-1:0][7:0] c_bytes;
    logic [ValueWidth-1:0] pattern;
    logic [RepeatCountWidth-1:0] repeat_count;
  } aligned_t;

  logic aligned_valid_q;
  aligned_t aligned_q;
  aligned_t aligned;
  fields_t fields;

  // each slot's bytes moved to the start of a field
  always_comb begin
    logic [PaddedBytes-1:0][7:0] padded;

    padded = {((PaddedBytes - SliceBytes) * 8)'(0), group_i.slice};
    aligned.a_bytes = padded[1+:StepMaxBytes];
    aligned.b_bytes = padded[group_i.b_start+:RunBytes];
    aligned.c_bytes = padded[group_i.c_start+:DeltaMaxBytes];

    // xor pattern, the meaningful bits placed below the lead
    aligned.pattern = (group_i.code.bits << (SpanWidth'(ValueWidth) - group_i.code.length)) >>
                      group_i.code.lead;
    if (group_i.b_kind == SlotRepeat) begin
      aligned.pattern = '0;
    end
    aligned.repeat_count = group_i.code.count;

    aligned.slots.a_valid = group_i.a_valid;
    aligned.slots.a_kind = group_i.a_kind;
    aligned.slots.a_fault = group_i.a_fault;
    aligned.slots.b_valid = group_i.b_valid;
    aligned.slots.b_kind = group_i.b_kind;
    aligned.slots.b_fault = group_i.b_fault;
    aligned.slots.c_valid = group_i.c_valid;
    aligned.slots.c_fault = group_i.c_fault;
    aligned.slots.a_offset = group_i.offset;
    aligned.slots.b_offset = group_i.offset + OffsetWidth'(group_i.b_start);
    aligned.slots.c_offset = group_i.offset + OffsetWidth'(group_i.c_start);
    aligned.slots.bad_offset = group_i.bad_offset;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aligned_valid_q <= 1'b0;
      fields_valid_o  <= 1'b0;
    end else begin
      aligned_valid_q <= group_valid_i && !flush_i;
      fields_valid_o  <= aligned_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_valid_i) begin
      aligned_q <= aligned;
    end
  end

  assign aligned_valid_o = aligned_valid_q;

  // varint values
  always_comb begin
    logic [StepMaxBytes-1:0][7:0] delta_bytes;
    logic [StepMaxBytes-1:0][7:0] count_bytes;
    logic [StepMaxBytes-1:0][7:0] b_bytes;
    logic [StepMaxBytes-1:0][7:0] c_bytes;
    logic [3:0] delta_length;

    b_bytes = {((StepMaxBytes - RunBytes) * 8)'(0), aligned_q.b_bytes};
    c_bytes = {((StepMaxBytes - DeltaMaxBytes) * 8)'(0), aligned_q.c_bytes};
    delta_bytes = b_bytes >> 8;
    delta_length = varint_extent(delta_bytes, DeltaMaxBytes, DeltaLastMax).length;
    count_bytes = delta_bytes >> (8 * delta_length);

    fields.slots = aligned_q.slots;
    fields.step = varint_value(aligned_q.a_bytes, StepMaxBytes);
    fields.quality = aligned_q.a_bytes[0];
    fields.literal_count = LiteralCountWidth'(varint_value(aligned_q.a_bytes, CountMaxBytes));
    fields.run_count = LiteralCountWidth'(varint_value(count_bytes, CountMaxBytes));
    fields.b_delta = unzigzag(
      ValueWidth'(varint_value(
        (aligned_q.slots.b_kind inside {SlotRun, SlotLinear}) ? delta_bytes : b_bytes,
        DeltaMaxBytes))
    );
    if (aligned_q.slots.b_kind inside {SlotCode, SlotRepeat}) begin
      fields.run_count = LiteralCountWidth'(aligned_q.repeat_count);
      fields.b_delta   = aligned_q.pattern;
    end
    fields.c_delta = unzigzag(ValueWidth'(varint_value(c_bytes, DeltaMaxBytes)));
  end

  always_ff @(posedge clk_i) begin
    if (aligned_valid_q) begin
      fields_o <= fields;
    end
  end

endmodule
