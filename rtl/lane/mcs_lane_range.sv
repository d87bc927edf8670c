module mcs_lane_range
  import mcs_pkg::*;
  import mcs_lane_pkg::*;
#(
  parameter int unsigned Limbs = TimeWidth / 16,
  parameter int unsigned HalfWidth = TimeWidth / 2,
  parameter type sample_t = logic,
  parameter type values_t = logic,
  parameter type limits_t = logic,
  parameter type limb_t = logic,
  parameter type product_t = logic
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            flush_i,
  input  limits_t                         limits_i,
  input  value_edge_t [MaxValueEdges-1:0] value_edge_i,
  input  logic        [MaxValueEdges-1:0] value_edge_valid_i,
  input  logic                            limb_valid_i,
  input  limb_t                           limb_i,
  output logic                            limb_valid_o,
  output logic                            split_valid_o,
  output logic                            product_valid_o,
  output product_t                        product_o
);

  localparam int unsigned LowWidth = 48;
  localparam int unsigned HighWidth = WideWidth - LowWidth;

  typedef struct packed {
    slots_t slots;
    sample_t sample;
    values_t values;
    logic [MaxValueEdges-1:0] edge_hit;
    logic [LowWidth-1:0] low;
    logic carry;
    logic [HighWidth-1:0] even_high;
    logic [HighWidth-1:0] odd_high;
    logic [HalfWidth-1:0] bound_low;
    logic bound_carry;
  } split_t;

  limits_t limits_q;
  logic unused_limits;
  logic limb_valid_q;
  limb_t limb_q;
  logic split_valid_q;
  split_t split_q;
  split_t split;
  logic product_valid_q;
  product_t product_q;
  product_t product;

  // block limits arrive already registered in the decode stage
  assign limits_q = limits_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limb_valid_q <= 1'b0;
    end else begin
      limb_valid_q <= limb_valid_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (limb_valid_i) begin
      limb_q <= limb_i;
    end
  end

  // range checks, value edges inside a linear segment, and count times step, lower bits first
  always_comb begin
    logic [WideWidth-1:0] even;
    logic [WideWidth-1:0] odd;
    logic [ValueWidth-1:0] low_key;
    logic [ValueWidth-1:0] high_key;
    logic [ValueWidth-1:0] b_key;
    logic [ValueWidth-1:0] c_key;
    logic b_linear;
    logic b_outside;
    logic c_outside;
    logic quality_fault;
    logic rising;
    value_edge_t lower;
    value_edge_t upper;
    slots_t slots;

    slots = limb_q.slots;
    low_key = limits_q.low_key;
    high_key = limits_q.high_key;
    b_key = value_key(limits_q.value_int, limb_q.values.b_value);
    c_key = value_key(limits_q.value_int, limb_q.values.c_value);
    b_linear = slots.b_valid && slots.b_kind == SlotLinear;
    b_outside = b_key < low_key || b_key > high_key || !limb_q.first_fits;
    c_outside = c_key < low_key || c_key > high_key || !limb_q.last_fits;
    quality_fault = (limb_q.sample.quality < limits_q.quality_low) ||
                    (limb_q.sample.quality > limits_q.quality_high);

    // a linear segment is checked at both ends, which covers every sample between them
    if (slots.b_fault == StatusNone && slots.b_valid && slot_samples(slots.b_kind)) begin
      if (b_outside || (b_linear && c_outside)) begin
        slots.b_fault = StatusValueRange;
      end else if (quality_fault) begin
        slots.b_fault = StatusQualityRange;
      end
    end
    if (slots.c_valid && slots.c_fault == StatusNone) begin
      if (c_outside) begin
        slots.c_fault = StatusValueRange;
      end else if (quality_fault) begin
        slots.c_fault = StatusQualityRange;
      end
    end

    // the segment rises with a positive slope, and a zero slope has no edge inside
    rising = !limb_q.sample.slope[ValueWidth-1];
    lower  = value_edge_t'(signed'(rising ? limb_q.values.b_value : limb_q.values.c_value));
    upper  = value_edge_t'(signed'(rising ? limb_q.values.c_value : limb_q.values.b_value));
    for (int unsigned index = 0; index < MaxValueEdges; index++) begin
      split.edge_hit[index] = b_linear && value_edge_valid_i[index] &&
                              lower < value_edge_i[index] && value_edge_i[index] <= upper;
    end

    // even limbs do not overlap each other, nor do odd ones, so two operands are left
    even = '0;
    odd  = '0;
    for (int unsigned index = 0; index < Limbs; index += 2) begin
      even = even | (WideWidth'(limb_q.limb[index]) << (16 * index));
    end
    for (int unsigned index = 1; index < Limbs; index += 2) begin
      odd = odd | (WideWidth'(limb_q.limb[index]) << (16 * index));
    end

    split.slots = slots;
    split.sample = limb_q.sample;
    split.values = limb_q.values;
    {split.carry, split.low} = {1'b0, even[LowWidth-1:0]} + {1'b0, odd[LowWidth-1:0]};
    split.even_high = even[WideWidth-1:LowWidth];
    split.odd_high = odd[WideWidth-1:LowWidth];
    {split.bound_carry, split.bound_low} = {1'b0, limits_q.next_base[HalfWidth-1:0]} +
                                           {1'b0, limb_q.sample.step[HalfWidth-1:0]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
    end else begin
      split_valid_q <= limb_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (limb_valid_q) begin
      split_q <= split;
    end
  end

  // upper bits of both sums, and the crossing mark
  always_comb begin
    logic [HighWidth-1:0] high;
    logic [  HalfWidth:0] bound_high;

    high = split_q.even_high + split_q.odd_high + HighWidth'(split_q.carry);
    bound_high = {1'b0, limits_q.next_base[TimeWidth-1:HalfWidth]} +
                 {1'b0, split_q.sample.step[TimeWidth-1:HalfWidth]} +
                 (HalfWidth + 1)'(split_q.bound_carry);

    product.slots = split_q.slots;
    product.sample = split_q.sample;
    product.values = split_q.values;
    product.values.crossing = |split_q.edge_hit;
    product.product = {high[TimeWidth-LowWidth-1:0], split_q.low};
    product.product_overflow = high[HighWidth-1:TimeWidth-LowWidth] != '0;
    product.bound = {bound_high, split_q.bound_low};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= split_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (split_valid_q) begin
      product_q <= product;
    end
  end

  assign unused_limits = ^{limits_q.sample_count, limits_q.next_valid, limits_q.length};

  assign limb_valid_o = limb_valid_q;
  assign split_valid_o = split_valid_q;
  assign product_valid_o = product_valid_q;
  assign product_o = product_q;

  // range checks only add faults, and only a linear segment crosses an edge
  earlier_b_fault_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    limb_valid_q && limb_q.slots.b_fault != StatusNone |=>
    split_q.slots.b_fault == $past(
    limb_q.slots.b_fault
  ));

  earlier_c_fault_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    limb_valid_q && limb_q.slots.c_fault != StatusNone |=>
    split_q.slots.c_fault == $past(
    limb_q.slots.c_fault
  ));

  crossing_needs_linear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    product_valid_q && product_q.values.crossing |->
    product_q.slots.b_valid && product_q.slots.b_kind == SlotLinear);

endmodule
