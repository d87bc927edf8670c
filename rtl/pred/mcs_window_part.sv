module mcs_window_part
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
#(
  parameter  int unsigned TimeBits       = TimeWidth,
  parameter  int unsigned CountBits      = SampleCountWidth,
  parameter  int unsigned PlanDepth      = 16,
  parameter  int unsigned CutDepth       = 16,
  localparam int unsigned QuotientBits   = CountBits + CountBits % 2,
  localparam int unsigned PlanLevelWidth = $clog2(PlanDepth + 1)
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic                                 flush_i,
  input  value_edge_t     [ MaxValueEdges-1:0] value_edge_i,
  input  logic            [ MaxValueEdges-1:0] value_edge_valid_i,
  input  logic                                 rsp_valid_i,
  input  logic            [  QuotientBits-1:0] rsp_quotient_i,
  input  logic            [      TimeBits-1:0] rsp_remainder_i,
  input  logic            [      TimeBits-1:0] rsp_divisor_i,
  input  window_cut_tag_t                      rsp_tag_i,
  input  logic                                 plan_push_i,
  input  window_plan_t                         plan_i,
  output logic                                 plan_room_o,
  output logic            [PlanLevelWidth-1:0] plan_level_o,
  output logic                                 cut_pop_o,
  output logic                                 part_valid_o,
  output elem_t                                part_o,
  input  logic                                 part_ready_i
);

  localparam int unsigned IndexBits = CountBits + 1;
  localparam int unsigned CreditWidth = $clog2(CutDepth + 1);
  localparam int unsigned SlopeHalf = ValueWidth / 2;
  localparam int unsigned PlanBits = $bits(window_plan_t);
  localparam int unsigned PlanLowBits = PlanBits / 2;

  typedef logic [TimeBits-1:0] stamp_t;
  typedef logic [IndexBits-1:0] index_t;
  typedef logic [ValueWidth-1:0] value_t;
  typedef logic [MaxValueEdges-1:0] edge_mask_t;
  typedef logic [PlanLowBits-1:0] plan_low_t;
  typedef logic [PlanBits-PlanLowBits-1:0] plan_high_t;

  // k, the first sample of the part after the cut, from 1, with its timestamp, window bit and
  // the linear values on both sides
  typedef struct packed {
    logic close;
    index_t index;
    stamp_t time_at;
    logic in_window;
    value_t value_before;
    value_t value_at;
    edge_mask_t under_before;
    edge_mask_t under_at;
  } cut_t;

  stamp_t rsp_edge;
  stamp_t rsp_save;
  stamp_t rsp_carry;
  stamp_t rsp_time;
  logic [SlopeHalf-1:0] rsp_factor;

  logic p1_valid_q;
  logic p1_close_q;
  index_t p1_index_q;
  stamp_t p1_time_q;
  stamp_t p1_start_q;
  stamp_t p1_end_q;
  value_t p1_first_q;
  value_t p1_second_q;
  value_t p1_low_q;
  logic [SlopeHalf-1:0] p1_high_q;

  logic p2_valid_q;
  logic p2_close_q;
  index_t p2_index_q;
  stamp_t p2_time_q;
  logic p2_inside_q;
  value_t p2_before_q;
  value_t p2_at_q;
  cut_t p2_cut;

  logic cut_push_ready;
  logic cut_valid;
  cut_t cut;
  logic cut_pop;
  logic [CreditWidth-1:0] cut_level;

  logic plan_high_ready;
  logic plan_valid;
  logic plan_high_valid;
  plan_low_t plan_low;
  plan_high_t plan_high;
  window_plan_t plan;
  logic plan_pop;
  logic [PlanLevelWidth-1:0] plan_high_level;

  logic asm_open_q;
  index_t asm_index_q;
  stamp_t asm_time_q;
  value_t asm_value_q;
  logic asm_inside_q;
  edge_mask_t asm_under_q;
  index_t cur_index;
  stamp_t cur_time;
  value_t cur_value;
  logic cur_inside;
  edge_mask_t cur_under;
  logic plan_linear;
  logic rises;
  logic asm_emit;
  logic asm_load;
  logic asm_skip;

  // timestamp at the cut, edge + step - 1 - r, and the partial products of q times slope
  assign rsp_edge = rsp_tag_i.at_end ? rsp_tag_i.window.end_time[TimeBits-1:0] :
      rsp_tag_i.window.start_time[TimeBits-1:0];
  assign rsp_factor = SlopeHalf'(rsp_quotient_i);
  assign rsp_save = rsp_edge ^ rsp_divisor_i ^ ~rsp_remainder_i;
  assign rsp_carry = ((rsp_edge & rsp_divisor_i) | (rsp_edge & ~rsp_remainder_i) |
                      (rsp_divisor_i & ~rsp_remainder_i)) << 1;

  mcs_carry_select #(
    .Width  (TimeBits),
    .Segment(16)
  ) u_time (
    .a_i  (rsp_save),
    .b_i  (rsp_carry),
    .sum_o(rsp_time)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else if (flush_i) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= rsp_valid_i;
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      p1_close_q <= rsp_tag_i.close;
      p1_index_q <= index_t'(rsp_quotient_i) + index_t'(2);
      p1_time_q <= rsp_time;
      p1_start_q <= rsp_tag_i.window.start_time[TimeBits-1:0];
      p1_end_q <= rsp_tag_i.window.end_time[TimeBits-1:0];
      p1_first_q <= rsp_tag_i.first;
      p1_second_q <= rsp_tag_i.second;
      p1_low_q <= ValueWidth'(rsp_factor) * ValueWidth'(rsp_tag_i.slope[SlopeHalf-1:0]);
      p1_high_q <= rsp_factor * rsp_tag_i.slope[ValueWidth-1:SlopeHalf];
    end
  end

  // window bit of the sample at the cut, and the linear values on both sides of it
  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      p2_close_q <= p1_close_q;
      p2_index_q <= p1_index_q;
      p2_time_q <= p1_time_q;
      p2_inside_q <= (p1_start_q <= p1_time_q) && (p1_time_q < p1_end_q);
      p2_before_q <= p1_first_q + p1_low_q + {p1_high_q, SlopeHalf'(0)};
      p2_at_q <= p1_second_q + p1_low_q + {p1_high_q, SlopeHalf'(0)};
    end
  end

  assign p2_cut = '{
      close: p2_close_q,
      index: p2_index_q,
      time_at: p2_time_q,
      in_window: p2_inside_q,
      value_before: p2_before_q,
      value_at: p2_at_q,
      under_before: edges_above(p2_before_q, value_edge_i, value_edge_valid_i),
      under_at: edges_above(p2_at_q, value_edge_i, value_edge_valid_i)
    };

  // the walker issues a cut only with a credit free, so the fifo always has room
  mcs_fifo #(
    .data_t(cut_t),
    .Depth (CutDepth)
  ) u_cuts (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(p2_valid_q),
    .push_data_i (p2_cut),
    .push_ready_o(cut_push_ready),
    .pop_valid_o (cut_valid),
    .pop_data_o  (cut),
    .pop_ready_i (cut_pop),
    .level_o     (cut_level)
  );

  // plan queue in two halves, so that each stays in flops
  mcs_fifo #(
    .data_t(plan_low_t),
    .Depth (PlanDepth)
  ) u_plan_low (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(plan_push_i),
    .push_data_i (plan_i[PlanLowBits-1:0]),
    .push_ready_o(plan_room_o),
    .pop_valid_o (plan_valid),
    .pop_data_o  (plan_low),
    .pop_ready_i (plan_pop),
    .level_o     (plan_level_o)
  );

  mcs_fifo #(
    .data_t(plan_high_t),
    .Depth (PlanDepth)
  ) u_plan_high (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(plan_push_i),
    .push_data_i (plan_i[PlanBits-1:PlanLowBits]),
    .push_ready_o(plan_high_ready),
    .pop_valid_o (plan_high_valid),
    .pop_data_o  (plan_high),
    .pop_ready_i (plan_pop),
    .level_o     (plan_high_level)
  );

  assign plan = {plan_high, plan_low};

  // the open part runs from the last cut that rose, and a cut at the same index only brings the
  // window bit of the later edge
  assign cur_index = asm_open_q ? asm_index_q : index_t'(1);
  assign cur_time = asm_open_q ? asm_time_q : plan.elem.time_start[TimeBits-1:0];
  assign cur_value = asm_open_q ? asm_value_q : plan.elem.value0;
  assign cur_inside = asm_open_q ? asm_inside_q : plan.elem.in_window[0];
  assign cur_under = asm_open_q ? asm_under_q : plan.under_first;
  assign plan_linear = (plan.elem.kind == ElemLinear);
  assign rises = cut.index > cur_index;

  always_comb begin
    part_o = plan.elem;
    if (plan.cut) begin
      part_o.time_start = TimeWidth'(cur_time);
      part_o.in_window  = {2{cur_inside}};
      if (cut.close) begin
        part_o.count = SampleCountWidth'(index_t'(plan.elem.count[CountBits-1:0]) + index_t'(1) -
                                         cur_index);
      end else begin
        part_o.count = SampleCountWidth'(cut.index - cur_index);
      end
      if (plan_linear) begin
        part_o.value0   = cur_value;
        part_o.value1   = cut.close ? plan.elem.value1 : cut.value_before;
        part_o.crossing = |(cur_under ^ (cut.close ? plan.under_last : cut.under_before));
      end
    end
  end

  assign asm_emit = plan_valid && (!plan.cut || (cut_valid && (cut.close || rises)));
  assign asm_skip = plan_valid && plan.cut && cut_valid && !cut.close && !rises && !flush_i;
  assign part_valid_o = asm_emit && !flush_i;
  assign asm_load = part_valid_o && part_ready_i;
  assign cut_pop = asm_skip || (asm_load && plan.cut);
  assign plan_pop = asm_load && (!plan.cut || cut.close);
  assign cut_pop_o = cut_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_open_q <= 1'b0;
    end else if (flush_i) begin
      asm_open_q <= 1'b0;
    end else if (cut_pop) begin
      asm_open_q <= !cut.close;
    end
  end

  // a dropped cut holds the same sample as the open part, so loading it keeps the part's start
  always_ff @(posedge clk_i) begin
    if (cut_pop) begin
      asm_index_q  <= cut.index;
      asm_time_q   <= cut.time_at;
      asm_value_q  <= cut.value_at;
      asm_inside_q <= cut.in_window;
      asm_under_q  <= cut.under_at;
    end
  end

`ifndef SYNTHESIS
  logic [IndexBits:0] sent_q;
  stamp_t next_time_q;

  // samples of the open cut element already sent, and where its next part must start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      next_time_q <= '0;
    end else if (flush_i) begin
      sent_q <= '0;
    end else if (asm_load && plan.cut) begin
      sent_q <= cut.close ? '0 : sent_q + (IndexBits + 1)'(part_o.count);
      next_time_q <= stamp_t'(cur_time + stamp_t'(part_o.count) * plan.elem.step[TimeBits-1:0]);
    end
  end
`endif

  // queues
  cuts_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p2_valid_q |-> cut_push_ready);

  plan_halves_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    plan_high_valid == plan_valid && plan_high_level == plan_level_o &&
    plan_high_ready == plan_room_o);

  cuts_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_level <= CreditWidth'(CutDepth));

  // cuts never fall, stay inside their element and leave no empty part
  cuts_never_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cut_valid && plan_valid && plan.cut && !cut.close |-> cut.index >= cur_index &&
    cut.index <= index_t'(plan.elem.count[CountBits-1:0]));

  no_empty_part :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    part_valid_o && plan.cut |-> part_o.count != '0);

  dropped_cut_same_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    asm_skip |-> cut.time_at == cur_time && cut.value_at == cur_value);

  dropped_cut :
  cover property (@(posedge clk_i) disable iff (!rst_ni) asm_skip);

`ifndef SYNTHESIS
  parts_tile_element :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    asm_load && plan.cut && cut.close |->
    sent_q + (IndexBits + 1)'(part_o.count) == (IndexBits + 1)'(plan.elem.count[CountBits-1:0]));

  parts_continue :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    asm_load && plan.cut && sent_q != '0 |-> cur_time == next_time_q);

  part_time_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    asm_load && plan.cut |-> cur_time == stamp_t'(plan.elem.time_start[TimeBits-1:0] +
    stamp_t'(index_t'(cur_index - index_t'(1))) * plan.elem.step[TimeBits-1:0]));
`endif

endmodule
