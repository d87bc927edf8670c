module mcs_pred_eval
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
#(
  parameter  int unsigned Terms    = 4,
  parameter  int unsigned Products = 4,
  localparam int unsigned Edges    = 2 * Terms,
  localparam int unsigned Samples  = 2
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  logic                                          flush_i,
  input  logic                                          windows_i,
  input  logic                                          value_int_i,
  input  logic                                          nan_fails_i,
  input  logic        [    Terms-1:0]                   value_term_i,
  input  logic        [    Terms-1:0]                   time_term_i,
  input  logic        [    Terms-1:0]                   quality_term_i,
  input  logic        [    Terms-1:0][  ValueWidth-1:0] value_low_i,
  input  logic        [    Terms-1:0][  ValueWidth-1:0] value_high_i,
  input  logic        [    Terms-1:0][QualityWidth-1:0] quality_low_i,
  input  logic        [    Terms-1:0][QualityWidth-1:0] quality_high_i,
  input  logic        [    Terms-1:0]                   high_is_max_i,
  input  logic        [    Edges-1:0][   TimeWidth-1:0] term_edge_i,
  input  logic        [    Edges-1:0]                   term_edge_valid_i,
  input  logic        [ Products-1:0]                   product_hold_i,
  input  logic        [ Products-1:0]                   product_recovery_i,
  input  logic        [ Products-1:0][       Terms-1:0] product_use_i,
  input  logic        [ Products-1:0][       Terms-1:0] product_negate_i,
  input  logic                                          word_valid_i,
  input  split_word_t                                   word_i,
  output logic                                          word_ready_o,
  output logic                                          c_valid_o,
  output elem_t                                         c_elem_o,
  output ramp_piece_t [          1:0]                   c_piece_o,
  output logic                                          c_second_piece_o,
  output logic        [  Samples-1:0][       Terms-1:0] c_fixed_hit_o,
  output logic        [  Samples-1:0]                   c_match_o,
  output logic        [  Samples-1:0]                   c_recovery_o,
  output logic        [TimeWidth-1:0]                   c_next_time_o,
  output logic        [TimeWidth-1:0]                   c_last_time_o,
  output logic        [    Edges-1:0]                   c_after_start_o,
  input  logic                                          d_ready_i
);

  localparam int unsigned LoopSegment = 16;

  logic take;
  logic a_ready;
  logic b_ready;
  logic c_ready;

  // stage a: element, value and quality terms
  logic a_valid_q;
  split_word_t a_word_q;
  logic a_linear;
  logic a_second_piece;
  elem_t a_elem;
  logic [Samples-1:0][ValueWidth-1:0] a_value;
  logic [Samples-1:0][ValueWidth-1:0] a_float_key;
  logic [Samples-1:0][ValueWidth-1:0] a_key;
  logic [Samples-1:0] a_nan;
  logic [Samples-1:0][Terms-1:0] a_fixed_hit;
  logic [TimeWidth-1:0] a_second_time;
  logic [TimeWidth-1:0] a_next_time;
  logic [SampleCountWidth-1:0] a_last_count;
  span_parts_t a_parts;

  // stage b: span of the run, time terms
  logic b_valid_q;
  elem_t b_elem_q;
  ramp_piece_t [1:0] b_piece_q;
  logic b_second_piece_q;
  logic [Samples-1:0][Terms-1:0] b_fixed_hit_q;
  logic [TimeWidth-1:0] b_next_time_q;
  span_parts_t b_parts_q;
  logic [Edges-1:0] b_after_start;
  logic [Edges-1:0] b_after_next;
  logic [Samples-1:0][Terms-1:0] b_time_hit;
  logic [TimeWidth-1:0] b_span;

  // stage c: last sample time, predicate
  logic c_valid_q;
  elem_t c_elem_q;
  ramp_piece_t [1:0] c_piece_q;
  logic c_second_piece_q;
  logic [Samples-1:0][Terms-1:0] c_fixed_hit_q;
  logic [Samples-1:0][Terms-1:0] c_hit_q;
  logic [TimeWidth-1:0] c_next_time_q;
  logic [TimeWidth-1:0] c_base_q;
  logic [TimeWidth-1:0] c_span_q;
  logic [Edges-1:0] c_after_start_q;
  logic [Samples-1:0][Products-1:0] c_product;
  logic [Samples-1:0] c_hold;
  logic [Samples-1:0] c_recover;
  logic [Samples-1:0] c_match;
  logic [Samples-1:0] c_recovery;
  logic [Samples-1:0] c_window;
  logic [TimeWidth-1:0] c_last_time;

  function automatic logic [Products-1:0] product_hits(
    input logic [Terms-1:0] hit, input logic [Products-1:0][Terms-1:0] use_mask,
    input logic [Products-1:0][Terms-1:0] negate_mask);
    logic [Products-1:0] hits;
    for (int unsigned p = 0; p < Products; p++) begin
      hits[p] = (((hit ^ negate_mask[p]) | ~use_mask[p]) == '1);
    end
    return hits;
  endfunction

  function automatic logic [Terms-1:0] time_hits(
    input logic [Edges-1:0] after, input logic [Terms-1:0] is_time, input logic [Terms-1:0] is_max);
    logic [Terms-1:0] hits;
    for (int unsigned t = 0; t < Terms; t++) begin
      hits[t] = is_time[t] && !after[2*t] && (is_max[t] || after[2*t+1]);
    end
    return hits;
  endfunction

  // handshakes
  assign c_ready = !c_valid_q || d_ready_i;
  assign b_ready = !b_valid_q || c_ready;
  assign a_ready = !a_valid_q || b_ready;

  assign word_ready_o = a_ready;
  assign take = word_valid_i && a_ready && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else if (flush_i) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      if (a_ready) begin
        a_valid_q <= take;
      end
      if (b_ready) begin
        b_valid_q <= a_valid_q;
      end
      if (c_ready) begin
        c_valid_q <= b_valid_q;
      end
    end
  end

  // a linear word is evaluated as a run, its second piece standing in for the second sample
  assign a_linear = (a_word_q.elem.kind == ElemLinear);
  assign a_second_piece = a_linear && a_word_q.piece_valid[1];

  always_comb begin
    a_elem = a_word_q.elem;
    if (a_linear) begin
      a_elem.count = a_word_q.piece[0].count;
      a_elem.time_start = a_word_q.piece[0].time_start;
      a_elem.value0 = a_word_q.piece[0].first;
      a_elem.value1 = a_word_q.piece[1].first;
    end
  end

  // stage a
  assign a_value[0] = a_elem.value0;
  assign a_value[1] = a_elem.value1;

  for (genvar s = 0; s < Samples; s++) begin : g_sample
    mcs_float_key u_key (
      .bits_i(a_value[s]),
      .key_o (a_float_key[s])
    );

    assign a_key[s] = value_int_i ? (a_value[s] ^ 32'h8000_0000) : a_float_key[s];
    assign a_nan[s] = nan_fails_i && is_nan(a_value[s]);

    for (genvar t = 0; t < Terms; t++) begin : g_term
      assign a_fixed_hit[s][t] =
          (value_term_i[t] && !a_nan[s] && (value_low_i[t] <= a_key[s]) &&
           (a_key[s] <= value_high_i[t])) ||
          (quality_term_i[t] && (quality_low_i[t] <= a_elem.quality) &&
           (a_elem.quality <= quality_high_i[t]));
    end
  end

  mcs_carry_select #(
    .Width  (TimeWidth),
    .Segment(LoopSegment)
  ) u_next_time (
    .a_i  (a_word_q.elem.time_start),
    .b_i  (a_word_q.elem.step),
    .sum_o(a_second_time)
  );

  assign a_next_time = a_linear ? a_word_q.piece[1].time_start : a_second_time;

  // last sample of the word
  assign a_last_count = a_second_piece ? a_word_q.piece[1].count : a_elem.count;
  assign a_parts = span_parts(a_last_count - 1'b1, a_elem.step);

  always_ff @(posedge clk_i) begin
    if (a_ready) begin
      a_word_q <= word_i;
    end
    if (b_ready) begin
      b_elem_q <= a_elem;
      b_piece_q <= a_word_q.piece;
      b_second_piece_q <= a_second_piece;
      b_fixed_hit_q <= a_fixed_hit;
      b_next_time_q <= a_next_time;
      b_parts_q <= a_parts;
    end
  end

  // stage b
  for (genvar k = 0; k < Edges; k++) begin : g_edge
    assign b_after_start[k] = term_edge_i[k] > b_elem_q.time_start;
    assign b_after_next[k]  = term_edge_i[k] > b_next_time_q;
  end

  // span sum
  mcs_carry_select #(
    .Width  (TimeWidth),
    .Segment(LoopSegment)
  ) u_span (
    .a_i  (span_even(b_parts_q)),
    .b_i  (span_odd(b_parts_q)),
    .sum_o(b_span)
  );

  assign b_time_hit[0] = time_hits(b_after_start, time_term_i, high_is_max_i);
  assign b_time_hit[1] = time_hits(b_after_next, time_term_i, high_is_max_i);

  always_ff @(posedge clk_i) begin
    if (c_ready) begin
      c_elem_q <= b_elem_q;
      c_piece_q <= b_piece_q;
      c_second_piece_q <= b_second_piece_q;
      c_fixed_hit_q <= b_fixed_hit_q;
      c_hit_q[0] <= b_fixed_hit_q[0] | b_time_hit[0];
      c_hit_q[1] <= b_fixed_hit_q[1] | b_time_hit[1];
      c_next_time_q <= b_next_time_q;
      c_base_q <= b_second_piece_q ? b_next_time_q : b_elem_q.time_start;
      c_span_q <= b_span;
      c_after_start_q <= b_after_start & term_edge_valid_i;
    end
  end

  // stage c, hold takes precedence and a sample outside the join's windows has no class
  assign c_window = c_elem_q.in_window | {Samples{!windows_i}};

  for (genvar s = 0; s < Samples; s++) begin : g_class
    assign c_product[s] = product_hits(c_hit_q[s], product_use_i, product_negate_i);
    assign c_hold[s] = (c_product[s] & product_hold_i) != '0;
    assign c_recover[s] = (c_product[s] & product_recovery_i) != '0;
    assign c_match[s] = c_hold[s] && c_window[s];
    assign c_recovery[s] = c_recover[s] && !c_hold[s] && c_window[s];
  end

  mcs_carry_select #(
    .Width  (TimeWidth),
    .Segment(LoopSegment)
  ) u_last_time (
    .a_i  (c_base_q),
    .b_i  (c_span_q),
    .sum_o(c_last_time)
  );

  assign c_valid_o = c_valid_q;
  assign c_elem_o = c_elem_q;
  assign c_piece_o = c_piece_q;
  assign c_second_piece_o = c_second_piece_q;
  assign c_fixed_hit_o = c_fixed_hit_q;
  assign c_match_o = c_match;
  assign c_recovery_o = c_recovery;
  assign c_next_time_o = c_next_time_q;
  assign c_last_time_o = c_last_time;
  assign c_after_start_o = c_after_start_q;

  stage_holds_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    c_valid_q && !d_ready_i |=> c_valid_q && $stable(
    c_elem_q
  ));

  no_take_during_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> !a_valid_q);

  linear_words_have_a_piece :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    a_valid_q && a_linear |-> a_word_q.piece_valid[0] && a_word_q.piece[0].count != '0);

  other_words_have_no_piece :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    a_valid_q && !a_linear |-> a_word_q.piece_valid == '0);

  linear_pieces_adjoin :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    a_valid_q && a_second_piece |-> a_word_q.piece[1].count != '0 &&
        a_word_q.piece[1].time_start > a_word_q.piece[0].time_start);

  classes_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    c_valid_q |-> (c_match & c_recovery) == '0);

  no_recovery_without_products :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    c_valid_q && product_recovery_i == '0 |-> c_recovery == '0);

  linear_words_are_integer :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    a_valid_q && a_linear |-> value_int_i);

endmodule
