module mcs_lane_decode
  import mcs_pkg::*;
  import mcs_lane_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            start_i,
  input  logic                            halt_i,
  input  block_t                          block_i,
  input  logic                            value_int_i,
  input  logic                            group_valid_i,
  input  group_t                          group_i,
  input  value_edge_t [MaxValueEdges-1:0] value_edge_i,
  input  logic        [MaxValueEdges-1:0] value_edge_valid_i,
  output logic                            elem_valid_o,
  output elem_t                           elem_o,
  output logic        [    TimeWidth-1:0] elem_last_o,
  output logic                            outcome_valid_o,
  output status_e                         outcome_status_o,
  output logic        [  OffsetWidth-1:0] outcome_offset_o,
  output logic        [              3:0] in_flight_o
);

  localparam int unsigned SampleTotalWidth = LiteralCountWidth + 1;
  localparam int unsigned Limbs = TimeWidth / 16;
  localparam int unsigned Nibbles = SampleCountWidth / 4;
  localparam int unsigned HalfWidth = TimeWidth / 2;

  // what a group's samples carry from the state stage to the element
  typedef struct packed {
    logic [QualityWidth-1:0] quality;
    logic [TimeWidth-1:0] step;
    logic [SampleCountWidth-1:0] count;
    logic [ValueWidth-1:0] slope;
    logic code;
  } sample_t;

  // sample values once the running value has been applied
  typedef struct packed {
    logic [ValueWidth-1:0] b_value;
    logic [ValueWidth-1:0] c_value;
    logic crossing;
  } values_t;

  typedef struct packed {
    slots_t slots;
    sample_t sample;
    logic [ValueWidth-1:0] b_delta;
    logic [ValueWidth-1:0] c_delta;
    logic [1:0][SlopeProductWidth-1:0] slope_rows;
  } state_t;

  typedef struct packed {
    slots_t slots;
    sample_t sample;
    logic [ValueWidth-1:0] b_delta;
    logic [ValueWidth-1:0] addend;
    logic [SlopeProductWidth-1:0] slope_product;
    logic [Limbs-1:0][Nibbles-1:0][19:0] partial;
  } partial_t;

  typedef struct packed {
    slots_t slots;
    sample_t sample;
    values_t values;
    logic first_fits;
    logic last_fits;
    logic [Limbs-1:0][31:0] limb;
  } limb_t;

  typedef struct packed {
    slots_t slots;
    sample_t sample;
    values_t values;
    logic [TimeWidth-1:0] product;
    logic product_overflow;
    logic [TimeWidth:0] bound;
  } product_t;

  // lower timestamp half and the lower halves of the order compares
  typedef struct packed {
    slots_t slots;
    sample_t sample;
    values_t values;
    logic [HalfWidth-1:0] start_low;
    logic end_carry;
    logic [HalfWidth-1:0] last_low;
    logic [1:0] last_carry;
    logic [HalfWidth-1:0] product_high;
    logic total_overflow;
    logic [HalfWidth:0] bound_high;
    logic end_low_reaches;
    logic start_low_passes;
    logic start_low_reaches;
  } timed_t;

  typedef struct packed {
    slots_t slots;
    sample_t sample;
    values_t values;
    logic [TimeWidth-1:0] time_start;
    logic [TimeWidth-1:0] time_last;
  } ordered_t;

  typedef struct packed {
    logic [SampleCountWidth-1:0] sample_count;
    logic [ValueWidth-1:0] low_key;
    logic [ValueWidth-1:0] high_key;
    logic [QualityWidth-1:0] quality_low;
    logic [QualityWidth-1:0] quality_high;
    logic value_int;
    logic next_valid;
    logic [TimeWidth-1:0] next_base;
    logic [OffsetWidth-1:0] length;
  } limits_t;

  logic unused_fields;
  limits_t limits_q;
  logic flush;
  logic outcome_found;
  status_e found_status;
  logic [OffsetWidth-1:0] found_offset;
  logic outcome_q;
  status_e outcome_status_q;
  logic [OffsetWidth-1:0] outcome_offset_q;

  logic aligned_valid;
  logic fields_valid_q;
  fields_t fields_q;
  logic state_valid_q;
  state_t state_q;
  state_t state;
  logic partial_valid_q;
  partial_t partial_q;
  partial_t partial;
  logic limb_valid_q;
  limb_t limb;
  logic split_valid_q;
  logic product_valid_q;
  product_t product_q;
  logic timed_valid_q;
  timed_t timed_q;
  timed_t timed;
  logic ordered_valid_q;
  ordered_t ordered_q;
  ordered_t ordered;

  logic [SlopeProductWidth-1:0] slope_product;
  logic [ExactWidth-1:0] last;
  logic [ValueWidth-1:0] value_q;
  logic [ValueWidth-1:0] value_next;
  logic [TimeWidth-1:0] step_q;
  logic [QualityWidth-1:0] quality_q;
  logic [SampleTotalWidth-1:0] samples_q;
  logic [HalfWidth-1:0] time_low_q;
  logic [HalfWidth-1:0] time_high_q;
  logic [HalfWidth-1:0] time_end_high;
  logic [HalfWidth:0] time_end_low;
  logic [HalfWidth-1:0] step_low_inverse;
  logic [HalfWidth-1:0] last_majority;
  logic [HalfWidth+1:0] last_sum_row;
  logic [HalfWidth+1:0] last_carry_row;
  logic [HalfWidth+1:0] time_last_low;
  logic [TimeWidth-1:0] product_time;

  // three rows to two, full adders without a carry chain
  function automatic logic [1:0][SlopeProductWidth-1:0] carry_save(
    input logic [SlopeProductWidth-1:0] a, input logic [SlopeProductWidth-1:0] b,
    input logic [SlopeProductWidth-1:0] c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

  function automatic logic [1:0][SlopeProductWidth-1:0] compress(
    input logic [3:0][SlopeProductWidth-1:0] rows);
    logic [1:0][SlopeProductWidth-1:0] first;
    first = carry_save(rows[0], rows[1], rows[2]);
    return carry_save(first[0], first[1], rows[3]);
  endfunction

  assign flush = start_i || halt_i;

  // block limits, captured at start so that no check reads through the block queue
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      limits_q.sample_count <= block_i.sample_count;
      limits_q.low_key <= value_key(value_int_i, block_i.min_value);
      limits_q.high_key <= value_key(value_int_i, block_i.max_value);
      limits_q.quality_low <= block_i.quality_low;
      limits_q.quality_high <= block_i.quality_high;
      limits_q.value_int <= value_int_i;
      limits_q.next_valid <= block_i.next_valid;
      limits_q.next_base <= block_i.next_base;
      limits_q.length <= block_i.payload_length;
    end
  end

  mcs_lane_extract u_extract (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flush_i        (flush),
    .group_valid_i  (group_valid_i),
    .group_i        (group_i),
    .aligned_valid_o(aligned_valid),
    .fields_valid_o (fields_valid_q),
    .fields_o       (fields_q)
  );

  // step, quality and sample count, and count times slope as two carry-save rows
  always_comb begin
    logic a_step;
    logic a_quality;
    logic a_literal;
    logic b_run;
    logic b_linear;
    logic b_delta;
    logic b_end;
    logic b_code;
    logic [LiteralCountWidth-1:0] counted;
    logic [SampleTotalWidth-1:0] total;
    logic count_fault;
    logic [SlopeProductWidth-1:0] slope_wide;
    logic [SampleCountWidth-1:0][SlopeProductWidth-1:0] rows;
    logic [7:0][SlopeProductWidth-1:0] eight;
    logic [3:0][SlopeProductWidth-1:0] four;
    slots_t slots;

    slots = fields_q.slots;
    a_step = slots.a_valid && slots.a_kind == KindStep;
    a_quality = slots.a_valid && slots.a_kind == KindQuality;
    a_literal = slots.a_valid && slots.a_kind inside {KindLiteral, KindXor};
    b_code = slots.b_valid && slots.b_kind inside {SlotCode, SlotRepeat};
    b_run = slots.b_valid && slots.b_kind == SlotRun;
    b_linear = slots.b_valid && slots.b_kind == SlotLinear;
    b_delta = slots.b_valid && slots.b_kind == SlotDelta;
    b_end = slots.b_valid && slots.b_kind == SlotEnd;

    state.sample.step = a_step ? fields_q.step : step_q;
    state.sample.quality = a_quality ? fields_q.quality : quality_q;
    state.sample.slope = b_linear ? fields_q.b_delta : '0;
    state.sample.code = b_code;
    state.b_delta = fields_q.b_delta;
    state.c_delta = fields_q.c_delta;

    // literal samples are counted against the header with the group count
    counted = a_literal ? fields_q.literal_count : fields_q.run_count;
    total = samples_q + SampleTotalWidth'(counted);
    count_fault = (counted > MaxCount) || (total > SampleTotalWidth'(limits_q.sample_count));

    if (slots.a_fault == StatusNone) begin
      if (a_step && fields_q.step == '0) begin
        slots.a_fault = StatusZeroStep;
      end else if (a_literal && counted == '0) begin
        slots.a_fault = StatusZeroCount;
      end else if (a_literal && count_fault) begin
        slots.a_fault = StatusCountOverflow;
      end
    end
    if (slots.b_fault == StatusNone) begin
      if ((b_run || b_linear) && counted == '0) begin
        slots.b_fault = StatusZeroCount;
      end else if ((b_run || b_linear) && count_fault) begin
        slots.b_fault = StatusCountOverflow;
      end else if (b_end && samples_q < SampleTotalWidth'(limits_q.sample_count)) begin
        slots.b_fault = StatusSampleCount;
      end else if (b_end && slots.b_offset + OffsetWidth'(1) < limits_q.length) begin
        slots.b_fault = StatusTrailingBytes;
      end
    end
    state.slots = slots;

    if (b_run || b_linear || (b_code && slots.b_kind == SlotRepeat)) begin
      state.sample.count = SampleCountWidth'(fields_q.run_count);
    end else if (b_code) begin
      state.sample.count = SampleCountWidth'(1);
    end else if (b_delta) begin
      state.sample.count = slots.c_valid ? SampleCountWidth'(2) : SampleCountWidth'(1);
    end else begin
      state.sample.count = '0;
    end

    // a count above 65,535 has faulted and the product fits 48 bits, so the rows may wrap
    slope_wide = SlopeProductWidth'(signed'(fields_q.b_delta));
    for (int unsigned bit_index = 0; bit_index < SampleCountWidth; bit_index++) begin
      rows[bit_index] = fields_q.run_count[bit_index] ? slope_wide << bit_index : '0;
    end
    for (int unsigned group = 0; group < 4; group++) begin
      eight[2*group+:2] = compress(rows[4*group+:4]);
    end
    for (int unsigned group = 0; group < 2; group++) begin
      four[2*group+:2] = compress(eight[4*group+:4]);
    end
    state.slope_rows = compress(four);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_valid_q <= 1'b0;
      step_q <= '0;
      quality_q <= '0;
      samples_q <= '0;
    end else begin
      state_valid_q <= fields_valid_q && !flush;
      if (start_i) begin
        step_q <= TimeWidth'(1);
        quality_q <= block_i.quality_low;
        samples_q <= '0;
      end else if (fields_valid_q) begin
        step_q <= state.sample.step;
        quality_q <= state.sample.quality;
        if ((fields_q.slots.a_valid && fields_q.slots.a_kind inside {KindLiteral, KindXor}) ||
            (fields_q.slots.b_valid && fields_q.slots.b_kind inside {SlotRun, SlotLinear})) begin
          samples_q <= samples_q + SampleTotalWidth'(
              (fields_q.slots.a_valid && fields_q.slots.a_kind inside {KindLiteral, KindXor})
              ? fields_q.literal_count : fields_q.run_count);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fields_valid_q) begin
      state_q <= state;
    end
  end

  // count times slope, the running value's addend, and count times step as nibble by limb
  // partial products
  mcs_carry_select #(
    .Width  (SlopeProductWidth),
    .Segment(16)
  ) u_slope_sum (
    .a_i  (state_q.slope_rows[0]),
    .b_i  (state_q.slope_rows[1]),
    .sum_o(slope_product)
  );

  always_comb begin
    logic b_linear;

    b_linear = state_q.slots.b_valid && state_q.slots.b_kind == SlotLinear;
    partial.slots = state_q.slots;
    partial.sample = state_q.sample;
    partial.b_delta = state_q.b_delta;
    partial.slope_product = slope_product;
    partial.addend = state_q.slots.c_valid ? state_q.b_delta + state_q.c_delta
                   : b_linear ? slope_product[ValueWidth-1:0] : state_q.b_delta;
    for (int unsigned index = 0; index < Limbs; index++) begin
      for (int unsigned nibble = 0; nibble < Nibbles; nibble++) begin
        partial.partial[index][nibble] = 20'(state_q.sample.count[4*nibble+:4]) *
                                         20'(state_q.sample.step[16*index+:16]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_valid_q <= 1'b0;
    end else begin
      partial_valid_q <= state_valid_q && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_valid_q) begin
      partial_q <= partial;
    end
  end

  // running value, exact ends of a linear segment, and limb products
  mcs_carry_select #(
    .Width  (ExactWidth),
    .Segment(17)
  ) u_last (
    .a_i  (ExactWidth'(signed'(value_q))),
    .b_i  (ExactWidth'(signed'(partial_q.slope_product))),
    .sum_o(last)
  );

  always_comb begin
    logic [ValueWidth:0] first;
    logic b_linear;

    b_linear = partial_q.slots.b_valid && partial_q.slots.b_kind == SlotLinear;
    first = {value_q[ValueWidth-1], value_q} + {partial_q.b_delta[ValueWidth-1], partial_q.b_delta};

    value_next = partial_q.sample.code ? value_q ^ partial_q.b_delta : value_q + partial_q.addend;

    limb.slots = partial_q.slots;
    limb.sample = partial_q.sample;
    limb.values.b_value = partial_q.sample.code ? value_next : first[ValueWidth-1:0];
    limb.values.c_value = b_linear ? last[ValueWidth-1:0] : value_next;
    limb.values.crossing = 1'b0;
    limb.first_fits = !b_linear || (first[ValueWidth] == first[ValueWidth-1]);
    limb.last_fits = !b_linear || (last[ExactWidth-1:ValueWidth-1] == '0) ||
                     (last[ExactWidth-1:ValueWidth-1] == '1);
    for (int unsigned index = 0; index < Limbs; index++) begin
      limb.limb[index] = '0;
      for (int unsigned nibble = 0; nibble < Nibbles; nibble++) begin
        limb.limb[index] = limb.limb[index] + (32'(partial_q.partial[index][nibble]) << (4 * nibble));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
    end else if (start_i) begin
      value_q <= '0;
    end else if (partial_valid_q && partial_q.slots.b_valid && slot_samples(
        partial_q.slots.b_kind
      )) begin
      value_q <= value_next;
    end
  end

  mcs_lane_range #(
    .Limbs    (Limbs),
    .HalfWidth(HalfWidth),
    .sample_t (sample_t),
    .values_t (values_t),
    .limits_t (limits_t),
    .limb_t   (limb_t),
    .product_t(product_t)
  ) u_range (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (flush),
    .limits_i          (limits_q),
    .value_edge_i      (value_edge_i),
    .value_edge_valid_i(value_edge_valid_i),
    .limb_valid_i      (partial_valid_q),
    .limb_i            (limb),
    .limb_valid_o      (limb_valid_q),
    .split_valid_o     (split_valid_q),
    .product_valid_o   (product_valid_q),
    .product_o         (product_q)
  );

  // running timestamp, carried from group to group as a lower half here and an upper half
  // in the order stage, where it takes the carry of the lower half a cycle later
  assign product_time = product_q.product;
  assign time_end_low = {1'b0, time_low_q} + {1'b0, product_time[HalfWidth-1:0]};

  // The last sample lies one step before the end, so the step is added as its complement and
  // a one, which takes the free low bit of the carry row. The lower half can carry two.
  assign step_low_inverse = ~product_q.sample.step[HalfWidth-1:0];
  assign last_sum_row = {2'b00, time_low_q ^ product_time[HalfWidth-1:0] ^ step_low_inverse};
  assign last_majority = (time_low_q & product_time[HalfWidth-1:0]) |
                         (time_low_q & step_low_inverse) |
                         (product_time[HalfWidth-1:0] & step_low_inverse);
  assign last_carry_row = {1'b0, last_majority, 1'b1};

  mcs_carry_select #(
    .Width  (HalfWidth + 2),
    .Segment(12)
  ) u_last_low (
    .a_i  (last_sum_row),
    .b_i  (last_carry_row),
    .sum_o(time_last_low)
  );

  always_comb begin
    timed.slots = product_q.slots;
    timed.sample = product_q.sample;
    timed.values = product_q.values;
    timed.start_low = time_low_q;
    timed.end_carry = time_end_low[HalfWidth];
    timed.last_low = time_last_low[HalfWidth-1:0];
    timed.last_carry = time_last_low[HalfWidth+1:HalfWidth];
    timed.product_high = product_time[TimeWidth-1:HalfWidth];
    timed.total_overflow = product_q.product_overflow;
    timed.bound_high = product_q.bound[TimeWidth:HalfWidth];
    timed.end_low_reaches = time_end_low[HalfWidth-1:0] >= product_q.bound[HalfWidth-1:0];
    timed.start_low_passes = time_low_q > ~product_q.sample.step[HalfWidth-1:0];
    timed.start_low_reaches = time_low_q >= limits_q.next_base[HalfWidth-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timed_valid_q <= 1'b0;
      time_low_q <= '0;
    end else begin
      timed_valid_q <= product_valid_q && !flush;
      if (start_i) begin
        time_low_q <= block_i.base_time[HalfWidth-1:0];
      end else if (product_valid_q) begin
        time_low_q <= time_end_low[HalfWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_valid_q) begin
      timed_q <= timed;
    end
  end

  // time order, with the upper timestamp half
  always_comb begin
    logic first_late;
    logic total_late;
    logic b_samples;
    logic [HalfWidth:0] end_high;
    logic [HalfWidth-1:0] step_inverse;
    logic [HalfWidth-1:0] next_high;
    logic [HalfWidth-1:0] last_high;
    logic end_reaches;
    logic start_passes;
    logic start_reaches;

    end_high = {1'b0, time_high_q} + {1'b0, timed_q.product_high}
               + (HalfWidth + 1)'(timed_q.end_carry);
    last_high = time_high_q + timed_q.product_high + ~timed_q.sample.step[TimeWidth-1:HalfWidth] +
                HalfWidth'(timed_q.last_carry);
    step_inverse = ~timed_q.sample.step[TimeWidth-1:HalfWidth];
    next_high = limits_q.next_base[TimeWidth-1:HalfWidth];
    end_reaches = (end_high > timed_q.bound_high) ||
                  (end_high == timed_q.bound_high && timed_q.end_low_reaches);
    start_passes = (time_high_q > step_inverse) ||
                   (time_high_q == step_inverse && timed_q.start_low_passes);
    start_reaches = (time_high_q > next_high) ||
                    (time_high_q == next_high && timed_q.start_low_reaches);

    b_samples = timed_q.slots.b_valid && slot_samples(timed_q.slots.b_kind);
    total_late = timed_q.total_overflow || end_high[HalfWidth] ||
                 (limits_q.next_valid && end_reaches);

    // the first of two literal samples ends one step after its start, which is compared
    // without forming that sum: t + step passes 2^64 - 1 exactly when t > ~step
    first_late = start_passes || (limits_q.next_valid && start_reaches);
    time_end_high = end_high[HalfWidth-1:0];

    ordered.slots = timed_q.slots;
    if (b_samples && ordered.slots.b_fault == StatusNone &&
        (timed_q.slots.c_valid ? first_late : total_late)) begin
      ordered.slots.b_fault = StatusTimeOrder;
    end
    if (timed_q.slots.c_valid && ordered.slots.c_fault == StatusNone && total_late) begin
      ordered.slots.c_fault = StatusTimeOrder;
    end
    ordered.sample = timed_q.sample;
    ordered.values = timed_q.values;
    ordered.time_start = {time_high_q, timed_q.start_low};
    ordered.time_last = {last_high, timed_q.last_low};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_high_q <= '0;
    end else if (start_i) begin
      time_high_q <= block_i.base_time[TimeWidth-1:HalfWidth];
    end else if (timed_valid_q) begin
      time_high_q <= time_end_high;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ordered_valid_q <= 1'b0;
    end else begin
      ordered_valid_q <= timed_valid_q && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (timed_valid_q) begin
      ordered_q <= ordered;
    end
  end

  // first fault in element order, element out
  always_comb begin
    logic b_samples;
    status_e status;
    logic [OffsetWidth-1:0] offset;
    logic found;

    b_samples = ordered_q.slots.b_valid && slot_samples(ordered_q.slots.b_kind);
    found = 1'b1;
    status = StatusNone;
    offset = '0;
    if (ordered_q.slots.a_valid && ordered_q.slots.a_fault != StatusNone) begin
      status = ordered_q.slots.a_fault;
      offset = ordered_q.slots.a_offset;
    end else if (ordered_q.slots.b_valid && ordered_q.slots.b_fault != StatusNone) begin
      status = ordered_q.slots.b_fault;
      offset = ordered_q.slots.b_offset;
    end else if (ordered_q.slots.c_valid && ordered_q.slots.c_fault != StatusNone) begin
      status = ordered_q.slots.c_fault;
      offset = ordered_q.slots.c_offset;
    end else if (ordered_q.slots.b_valid && ordered_q.slots.b_kind == SlotEnd) begin
      status = StatusOk;
    end else begin
      found = 1'b0;
    end
    if (status == StatusPayloadReadError) begin
      offset = ordered_q.slots.bad_offset;
    end else if (status == StatusTrailingBytes) begin
      offset = ordered_q.slots.b_offset + OffsetWidth'(1);
    end

    outcome_found = ordered_valid_q && !outcome_q && found;
    found_status = status;
    found_offset = offset;

    elem_valid_o = ordered_valid_q && !outcome_q && b_samples && ordered_q.slots.b_fault == StatusNone &&
                   !(ordered_q.slots.a_valid && ordered_q.slots.a_fault != StatusNone);
    elem_o = '0;
    elem_o.kind = (ordered_q.slots.b_kind inside {SlotRun, SlotRepeat}) ? ElemRun
                : (ordered_q.slots.b_kind == SlotLinear) ? ElemLinear : ElemSamples;
    elem_o.count = ordered_q.sample.count;
    elem_last_o = ordered_q.time_last;
    if (ordered_q.slots.b_kind == SlotDelta && !(ordered_q.slots.c_valid && ordered_q.slots.c_fault == StatusNone)) begin
      elem_o.count = SampleCountWidth'(1);
      elem_last_o  = ordered_q.time_start;
    end
    elem_o.value0 = ordered_q.values.b_value;
    elem_o.value1 = ordered_q.values.c_value;
    elem_o.slope = ordered_q.sample.slope;
    elem_o.crossing = ordered_q.values.crossing;
    elem_o.time_start = ordered_q.time_start;
    elem_o.step = ordered_q.sample.step;
    elem_o.quality = ordered_q.sample.quality;
    elem_o.status = StatusNone;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_q <= 1'b0;
      outcome_status_q <= StatusNone;
      outcome_offset_q <= '0;
    end else if (start_i) begin
      outcome_q <= 1'b0;
      outcome_status_q <= StatusNone;
      outcome_offset_q <= '0;
    end else if (outcome_found && !halt_i) begin
      outcome_q <= 1'b1;
      outcome_status_q <= found_status;
      outcome_offset_q <= found_offset;
    end
  end

  assign unused_fields = ^{block_i.index, block_i.status, block_i.seq, block_i.payload_addr,
                           block_i.block_crc, block_i.header_state, block_i.bucket_pos,
                           block_i.bucket_edge, block_i.payload_length, ordered_q.slots.a_kind,
                           block_i.next_trusted, block_i.first_window, block_i.window_count};

  assign outcome_valid_o = outcome_q;
  assign outcome_status_o = outcome_status_q;
  assign outcome_offset_o = outcome_offset_q;
  assign in_flight_o = 4'(group_valid_i) + 4'(aligned_valid) + 4'(fields_valid_q) +
                       4'(state_valid_q) + 4'(partial_valid_q) + 4'(limb_valid_q) +
                       4'(split_valid_q) + 4'(product_valid_q) + 4'(timed_valid_q) +
                       4'(ordered_valid_q);

  // nothing leaves after the outcome, and slots stay in order
  no_element_after_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outcome_q |-> !elem_valid_o);

  slot_c_needs_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ordered_valid_q && ordered_q.slots.c_valid |-> ordered_q.slots.b_valid &&
                                                 ordered_q.slots.b_kind == SlotDelta);

  // linear elements: the last value lies count - 1 slopes past the first, and only they
  // carry a slope or a crossing mark
  linear_ends_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_o && elem_o.kind == ElemLinear |->
    elem_o.value1 == elem_o.value0 + ValueWidth'(elem_o.count - 1'b1) * elem_o.slope);

  linear_has_samples :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_o && elem_o.kind == ElemLinear |-> elem_o.count != '0 && limits_q.value_int);

  crossing_only_linear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_o && elem_o.kind != ElemLinear |-> !elem_o.crossing && elem_o.slope == '0);

  crossing_needs_slope :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_o && elem_o.crossing |-> elem_o.value0 != elem_o.value1);

  linear_inside_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_o && elem_o.kind == ElemLinear |->
    value_key(
    1'b1, elem_o.value0
  ) >= limits_q.low_key && value_key(
    1'b1, elem_o.value0
  ) <= limits_q.high_key && value_key(
    1'b1, elem_o.value1
  ) >= limits_q.low_key && value_key(
    1'b1, elem_o.value1
  ) <= limits_q.high_key);

  groups_stop_at_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outcome_q && !start_i |=> outcome_q);

endmodule
