module mcs_lane_decode
  import mcs_pkg::*;
  import mcs_lane_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   start_i,
  input  logic                   halt_i,
  input  block_t                 block_i,
  input  logic                   value_int_i,
  input  logic                   group_valid_i,
  input  group_t                 group_i,
  output logic                   elem_valid_o,
  output elem_t                  elem_o,
  output logic                   outcome_valid_o,
  output status_e                outcome_status_o,
  output logic [OffsetWidth-1:0] outcome_offset_o,
  output logic [2:0]             in_flight_o
);

  localparam int unsigned SampleTotalWidth = LiteralCountWidth + 1;
  localparam int unsigned ProductWidth = TimeWidth + SampleCountWidth;
  localparam int unsigned Limbs = TimeWidth / 16;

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
    logic [ValueWidth-1:0] run_delta;
    logic [LiteralCountWidth-1:0] run_count;
    logic [ValueWidth-1:0] b_delta;
    logic [ValueWidth-1:0] bc_delta;
  } fields_t;

  typedef struct packed {
    slots_t slots;
    logic [ValueWidth-1:0] b_value;
    logic [ValueWidth-1:0] c_value;
    logic [QualityWidth-1:0] quality;
    logic [TimeWidth-1:0] step;
    logic [SampleCountWidth-1:0] count;
    logic [Limbs-1:0][31:0] partial;
  } state_t;

  typedef struct packed {
    slots_t slots;
    logic [ValueWidth-1:0] b_value;
    logic [ValueWidth-1:0] c_value;
    logic [QualityWidth-1:0] quality;
    logic [TimeWidth-1:0] step;
    logic [SampleCountWidth-1:0] count;
    logic [TimeWidth-1:0] product;
    logic product_overflow;
    logic [TimeWidth:0] bound;
  } product_t;

  typedef struct packed {
    slots_t slots;
    logic [ValueWidth-1:0] b_value;
    logic [ValueWidth-1:0] c_value;
    logic [QualityWidth-1:0] quality;
    logic [TimeWidth-1:0] step;
    logic [SampleCountWidth-1:0] count;
    logic [TimeWidth-1:0] time_start;
    logic [TimeWidth:0] first_end;
    logic [TimeWidth:0] total_end;
    logic total_overflow;
    logic [TimeWidth:0] bound;
  } timed_t;

  logic unused_fields;
  logic flush;
  logic outcome_found;
  status_e found_status;
  logic [OffsetWidth-1:0] found_offset;
  logic outcome_q;
  status_e outcome_status_q;
  logic [OffsetWidth-1:0] outcome_offset_q;

  logic fields_valid_q;
  fields_t fields_q;
  fields_t fields;
  logic state_valid_q;
  state_t state_q;
  state_t state;
  logic product_valid_q;
  product_t product_q;
  product_t product;
  logic timed_valid_q;
  timed_t timed_q;
  timed_t timed;

  logic [ValueWidth-1:0] value_q;
  logic [TimeWidth-1:0] step_q;
  logic [QualityWidth-1:0] quality_q;
  logic [SampleTotalWidth-1:0] samples_q;
  logic [TimeWidth-1:0] time_q;

  assign flush = start_i || halt_i;

  // extract the fields of each slot from the slice
  always_comb begin
    logic [StepMaxBytes-1:0][7:0] a_bytes;
    logic [StepMaxBytes-1:0][7:0] b_bytes;
    logic [StepMaxBytes-1:0][7:0] b_tail;
    logic [StepMaxBytes-1:0][7:0] c_bytes;
    logic [StepMaxBytes-1:0][7:0] count_bytes;
    logic [SliceBytes+StepMaxBytes-1:0][7:0] padded;
    logic [3:0] run_delta_length;
    logic [ValueWidth-1:0] c_delta;

    padded = {(StepMaxBytes * 8)'(0), group_i.slice};
    a_bytes = padded[1+:StepMaxBytes];
    b_bytes = padded[group_i.b_start+:StepMaxBytes];
    c_bytes = padded[group_i.c_start+:StepMaxBytes];
    b_tail = padded[group_i.b_start+5'd1+:StepMaxBytes];
    run_delta_length = varint_extent(b_tail, DeltaMaxBytes, DeltaLastMax).length;
    count_bytes = padded[group_i.b_start+5'd1+5'(run_delta_length)+:StepMaxBytes];

    fields.slots.a_valid = group_i.a_valid;
    fields.slots.a_kind = group_i.a_kind;
    fields.slots.a_fault = group_i.a_fault;
    fields.slots.b_valid = group_i.b_valid;
    fields.slots.b_kind = group_i.b_kind;
    fields.slots.b_fault = group_i.b_fault;
    fields.slots.c_valid = group_i.c_valid;
    fields.slots.c_fault = group_i.c_fault;
    fields.slots.a_offset = group_i.offset;
    fields.slots.b_offset = group_i.offset + OffsetWidth'(group_i.b_start);
    fields.slots.c_offset = group_i.offset + OffsetWidth'(group_i.c_start);
    fields.slots.bad_offset = group_i.bad_offset;

    fields.step = varint_value(a_bytes, StepMaxBytes);
    fields.quality = a_bytes[0];
    fields.literal_count = LiteralCountWidth'(varint_value(a_bytes, CountMaxBytes));
    fields.run_delta = unzigzag(ValueWidth'(varint_value(b_tail, DeltaMaxBytes)));
    fields.run_count = LiteralCountWidth'(varint_value(count_bytes, CountMaxBytes));
    fields.b_delta = unzigzag(ValueWidth'(varint_value(b_bytes, DeltaMaxBytes)));
    c_delta = unzigzag(ValueWidth'(varint_value(c_bytes, DeltaMaxBytes)));
    fields.bc_delta = fields.b_delta + c_delta;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_valid_q <= 1'b0;
    end else begin
      fields_valid_q <= group_valid_i && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_valid_i) begin
      fields_q <= fields;
    end
  end

  // running value, step, quality and sample count
  always_comb begin
    logic a_step;
    logic a_quality;
    logic a_literal;
    logic b_run;
    logic b_delta;
    logic b_end;
    logic [LiteralCountWidth-1:0] counted;
    logic [SampleTotalWidth-1:0] total;
    logic count_fault;
    slots_t slots;

    slots = fields_q.slots;
    a_step = slots.a_valid && slots.a_kind == KindStep;
    a_quality = slots.a_valid && slots.a_kind == KindQuality;
    a_literal = slots.a_valid && slots.a_kind == KindLiteral;
    b_run = slots.b_valid && slots.b_kind == SlotRun;
    b_delta = slots.b_valid && slots.b_kind == SlotDelta;
    b_end = slots.b_valid && slots.b_kind == SlotEnd;

    state.step = a_step ? fields_q.step : step_q;
    state.quality = a_quality ? fields_q.quality : quality_q;
    state.b_value = value_q + (b_run ? fields_q.run_delta : fields_q.b_delta);
    state.c_value = value_q + fields_q.bc_delta;

    // literal samples are counted against the header with the group count
    counted = a_literal ? fields_q.literal_count : fields_q.run_count;
    total = samples_q + SampleTotalWidth'(counted);
    count_fault = (counted > MaxCount) || (total > SampleTotalWidth'(block_i.sample_count));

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
      if (b_run && counted == '0) begin
        slots.b_fault = StatusZeroCount;
      end else if (b_run && count_fault) begin
        slots.b_fault = StatusCountOverflow;
      end else if (b_end && samples_q < SampleTotalWidth'(block_i.sample_count)) begin
        slots.b_fault = StatusSampleCount;
      end else if (b_end && slots.b_offset + OffsetWidth'(1) < block_i.payload_length) begin
        slots.b_fault = StatusTrailingBytes;
      end
    end
    state.slots = slots;

    if (b_run) begin
      state.count = SampleCountWidth'(fields_q.run_count);
    end else if (b_delta) begin
      state.count = slots.c_valid ? SampleCountWidth'(2) : SampleCountWidth'(1);
    end else begin
      state.count = '0;
    end

    // count times step in 16-bit limbs, summed in the next stage
    for (int unsigned limb = 0; limb < Limbs; limb++) begin
      state.partial[limb] = 32'(state.count) * 32'(state.step[16*limb+:16]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_valid_q <= 1'b0;
      value_q <= '0;
      step_q <= '0;
      quality_q <= '0;
      samples_q <= '0;
    end else begin
      state_valid_q <= fields_valid_q && !flush;
      if (start_i) begin
        value_q <= '0;
        step_q <= TimeWidth'(1);
        quality_q <= block_i.quality_low;
        samples_q <= '0;
      end else if (fields_valid_q) begin
        step_q <= state.step;
        quality_q <= state.quality;
        if (fields_q.slots.c_valid) begin
          value_q <= state.c_value;
        end else if (fields_q.slots.b_valid && fields_q.slots.b_kind inside {SlotRun, SlotDelta}) begin
          value_q <= state.b_value;
        end
        if ((fields_q.slots.a_valid && fields_q.slots.a_kind == KindLiteral) ||
            (fields_q.slots.b_valid && fields_q.slots.b_kind == SlotRun)) begin
          samples_q <= samples_q + SampleTotalWidth'(
              (fields_q.slots.a_valid && fields_q.slots.a_kind == KindLiteral)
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

  // range checks, product and time bound
  always_comb begin
    logic [ValueWidth-1:0] low_key;
    logic [ValueWidth-1:0] high_key;
    logic [ValueWidth-1:0] b_key;
    logic [ValueWidth-1:0] c_key;
    logic samples;
    logic quality_fault;
    logic [ProductWidth-1:0] sum;
    slots_t slots;

    slots = state_q.slots;
    low_key = value_key(value_int_i, block_i.min_value);
    high_key = value_key(value_int_i, block_i.max_value);
    b_key = value_key(value_int_i, state_q.b_value);
    c_key = value_key(value_int_i, state_q.c_value);
    samples = slots.b_valid && slots.b_kind inside {SlotRun, SlotDelta};
    quality_fault = (state_q.quality < block_i.quality_low) ||
                    (state_q.quality > block_i.quality_high);

    if (slots.b_fault == StatusNone && samples) begin
      if (b_key < low_key || b_key > high_key) begin
        slots.b_fault = StatusValueRange;
      end else if (quality_fault) begin
        slots.b_fault = StatusQualityRange;
      end
    end
    if (slots.c_valid && slots.c_fault == StatusNone) begin
      if (c_key < low_key || c_key > high_key) begin
        slots.c_fault = StatusValueRange;
      end else if (quality_fault) begin
        slots.c_fault = StatusQualityRange;
      end
    end

    sum = '0;
    for (int unsigned limb = 0; limb < Limbs; limb++) begin
      sum = sum + (ProductWidth'(state_q.partial[limb]) << (16 * limb));
    end

    product.slots = slots;
    product.b_value = state_q.b_value;
    product.c_value = state_q.c_value;
    product.quality = state_q.quality;
    product.step = state_q.step;
    product.count = state_q.count;
    product.product = sum[TimeWidth-1:0];
    product.product_overflow = sum[ProductWidth-1:TimeWidth] != '0;
    product.bound = {1'b0, block_i.next_base} + {1'b0, state_q.step};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= state_valid_q && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_valid_q) begin
      product_q <= product;
    end
  end

  // running timestamp, the one 64-bit sum carried from group to group
  always_comb begin
    timed.slots = product_q.slots;
    timed.b_value = product_q.b_value;
    timed.c_value = product_q.c_value;
    timed.quality = product_q.quality;
    timed.step = product_q.step;
    timed.count = product_q.count;
    timed.time_start = time_q;
    timed.first_end = {1'b0, time_q} + {1'b0, product_q.step};
    timed.total_end = {1'b0, time_q} + {1'b0, product_q.product};
    timed.total_overflow = product_q.product_overflow;
    timed.bound = product_q.bound;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timed_valid_q <= 1'b0;
      time_q <= '0;
    end else begin
      timed_valid_q <= product_valid_q && !flush;
      if (start_i) begin
        time_q <= block_i.base_time;
      end else if (product_valid_q) begin
        time_q <= timed.total_end[TimeWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_valid_q) begin
      timed_q <= timed;
    end
  end

  // time order, first fault in element order, element out
  always_comb begin
    logic [TimeWidth:0] b_end_time;
    logic b_late;
    logic total_late;
    logic b_samples;
    status_e b_fault;
    status_e c_fault;
    status_e status;
    logic [OffsetWidth-1:0] offset;
    logic found;

    b_samples = timed_q.slots.b_valid && timed_q.slots.b_kind inside {SlotRun, SlotDelta};
    total_late = timed_q.total_overflow || timed_q.total_end[TimeWidth] ||
                 (block_i.next_valid && timed_q.total_end >= timed_q.bound);
    b_end_time = timed_q.slots.c_valid ? timed_q.first_end : timed_q.total_end;
    b_late = (!timed_q.slots.c_valid && timed_q.total_overflow) || b_end_time[TimeWidth] ||
             (block_i.next_valid && b_end_time >= timed_q.bound);

    b_fault = timed_q.slots.b_fault;
    if (b_samples && b_fault == StatusNone && b_late) begin
      b_fault = StatusTimeOrder;
    end
    c_fault = timed_q.slots.c_fault;
    if (timed_q.slots.c_valid && c_fault == StatusNone && total_late) begin
      c_fault = StatusTimeOrder;
    end

    found = 1'b1;
    status = StatusNone;
    offset = '0;
    if (timed_q.slots.a_valid && timed_q.slots.a_fault != StatusNone) begin
      status = timed_q.slots.a_fault;
      offset = timed_q.slots.a_offset;
    end else if (timed_q.slots.b_valid && b_fault != StatusNone) begin
      status = b_fault;
      offset = timed_q.slots.b_offset;
    end else if (timed_q.slots.c_valid && c_fault != StatusNone) begin
      status = c_fault;
      offset = timed_q.slots.c_offset;
    end else if (timed_q.slots.b_valid && timed_q.slots.b_kind == SlotEnd) begin
      status = StatusOk;
    end else begin
      found = 1'b0;
    end
    if (status inside {StatusPayloadReadError, StatusPayloadWindow}) begin
      offset = timed_q.slots.bad_offset;
    end else if (status == StatusTrailingBytes) begin
      offset = timed_q.slots.b_offset + OffsetWidth'(1);
    end

    outcome_found = timed_valid_q && !outcome_q && found;
    found_status = status;
    found_offset = offset;

    elem_valid_o = timed_valid_q && !outcome_q && b_samples && b_fault == StatusNone &&
                   !(timed_q.slots.a_valid && timed_q.slots.a_fault != StatusNone);
    elem_o = '0;
    elem_o.kind = (timed_q.slots.b_kind == SlotRun) ? ElemRun : ElemSamples;
    elem_o.count = timed_q.count;
    if (timed_q.slots.b_kind == SlotDelta && !(timed_q.slots.c_valid && c_fault == StatusNone)) begin
      elem_o.count = SampleCountWidth'(1);
    end
    elem_o.value0 = timed_q.b_value;
    elem_o.value1 = timed_q.c_value;
    elem_o.time_start = timed_q.time_start;
    elem_o.step = timed_q.step;
    elem_o.quality = timed_q.quality;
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
                           block_i.block_crc, block_i.header_state, block_i.start_bucket,
                           block_i.bucket_edge, timed_q.slots.a_kind};

  assign outcome_valid_o = outcome_q;
  assign outcome_status_o = outcome_status_q;
  assign outcome_offset_o = outcome_offset_q;
  assign in_flight_o = 3'(group_valid_i) + 3'(fields_valid_q) + 3'(state_valid_q) +
                       3'(product_valid_q) + 3'(timed_valid_q);

  // nothing leaves after the outcome, and slots stay in order
  no_element_after_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outcome_q |-> !elem_valid_o);

  slot_c_needs_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    timed_valid_q && timed_q.slots.c_valid |-> timed_q.slots.b_valid &&
                                             timed_q.slots.b_kind == SlotDelta);

  groups_stop_at_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outcome_q && !start_i |=> outcome_q);

endmodule
