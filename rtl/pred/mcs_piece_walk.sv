module mcs_piece_walk
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
#(
  parameter  int unsigned Terms    = 4,
  parameter  int unsigned Products = 4,
  localparam int unsigned Edges    = 2 * Terms,
  localparam int unsigned Samples  = 2
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  job_t                                     job_i,
  input  logic                                     job_start_i,
  input  logic                                     flush_i,
  input  logic      [    Terms-1:0]                time_term_i,
  input  logic      [    Terms-1:0]                high_is_max_i,
  input  logic      [    Edges-1:0][TimeWidth-1:0] term_edge_i,
  input  logic      [    Edges-1:0][TimeWidth-1:0] sorted_edge_i,
  input  logic      [    Edges-1:0]                sorted_valid_i,
  input  logic      [ Products-1:0]                product_used_i,
  input  logic      [ Products-1:0][    Terms-1:0] product_use_i,
  input  logic      [ Products-1:0][    Terms-1:0] product_negate_i,
  input  logic                                     c_valid_i,
  input  elem_t                                    c_elem_i,
  input  logic      [    Terms-1:0]                c_fixed_hit_i,
  input  logic      [  Samples-1:0]                c_match_i,
  input  logic      [TimeWidth-1:0]                c_next_time_i,
  input  logic      [TimeWidth-1:0]                c_last_time_i,
  input  logic      [    Edges-1:0]                c_after_start_i,
  output logic                                     d_ready_o,
  output logic                                     div_req_valid_o,
  output logic      [TimeWidth-1:0]                div_dividend_o,
  output logic      [TimeWidth-1:0]                div_divisor_o,
  input  logic                                     div_req_ready_i,
  input  logic                                     div_rsp_valid_i,
  input  logic      [TimeWidth-1:0]                div_quotient_i,
  input  logic      [TimeWidth-1:0]                div_remainder_i,
  output logic                                     out_valid_o,
  output pred_out_t                                out_o,
  input  logic                                     out_ready_i
);

  localparam int unsigned RateWidth = SampleCountWidth + 1;
  localparam int unsigned BackWidth = TimeWidth + 1;
  localparam int unsigned LoopSegment = 16;

  typedef enum logic [4:0] {
    PieceIdle,
    PieceScan,
    PieceCheck,
    PieceDividend,
    PieceDivide,
    PieceWait,
    PieceMultiply,
    PieceSum,
    PieceEmit,
    PieceLast,
    PieceSecond,
    PieceStep,
    PieceReach,
    PieceRate,
    PieceRateWait,
    PieceRateSet,
    PieceCount,
    PieceBucket,
    PieceResume
  } piece_state_e;

  // pipeline control
  logic d_ready;
  logic d_done;
  logic out_free;
  logic out_load;

  // stage d: split decision and piece walk
  logic d_valid_q;
  // quality was consumed in stage a
  /* verilator lint_off UNUSEDSIGNAL */
  elem_t d_elem_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Terms-1:0] d_fixed_hit_q;
  logic [Samples-1:0] d_match_q;
  logic [TimeWidth-1:0] d_next_time_q;
  logic [TimeWidth-1:0] d_last_time_q;
  logic [Edges-1:0] d_after_start_q;
  logic [Edges-1:0] d_before_last;
  logic d_split;

  piece_state_e piece_state_q;
  logic [TimeWidth-1:0] piece_time_q;
  logic [SampleCountWidth-1:0] piece_left_q;
  logic [SampleCountWidth-1:0] piece_count_q;
  logic [SpanParts-1:0][SampleCountWidth-1:0] piece_factor_q;
  logic piece_match_q;
  logic [TimeWidth-1:0] next_edge_q;
  logic next_found_q;
  logic [TimeWidth-1:0] dividend_q;
  logic [TimeHalf-1:0] dividend_upper_q;
  logic dividend_carry_q;
  logic [TimeWidth-1:0] cut_end;
  span_parts_t piece_parts_q;
  logic [TimeWidth-1:0] piece_end_q;
  logic [TimeWidth-1:0] resume_time_q;
  logic discard_q;
  logic term_cut_q;
  logic bucket_cut_q;

  // bucket cursor and cuts by addition
  logic first_pending_q;
  logic cursor_load;
  logic cursor_step;
  logic [BucketCountWidth-1:0] cursor_pos;
  logic [BucketEdgeWidth-1:0] cursor_edge;
  logic [TimeWidth-1:0] bucket_width;
  logic [BucketEdgeWidth-1:0] cursor_next_edge;
  logic [BucketEdgeWidth-1:0] entry_edge;
  logic entry_start_past;
  logic entry_second_past;
  logic start_past;
  logic start_past_next;
  logic second_past;
  logic second_past_next;
  logic last_past;
  logic piece_past;
  logic piece_past_next;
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
  logic start_past_q;
  logic second_past_q;
  logic piece_past_q;
  logic reach_q;
  logic [TimeWidth-1:0] quotient_q;
  logic [TimeWidth-1:0] remainder_q;
  logic bucket_cut;
  logic need_step;
  logic to_walk;
  logic pair_split;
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
  logic rate_hit;
  logic [TimeWidth-1:0] offset_less;
  logic offset_borrow;
  logic [TimeWidth-1:0] offset_less_q;
  logic offset_borrow_q;
  logic [BackWidth-1:0] offset_back;
  logic [BackWidth-1:0] offset_again;
  logic [TimeWidth-1:0] offset_gained;
  logic [TimeWidth-1:0] end_even;
  logic [TimeWidth-1:0] end_odd;
  logic [TimeWidth-1:0] end_sum;
  // the top carry leaves the 64-bit sum, which wraps like the plain operator
  // verilator lint_off UNUSEDSIGNAL
  logic [TimeWidth-1:0] end_majority;
  // verilator lint_on UNUSEDSIGNAL
  logic [TimeWidth-1:0] end_carry;
  logic [TimeWidth-1:0] piece_end;
  logic [SampleCountWidth-1:0] bucket_count;
  logic [TimeWidth-1:0] bucket_start;
  logic [TimeWidth-1:0] gap_inverse;
  logic [BackWidth-1:0] back_inverse;
  logic [BackWidth-1:0] less_inverse;
  logic [BackWidth-1:0] negated_inverse;

  logic [Edges-1:0] scan_after;
  logic [Edges-1:0] scan_first;
  logic [TimeWidth-1:0] scan_edge;
  logic [Edges-1:0] piece_after;
  logic [Edges-1:0] piece_after_q;
  logic [Terms-1:0] piece_hit;
  logic quotient_fits;

  logic out_valid_q;
  pred_out_t out_q;
  pred_out_t out_next;

  function automatic logic evaluate(input logic [Terms-1:0] hit, input logic [Products-1:0] used,
                                    input logic [Products-1:0][Terms-1:0] use_mask,
                                    input logic [Products-1:0][Terms-1:0] negate_mask);
    logic result;
    result = 1'b0;
    for (int unsigned p = 0; p < Products; p++) begin
      if (used[p] && (((hit ^ negate_mask[p]) | ~use_mask[p]) == '1)) begin
        result = 1'b1;
      end
    end
    return result;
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
  assign out_free = !out_valid_q || out_ready_i;
  assign d_ready  = !d_valid_q || d_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else if (flush_i) begin
      d_valid_q <= 1'b0;
    end else if (d_ready) begin
      d_valid_q <= c_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_ready) begin
      d_elem_q <= c_elem_i;
      d_fixed_hit_q <= c_fixed_hit_i;
      d_match_q <= c_match_i;
      d_next_time_q <= c_next_time_i;
      d_last_time_q <= c_last_time_i;
      d_after_start_q <= c_after_start_i;
    end
  end

  // stage d: a run with an edge strictly inside goes to the piece walk
  assign d_split = (d_elem_q.kind == ElemRun) && ((d_after_start_q & d_before_last) != '0);

  for (genvar k = 0; k < Edges; k++) begin : g_edge
    assign d_before_last[k] = term_edge_i[k] <= d_last_time_q;
    assign piece_after[k]   = term_edge_i[k] > piece_time_q;
  end

  // next edge after the piece start, the sorted list makes the hits a thermometer code
  for (genvar k = 0; k < Edges; k++) begin : g_scan
    assign scan_after[k] = sorted_valid_i[k] && (sorted_edge_i[k] > piece_time_q);
    if (k == 0) begin : g_bottom
      assign scan_first[k] = scan_after[k];
    end else begin : g_upper
      assign scan_first[k] = scan_after[k] && !scan_after[k-1];
    end
  end

  always_comb begin
    scan_edge = '0;
    for (int unsigned k = 0; k < Edges; k++) begin
      scan_edge |= scan_first[k] ? sorted_edge_i[k] : '0;
    end
  end

  assign piece_hit = d_fixed_hit_q | time_hits(piece_after_q, time_term_i, high_is_max_i);
  assign quotient_fits = quotient_q < TimeWidth'(piece_left_q - 1'b1);

  // bucket cursor, loaded by the first element of each block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_pending_q <= 1'b1;
    end else if (flush_i) begin
      first_pending_q <= 1'b1;
    end else if (d_ready && c_valid_i) begin
      first_pending_q <= (c_elem_i.kind == ElemEnd);
    end
  end

  assign cursor_load = d_ready && c_valid_i && first_pending_q && !flush_i;

  mcs_bucket_cursor u_cursor (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .job_i      (job_i),
    .job_start_i(job_start_i),
    .load_i     (cursor_load),
    .load_pos_i (c_elem_i.bucket_pos),
    .load_edge_i(c_elem_i.bucket_edge),
    .step_i     (cursor_step && !flush_i),
    .pos_o      (cursor_pos),
    .edge_o     (cursor_edge),
    .next_edge_o(cursor_next_edge),
    .width_o    (bucket_width)
  );

  // edge compares against the high bound and the one after it
  assign entry_edge = first_pending_q ? c_elem_i.bucket_edge : cursor_edge;
  assign entry_start_past = {1'b0, c_elem_i.time_start} >= entry_edge;
  assign entry_second_past = {1'b0, c_next_time_i} >= entry_edge;
  assign start_past = {1'b0, d_elem_q.time_start} >= cursor_edge;
  assign start_past_next = {1'b0, d_elem_q.time_start} >= cursor_next_edge;
  assign second_past = {1'b0, d_next_time_q} >= cursor_edge;
  assign second_past_next = {1'b0, d_next_time_q} >= cursor_next_edge;
  assign last_past = {1'b0, d_last_time_q} >= cursor_edge;
  assign piece_past = {1'b0, piece_time_q} >= cursor_edge;
  assign piece_past_next = {1'b0, piece_time_q} >= cursor_next_edge;
  assign edge_first = !term_cut_q || ({1'b0, next_edge_q} >= cursor_edge);
  assign reach_next = ({1'b0, d_last_time_q} >= cursor_next_edge) &&
      (!term_cut_q || ({1'b0, next_edge_q} >= cursor_next_edge));
  assign bucket_cut = piece_match_q && last_past && edge_first;

  // the compares that decide a cursor step are registered against both bounds, and the
  // bound the cursor holds now picks one, so no step waits on a 64-bit compare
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
      stepped_q <= cursor_step && !flush_i;
      if (d_ready) begin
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

  assign start_past_q = stepped_q ? start_next_q : start_edge_q;
  assign second_past_q = stepped_q ? second_next_q : second_edge_q;
  assign piece_past_q = stepped_q ? piece_next_q : piece_edge_q;
  // every path into the bucket state has already seen the piece reach the edge
  assign reach_q = !stepped_q || reach_next_q;

  assign need_step = (d_elem_q.kind != ElemEnd) && (d_elem_q.count != '0) && start_past_q;
  assign to_walk = (d_elem_q.kind == ElemRun) && (d_split || (d_match_q[0] && last_past));
  assign pair_split = (d_elem_q.kind == ElemSamples) && (d_elem_q.count > SampleCountWidth'(1)) &&
      second_past_q;

  // each further bucket of a piece holds q or q + 1 samples
  assign rate_hit = rate_valid_q && (rate_step_q == d_elem_q.step);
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

  // the compare of the next offset against the remainder is formed beside the offset itself, so
  // a bucket per cycle needs no subtract ahead of its count
  // the next piece start takes three operands, so they are compressed to two ahead of one add
  assign end_even = span_even(piece_parts_q);
  assign end_odd = span_odd(piece_parts_q);
  assign end_sum = piece_time_q ^ end_even ^ end_odd;
  assign end_majority = (piece_time_q & end_even) | (piece_time_q & end_odd) | (end_even & end_odd);
  assign end_carry = {end_majority[TimeWidth-2:0], 1'b0};

  mcs_carry_select #(
    .Width  (TimeWidth),
    .Segment(LoopSegment)
  ) u_piece_end (
    .a_i  (end_sum),
    .b_i  (end_carry),
    .sum_o(piece_end)
  );

  // the bucket loop adds through carry-select adders, because a 65-bit ripple takes the whole cycle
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

  // bucket start, shared by the output word and the resume time
  mcs_carry_select #(
    .Width  (TimeWidth),
    .Segment(LoopSegment)
  ) u_bucket_start (
    .a_i  (cut_edge_q),
    .b_i  (cut_offset_q),
    .sum_o(bucket_start)
  );

  // the rate differences are formed as ~(~a + b), which equals a - b and needs no carry in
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

  // the piece start is subtracted in two halves, the upper one in its own state
  assign cut_end = bucket_cut ? cursor_edge[TimeWidth-1:0] : next_edge_q;

  always_comb begin
    d_done = 1'b0;
    out_load = 1'b0;
    cursor_step = 1'b0;
    unique case (piece_state_q)
      PieceIdle: begin
        if (d_valid_q) begin
          if (need_step) begin
            cursor_step = 1'b1;
          end else if (!to_walk) begin
            out_load = out_free;
            d_done   = out_free && !pair_split;
          end
        end
      end
      PieceSecond: begin
        if (second_past_q) begin
          cursor_step = 1'b1;
        end else begin
          out_load = out_free;
          d_done   = out_free;
        end
      end
      PieceStep: begin
        cursor_step = piece_past_q;
      end
      PieceEmit: begin
        out_load = out_free;
        cursor_step = out_free && bucket_cut_q;
      end
      PieceBucket: begin
        if (reach_q) begin
          out_load = out_free && (bucket_count != '0);
          cursor_step = out_free;
        end
      end
      PieceLast: begin
        out_load = out_free;
        d_done   = out_free;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_state_q <= PieceIdle;
      discard_q <= 1'b0;
      rate_valid_q <= 1'b0;
    end else begin
      if (flush_i) begin
        piece_state_q <= PieceIdle;
      end else begin
        unique case (piece_state_q)
          PieceIdle: begin
            if (d_valid_q && !need_step) begin
              if (to_walk) begin
                piece_state_q <= PieceScan;
              end else if (pair_split && out_free) begin
                piece_state_q <= PieceSecond;
              end
            end
          end
          PieceSecond: begin
            if (!second_past_q && out_free) begin
              piece_state_q <= PieceIdle;
            end
          end
          PieceScan: begin
            piece_state_q <= PieceCheck;
          end
          PieceCheck: begin
            piece_state_q <= PieceStep;
          end
          PieceStep: begin
            if (!piece_past_q) begin
              piece_state_q <= (bucket_cut || term_cut_q) ? PieceDividend : PieceLast;
            end
          end
          PieceDividend: begin
            piece_state_q <= PieceDivide;
          end
          PieceDivide: begin
            if (div_req_valid_o && div_req_ready_i) begin
              piece_state_q <= PieceWait;
            end
          end
          PieceWait: begin
            if (div_rsp_valid_i) begin
              piece_state_q <= PieceCount;
            end
          end
          PieceCount: begin
            piece_state_q <= quotient_fits ? PieceMultiply : PieceLast;
          end
          PieceMultiply: begin
            piece_state_q <= PieceSum;
          end
          PieceSum: begin
            piece_state_q <= PieceEmit;
          end
          PieceEmit: begin
            if (out_free) begin
              piece_state_q <= bucket_cut_q ? PieceReach : PieceScan;
            end
          end
          PieceReach: begin
            if (!(last_past && edge_first)) begin
              piece_state_q <= PieceScan;
            end else if (rate_hit) begin
              piece_state_q <= PieceBucket;
            end else begin
              piece_state_q <= PieceRate;
            end
          end
          PieceRate: begin
            if (div_req_valid_o && div_req_ready_i) begin
              piece_state_q <= PieceRateWait;
            end
          end
          PieceRateWait: begin
            if (div_rsp_valid_i) begin
              piece_state_q <= PieceRateSet;
            end
          end
          PieceRateSet: begin
            piece_state_q <= PieceBucket;
          end
          PieceBucket: begin
            if (!reach_q) begin
              piece_state_q <= PieceResume;
            end
          end
          PieceResume: begin
            piece_state_q <= PieceScan;
          end
          PieceLast: begin
            if (out_free) begin
              piece_state_q <= PieceIdle;
            end
          end
          default: begin
            piece_state_q <= PieceIdle;
          end
        endcase
      end

      // a division granted before a flush still answers, and that answer is dropped
      if (discard_q && div_rsp_valid_i) begin
        discard_q <= 1'b0;
      end else if (flush_i && ((((piece_state_q == PieceWait) || (piece_state_q == PieceRateWait)) &&
                              !div_rsp_valid_i) || (div_req_valid_o && div_req_ready_i))) begin
        discard_q <= 1'b1;
      end

      // width over step, kept for as long as the step repeats
      if (job_start_i) begin
        rate_valid_q <= 1'b0;
      end else if ((piece_state_q == PieceRateSet) && !flush_i) begin
        rate_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (piece_state_q)
      PieceIdle: begin
        piece_time_q <= d_elem_q.time_start;
        piece_left_q <= d_elem_q.count;
      end
      PieceScan: begin
        next_edge_q   <= scan_edge;
        next_found_q  <= (scan_after != '0);
        piece_after_q <= piece_after;
      end

      // the edge compare and the product terms take a cycle each
      PieceCheck: begin
        piece_match_q <= evaluate(piece_hit, product_used_i, product_use_i, product_negate_i);
        term_cut_q <= next_found_q && (next_edge_q <= d_last_time_q);
      end
      PieceStep: begin
        bucket_cut_q <= bucket_cut;
        {dividend_carry_q, dividend_q[TimeHalf-1:0]} <= {1'b0, cut_end[TimeHalf-1:0]} +
            {1'b0, ~piece_time_q[TimeHalf-1:0]};
        dividend_upper_q <= cut_end[TimeWidth-1:TimeHalf];
      end
      PieceDividend: begin
        dividend_q[TimeWidth-1:TimeHalf] <= dividend_upper_q + ~piece_time_q[TimeWidth-1:TimeHalf] +
            TimeHalf'(dividend_carry_q);
      end
      PieceWait: begin
        quotient_q  <= div_quotient_i;
        remainder_q <= div_remainder_i;
      end
      PieceCount: begin
        piece_count_q <= quotient_q[SampleCountWidth-1:0] + 1'b1;
        // one copy of the count for each digit of the step, to keep the fan-out of the products low
        piece_factor_q <= {SpanParts{quotient_q[SampleCountWidth-1:0] + 1'b1}};
        // the first sample past the edge lies step - 1 - remainder above it, summed in halves
        {cut_offset_carry_q, cut_offset_q[TimeHalf-1:0]} <= {1'b0, d_elem_q.step[TimeHalf-1:0]} +
            {1'b0, ~remainder_q[TimeHalf-1:0]};
      end
      PieceMultiply: begin
        for (int unsigned i = 0; i < SpanParts; i++) begin
          piece_parts_q[i] <= (2 * SpanPartWidth)'(piece_factor_q[i]) *
              (2 * SpanPartWidth)'(d_elem_q.step[i*SpanPartWidth+:SpanPartWidth]);
        end
        cut_offset_q[TimeWidth-1:TimeHalf] <= d_elem_q.step[TimeWidth-1:TimeHalf] +
            ~remainder_q[TimeWidth-1:TimeHalf] + TimeHalf'(cut_offset_carry_q);
      end
      // the next piece start is summed here, so the emit cycle only moves registers
      PieceSum: begin
        piece_end_q <= piece_end;
      end
      PieceEmit: begin
        if (out_free) begin
          piece_time_q <= piece_end_q;
          piece_left_q <= piece_left_q - piece_count_q;
          cut_edge_q   <= cursor_edge[TimeWidth-1:0];
        end
      end
      PieceReach: begin
        dividend_q <= bucket_width;
        {offset_borrow_q, offset_less_q} <= {offset_borrow, offset_less};
      end
      PieceRateWait: begin
        rate_step_q <= d_elem_q.step;
        rate_quotient_q <= div_quotient_i[RateWidth-1:0];
        rate_remainder_q <= div_remainder_i;
      end
      PieceRateSet: begin
        rate_gap_q <= ~gap_inverse;
        rate_back_q <= ~back_inverse;
        rate_negated_q <= ~negated_inverse;
        {offset_borrow_q, offset_less_q} <= {offset_borrow, offset_less};
      end
      PieceBucket: begin
        if (reach_q) begin
          if (out_free) begin
            cut_edge_q   <= cursor_edge[TimeWidth-1:0];
            piece_left_q <= piece_left_q - bucket_count;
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
      PieceResume: begin
        piece_time_q <= resume_time_q;
      end
      default: begin
      end
    endcase
  end

  assign div_req_valid_o = ((piece_state_q == PieceDivide) || (piece_state_q == PieceRate)) &&
      !discard_q;
  assign div_dividend_o = dividend_q;
  assign div_divisor_o = d_elem_q.step;

  // output word
  always_comb begin
    out_next = '0;
    out_next.piece[0].bucket_pos = cursor_pos;
    out_next.piece[1].bucket_pos = cursor_pos;
    unique case (piece_state_q)
      PieceEmit, PieceLast: begin
        out_next.piece[0].valid = 1'b1;
        out_next.piece[0].match = piece_match_q;
        out_next.piece[0].time_start = piece_time_q;
        out_next.piece[0].step = d_elem_q.step;
        out_next.piece[0].count = (piece_state_q == PieceEmit) ? piece_count_q : piece_left_q;
        out_next.piece[0].value = d_elem_q.value0;
      end
      PieceBucket: begin
        out_next.piece[0].valid = 1'b1;
        out_next.piece[0].match = 1'b1;
        out_next.piece[0].time_start = bucket_start;
        out_next.piece[0].step = d_elem_q.step;
        out_next.piece[0].count = bucket_count;
        out_next.piece[0].value = d_elem_q.value0;
      end
      PieceSecond: begin
        out_next.piece[0].valid = 1'b1;
        out_next.piece[0].match = d_match_q[1];
        out_next.piece[0].time_start = d_next_time_q;
        out_next.piece[0].step = d_elem_q.step;
        out_next.piece[0].count = SampleCountWidth'(1);
        out_next.piece[0].value = d_elem_q.value1;
      end
      default: begin
        unique case (d_elem_q.kind)
          ElemRun: begin
            out_next.piece[0].valid = (d_elem_q.count != '0);
            out_next.piece[0].match = d_match_q[0];
            out_next.piece[0].time_start = d_elem_q.time_start;
            out_next.piece[0].step = d_elem_q.step;
            out_next.piece[0].count = d_elem_q.count;
            out_next.piece[0].value = d_elem_q.value0;
          end
          ElemSamples: begin
            out_next.piece[0].valid = (d_elem_q.count != '0);
            out_next.piece[0].match = d_match_q[0];
            out_next.piece[0].time_start = d_elem_q.time_start;
            out_next.piece[0].step = d_elem_q.step;
            out_next.piece[0].count = SampleCountWidth'(1);
            out_next.piece[0].value = d_elem_q.value0;
            out_next.piece[1].valid = (d_elem_q.count > SampleCountWidth'(1)) && !pair_split;
            out_next.piece[1].match = d_match_q[1];
            out_next.piece[1].time_start = d_next_time_q;
            out_next.piece[1].step = d_elem_q.step;
            out_next.piece[1].count = SampleCountWidth'(1);
            out_next.piece[1].value = d_elem_q.value1;
          end
          ElemEnd: begin
            out_next.block_end = 1'b1;
            out_next.status = d_elem_q.status;
            out_next.offset = d_elem_q.offset;
          end
          default: begin
          end
        endcase
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= out_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= out_next;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign d_ready_o = d_ready;

  out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
    out_o
  ));

  div_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    div_req_valid_o && !div_req_ready_i |=> div_req_valid_o && $stable(
    div_dividend_o
  ) && $stable(
    div_divisor_o
  ));

  div_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    div_rsp_valid_i |-> (piece_state_q == PieceWait) || (piece_state_q == PieceRateWait) || discard_q);

  piece_counts_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_o.piece[0].valid |-> out_o.piece[0].count != '0);

  end_word_has_no_piece :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_o.block_end |-> !out_o.piece[0].valid && !out_o.piece[1].valid);

  split_pieces_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_state_q == PieceEmit |-> piece_count_q != '0 && piece_count_q < piece_left_q);

  bucket_pieces_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_state_q == PieceBucket && reach_q |-> bucket_count < piece_left_q);

  registered_compares :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    d_valid_q |-> start_past_q == start_past && second_past_q == second_past);

  registered_piece_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_state_q == PieceStep |-> piece_past_q == piece_past);

  registered_offset_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_state_q == PieceBucket |-> offset_borrow_q == offset_borrow && offset_less_q == offset_less);

  registered_reach :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_state_q == PieceBucket |-> reach_q == (last_past && edge_first));

  bucket_cuts_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_state_q == PieceStep && !piece_past_q && bucket_cut |-> piece_match_q);

  pair_split_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_load && piece_state_q == PieceIdle && pair_split |-> !out_next.piece[1].valid);

  cursor_load_between_elements :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cursor_load |-> !d_valid_q || d_done);

endmodule
