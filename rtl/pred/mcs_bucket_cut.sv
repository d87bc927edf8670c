module mcs_bucket_cut
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  job_t                              job_i,
  input  logic                              job_start_i,
  input  logic                              flush_i,
  input  logic                              c_valid_i,
  input  elem_kind_e                        c_kind_i,
  input  logic       [       TimeWidth-1:0] c_time_start_i,
  input  logic       [BucketCountWidth-1:0] c_bucket_pos_i,
  input  logic       [ BucketEdgeWidth-1:0] c_bucket_edge_i,
  input  logic       [       TimeWidth-1:0] c_next_time_i,
  input  logic                              d_ready_i,
  input  logic                              d_valid_i,
  input  logic       [       TimeWidth-1:0] d_time_start_i,
  input  logic       [       TimeWidth-1:0] d_next_time_i,
  input  logic       [       TimeWidth-1:0] d_last_time_i,
  input  logic       [       TimeWidth-1:0] step_i,
  input  logic       [       TimeWidth-1:0] piece_time_i,
  input  logic       [       TimeWidth-1:0] piece_last_i,
  input  logic       [       TimeWidth-1:0] next_edge_i,
  input  logic                              term_cut_i,
  input  logic       [       TimeWidth-1:0] remainder_i,
  input  logic       [  SampleCountWidth:0] div_quotient_i,
  input  logic       [       TimeWidth-1:0] div_remainder_i,
  input  logic                              advance_i,
  input  logic                              piece_step_i,
  input  logic                              count_i,
  input  logic                              multiply_i,
  input  logic                              emit_i,
  input  logic                              reach_i,
  input  logic                              rate_wait_i,
  input  logic                              rate_set_i,
  input  logic                              bucket_i,
  input  logic                              bucket_take_i,
  output logic       [BucketCountWidth-1:0] pos_o,
  output logic       [       TimeWidth-1:0] edge_o,
  output logic       [       TimeWidth-1:0] width_o,
  output logic                              start_past_o,
  output logic                              second_past_o,
  output logic                              piece_past_o,
  output logic                              word_past_o,
  output logic                              last_past_o,
  output logic                              edge_first_o,
  output logic                              reach_o,
  output logic                              rate_hit_o,
  output logic       [SampleCountWidth-1:0] count_o,
  output logic       [       TimeWidth-1:0] start_o,
  output logic       [       TimeWidth-1:0] resume_time_o
);

  localparam int unsigned RateWidth = SampleCountWidth + 1;
  localparam int unsigned BackWidth = TimeWidth + 1;
  localparam int unsigned LoopSegment = 16;

  logic advance;

  // cursor
  logic first_pending_q;
  logic cursor_load;
  logic [BucketEdgeWidth-1:0] cursor_edge;
  logic [BucketEdgeWidth-1:0] cursor_next_edge;
  logic [TimeWidth-1:0] bucket_width;

  // edge and next-edge compares
  logic [BucketEdgeWidth-1:0] entry_edge;
  logic entry_start_past;
  logic entry_second_past;
  logic start_past;
  logic start_past_next;
  logic second_past;
  logic second_past_next;
  logic piece_past;
  logic piece_past_next;
  logic last_past;
  logic edge_first;
  logic reach_next;
  logic stepped_q;
  logic start_edge_q;
  logic start_next_q;
  logic second_edge_q;
  logic second_next_q;
  logic piece_edge_q;
  logic piece_next_q;
  logic reach_next_q;
  logic reach_q;

  // cuts by addition
  logic [TimeWidth-1:0] cut_edge_q;
  logic [TimeWidth-1:0] cut_offset_q;
  logic cut_offset_carry_q;
  logic rate_valid_q;
  logic [TimeWidth-1:0] rate_step_q;
  logic [RateWidth-1:0] rate_quotient_q;
  logic [TimeWidth-1:0] rate_remainder_q;
  logic [TimeWidth-1:0] rate_gap_q;
  logic [BackWidth-1:0] rate_back_q;
  logic [BackWidth-1:0] rate_negated_q;
  logic [TimeWidth-1:0] offset_less;
  logic offset_borrow;
  logic [TimeWidth-1:0] offset_less_q;
  logic offset_borrow_q;
  logic [BackWidth-1:0] offset_back;
  logic [BackWidth-1:0] offset_again;
  logic [TimeWidth-1:0] offset_gained;
  logic [SampleCountWidth-1:0] bucket_count;
  logic [TimeWidth-1:0] bucket_start;
  logic [TimeWidth-1:0] resume_time_q;
  logic [TimeWidth-1:0] gap_inverse;
  logic [BackWidth-1:0] back_inverse;
  logic [BackWidth-1:0] less_inverse;
  logic [BackWidth-1:0] negated_inverse;

  assign advance = advance_i && !flush_i;

  // cursor load per block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_pending_q <= 1'b1;
    end else if (flush_i) begin
      first_pending_q <= 1'b1;
    end else if (d_ready_i && c_valid_i) begin
      first_pending_q <= (c_kind_i == ElemEnd);
    end
  end

  assign cursor_load = d_ready_i && c_valid_i && first_pending_q && !flush_i;

  mcs_bucket_cursor u_cursor (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .job_i      (job_i),
    .job_start_i(job_start_i),
    .load_i     (cursor_load),
    .load_pos_i (c_bucket_pos_i),
    .load_edge_i(c_bucket_edge_i),
    .step_i     (advance),
    .pos_o      (pos_o),
    .edge_o     (cursor_edge),
    .next_edge_o(cursor_next_edge),
    .width_o    (bucket_width)
  );

  // edge compares
  assign entry_edge = first_pending_q ? c_bucket_edge_i : cursor_edge;
  assign entry_start_past = {1'b0, c_time_start_i} >= entry_edge;
  assign entry_second_past = {1'b0, c_next_time_i} >= entry_edge;
  assign start_past = {1'b0, d_time_start_i} >= cursor_edge;
  assign start_past_next = {1'b0, d_time_start_i} >= cursor_next_edge;
  assign second_past = {1'b0, d_next_time_i} >= cursor_edge;
  assign second_past_next = {1'b0, d_next_time_i} >= cursor_next_edge;
  assign piece_past = {1'b0, piece_time_i} >= cursor_edge;
  assign piece_past_next = {1'b0, piece_time_i} >= cursor_next_edge;
  assign last_past = {1'b0, piece_last_i} >= cursor_edge;
  assign edge_first = !term_cut_i || ({1'b0, next_edge_i} >= cursor_edge);
  assign reach_next = ({1'b0, piece_last_i} >= cursor_next_edge) &&
      (!term_cut_i || ({1'b0, next_edge_i} >= cursor_next_edge));

  // step compares are registered against both bounds so that no step waits on a 64-bit compare
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stepped_q <= 1'b0;
      start_edge_q <= 1'b0;
      start_next_q <= 1'b0;
      second_edge_q <= 1'b0;
      second_next_q <= 1'b0;
      piece_edge_q <= 1'b0;
      piece_next_q <= 1'b0;
      reach_next_q <= 1'b0;
    end else begin
      stepped_q <= advance;
      if (d_ready_i) begin
        start_edge_q  <= entry_start_past;
        start_next_q  <= entry_start_past;
        second_edge_q <= entry_second_past;
        second_next_q <= entry_second_past;
      end else begin
        start_edge_q  <= start_past;
        start_next_q  <= start_past_next;
        second_edge_q <= second_past;
        second_next_q <= second_past_next;
      end
      piece_edge_q <= piece_past;
      piece_next_q <= piece_past_next;
      reach_next_q <= reach_next;
    end
  end

  assign start_past_o = stepped_q ? start_next_q : start_edge_q;
  assign second_past_o = stepped_q ? second_next_q : second_edge_q;
  assign piece_past_o = stepped_q ? piece_next_q : piece_edge_q;
  // reach after a step
  assign reach_q = !stepped_q || reach_next_q;

  // word end compare
  assign word_past_o = {1'b0, d_last_time_i} >= cursor_edge;
  assign last_past_o = last_past;
  assign edge_first_o = edge_first;
  assign reach_o = reach_q;

  // buckets of q or q + 1 samples
  assign rate_hit_o = rate_valid_q && (rate_step_q == step_i);
  mcs_carry_select #(
    .Width  (BackWidth),
    .Segment(LoopSegment)
  ) u_offset_less (
    .a_i  (~{1'b0, cut_offset_q}),
    .b_i  ({1'b0, rate_remainder_q}),
    .sum_o(less_inverse)
  );

  assign {offset_borrow, offset_less} = ~less_inverse;
  assign bucket_count = offset_borrow_q ? SampleCountWidth'(rate_quotient_q + 1'b1) :
      SampleCountWidth'(rate_quotient_q);

  // next offset and its remainder compare
  // the bucket loop uses carry-select adders because a 65-bit ripple add takes the whole cycle
  mcs_carry_select #(
    .Width  (BackWidth),
    .Segment(LoopSegment)
  ) u_offset_back (
    .a_i  ({1'b0, cut_offset_q}),
    .b_i  (rate_back_q),
    .sum_o(offset_back)
  );

  mcs_carry_select #(
    .Width  (BackWidth),
    .Segment(LoopSegment)
  ) u_offset_again (
    .a_i  ({1'b0, offset_less_q}),
    .b_i  (rate_negated_q),
    .sum_o(offset_again)
  );

  mcs_carry_select #(
    .Width  (TimeWidth),
    .Segment(LoopSegment)
  ) u_offset_gain (
    .a_i  (cut_offset_q),
    .b_i  (rate_gap_q),
    .sum_o(offset_gained)
  );

  // bucket start
  mcs_carry_select #(
    .Width  (TimeWidth),
    .Segment(LoopSegment)
  ) u_bucket_start (
    .a_i  (cut_edge_q),
    .b_i  (cut_offset_q),
    .sum_o(bucket_start)
  );

  // rate differences are formed as ~(~a + b), which is a - b without a carry in
  mcs_carry_select #(
    .Width  (BackWidth),
    .Segment(LoopSegment)
  ) u_rate_negated (
    .a_i  ('1),
    .b_i  ({1'b0, rate_remainder_q}),
    .sum_o(negated_inverse)
  );

  mcs_carry_select #(
    .Width  (TimeWidth),
    .Segment(LoopSegment)
  ) u_rate_gap (
    .a_i  (~rate_step_q),
    .b_i  (rate_remainder_q),
    .sum_o(gap_inverse)
  );

  mcs_carry_select #(
    .Width  (BackWidth),
    .Segment(LoopSegment)
  ) u_rate_back (
    .a_i  (~{1'b0, rate_step_q}),
    .b_i  ({rate_remainder_q, 1'b0}),
    .sum_o(back_inverse)
  );

  // rate for a repeated step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_valid_q <= 1'b0;
    end else if (job_start_i) begin
      rate_valid_q <= 1'b0;
    end else if (rate_set_i && !flush_i) begin
      rate_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    // first offset past the edge
    if (count_i) begin
      {cut_offset_carry_q, cut_offset_q[TimeHalf-1:0]} <= {1'b0, step_i[TimeHalf-1:0]} +
          {1'b0, ~remainder_i[TimeHalf-1:0]};
    end
    if (multiply_i) begin
      cut_offset_q[TimeWidth-1:TimeHalf] <= step_i[TimeWidth-1:TimeHalf] +
          ~remainder_i[TimeWidth-1:TimeHalf] + TimeHalf'(cut_offset_carry_q);
    end
    if (emit_i) begin
      cut_edge_q <= cursor_edge[TimeWidth-1:0];
    end
    if (reach_i) begin
      {offset_borrow_q, offset_less_q} <= {offset_borrow, offset_less};
    end
    if (rate_wait_i) begin
      rate_step_q <= step_i;
      rate_quotient_q <= div_quotient_i;
      rate_remainder_q <= div_remainder_i;
    end
    if (rate_set_i) begin
      rate_gap_q <= ~gap_inverse;
      rate_back_q <= ~back_inverse;
      rate_negated_q <= ~negated_inverse;
      {offset_borrow_q, offset_less_q} <= {offset_borrow, offset_less};
    end
    if (bucket_i) begin
      if (reach_q) begin
        if (bucket_take_i) begin
          cut_edge_q <= cursor_edge[TimeWidth-1:0];
          if (offset_borrow_q) begin
            cut_offset_q <= offset_gained;
            {offset_borrow_q, offset_less_q} <= offset_back;
          end else begin
            cut_offset_q <= offset_less_q;
            {offset_borrow_q, offset_less_q} <= offset_again;
          end
        end
      end else begin
        resume_time_q <= bucket_start;
      end
    end
  end

  // the top bit of the bound is dropped because cuts are made only below 2^64
  assign edge_o = cursor_edge[TimeWidth-1:0];
  assign width_o = bucket_width;
  assign count_o = bucket_count;
  assign start_o = bucket_start;
  assign resume_time_o = resume_time_q;

  registered_compares :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    d_valid_i |-> start_past_o == start_past && second_past_o == second_past);

  registered_offset_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bucket_i |-> offset_borrow_q == offset_borrow && offset_less_q == offset_less);

  registered_reach :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bucket_i |-> reach_q == (last_past && edge_first));

  registered_piece_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni) piece_step_i |-> piece_past_o == piece_past);

  cursor_load_between_elements :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cursor_load |-> d_ready_i);

endmodule
