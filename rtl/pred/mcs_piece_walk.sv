module mcs_piece_walk
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
#(
  parameter  int unsigned Terms    = 4,
  parameter  int unsigned Products = 4,
  localparam int unsigned Edges    = 2 * Terms,
  localparam int unsigned Samples  = 2
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  job_t                                       job_i,
  input  logic                                       job_start_i,
  input  logic                                       flush_i,
  input  logic        [    Terms-1:0]                time_term_i,
  input  logic        [    Terms-1:0]                high_is_max_i,
  input  logic        [    Edges-1:0][TimeWidth-1:0] term_edge_i,
  input  logic        [    Edges-1:0][TimeWidth-1:0] sorted_edge_i,
  input  logic        [    Edges-1:0]                sorted_valid_i,
  input  logic        [ Products-1:0]                product_hold_i,
  input  logic        [ Products-1:0]                product_recovery_i,
  input  logic        [ Products-1:0][    Terms-1:0] product_use_i,
  input  logic        [ Products-1:0][    Terms-1:0] product_negate_i,
  input  logic                                       c_valid_i,
  input  elem_t                                      c_elem_i,
  input  ramp_piece_t [          1:0]                c_piece_i,
  input  logic                                       c_second_piece_i,
  input  logic        [  Samples-1:0][    Terms-1:0] c_fixed_hit_i,
  input  logic        [  Samples-1:0]                c_match_i,
  input  logic        [  Samples-1:0]                c_recovery_i,
  input  logic        [TimeWidth-1:0]                c_next_time_i,
  input  logic        [TimeWidth-1:0]                c_last_time_i,
  input  logic        [    Edges-1:0]                c_after_start_i,
  output logic                                       d_ready_o,
  output logic                                       div_req_valid_o,
  output logic        [TimeWidth-1:0]                div_dividend_o,
  output logic        [TimeWidth-1:0]                div_divisor_o,
  input  logic                                       div_req_ready_i,
  input  logic                                       div_rsp_valid_i,
  input  logic        [TimeWidth-1:0]                div_quotient_i,
  input  logic        [TimeWidth-1:0]                div_remainder_i,
  output logic                                       out_valid_o,
  output pred_out_t                                  out_o,
  input  logic                                       out_ready_i
);

  localparam int unsigned LoopSegment = 16;
  localparam int unsigned SlopeHalf = ValueWidth / 2;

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

  // stage d: split and walk
  logic d_valid_q;
  elem_t d_elem_q;
  ramp_piece_t [1:0] d_piece_q;
  logic d_second_piece_q;
  logic [Samples-1:0][Terms-1:0] d_fixed_hit_q;
  logic [Samples-1:0] d_match_q;
  logic [Samples-1:0] d_recovery_q;
  logic [TimeWidth-1:0] d_next_time_q;
  logic [TimeWidth-1:0] d_last_time_q;
  logic [Edges-1:0] d_after_start_q;
  logic [Edges-1:0] d_before_last;
  logic d_linear;
  logic d_split;
  logic d_word_match;

  piece_state_e piece_state_q;
  logic [TimeWidth-1:0] piece_time_q;
  logic [TimeWidth-1:0] piece_last_q;
  logic [SampleCountWidth-1:0] piece_left_q;
  logic [SampleCountWidth-1:0] piece_count_q;
  logic [SpanParts-1:0][SampleCountWidth-1:0] piece_factor_q;
  logic piece_match_q;
  logic piece_recovery_q;
  logic piece_index_q;
  logic piece_second_q;
  logic [TimeWidth-1:0] next_edge_q;
  logic next_found_q;
  logic [TimeWidth-1:0] dividend_q;
  logic [TimeHalf-1:0] dividend_upper_q;
  logic dividend_carry_q;
  logic [TimeWidth-1:0] cut_end;
  span_parts_t piece_parts_q;
  logic [TimeWidth-1:0] piece_end_q;
  logic discard_q;
  logic term_cut_q;
  logic bucket_cut_q;
  logic [TimeWidth-1:0] quotient_q;
  logic [TimeWidth-1:0] remainder_q;
  logic [TimeWidth-1:0] first_last_inverse;

  // linear values at a cut
  logic [ValueWidth-1:0] piece_value_q;
  logic [ValueWidth-1:0] value_low_q;
  logic [SlopeHalf-1:0] value_high_q;
  logic [ValueWidth-1:0] value_span_q;
  logic [ValueWidth-1:0] value_last_q;
  logic [ValueWidth-1:0] word_last;
  logic [ValueWidth-1:0] sum_last;

  // bucket cursor and cuts
  logic cursor_step;
  logic [BucketCountWidth-1:0] cursor_pos;
  logic [TimeWidth-1:0] cursor_edge;
  logic [TimeWidth-1:0] bucket_width;
  logic start_past_q;
  logic second_past_q;
  logic piece_past_q;
  logic word_past;
  logic last_past;
  logic edge_first;
  logic reach_q;
  logic rate_hit;
  logic [SampleCountWidth-1:0] bucket_count;
  logic [TimeWidth-1:0] bucket_start;
  logic [TimeWidth-1:0] resume_time;
  logic bucket_cut;
  logic need_step;
  logic to_walk;
  logic pair_split;

  logic [TimeWidth-1:0] end_even;
  logic [TimeWidth-1:0] end_odd;
  logic [TimeWidth-1:0] end_sum;
  logic [TimeWidth-1:0] end_majority;
  logic [TimeWidth-1:0] end_carry;
  logic [TimeWidth-1:0] piece_end;

  logic [Edges-1:0] scan_after;
  logic [Edges-1:0] scan_first;
  logic [TimeWidth-1:0] scan_edge;
  logic [Edges-1:0] piece_after;
  logic [Edges-1:0] piece_after_q;
  logic [Terms-1:0] piece_hit;
  logic [Products-1:0] piece_product;
  logic piece_hold;
  logic piece_recover;
  logic piece_window;
  logic quotient_fits;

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
  assign d_ready = !d_valid_q || d_done;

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
      d_piece_q <= c_piece_i;
      d_second_piece_q <= c_second_piece_i;
      d_fixed_hit_q <= c_fixed_hit_i;
      d_match_q <= c_match_i;
      d_recovery_q <= c_recovery_i;
      d_next_time_q <= c_next_time_i;
      d_last_time_q <= c_last_time_i;
      d_after_start_q <= c_after_start_i;
    end
  end

  // stage d: split decision
  assign d_linear = (d_elem_q.kind == ElemLinear);
  assign d_split = ((d_elem_q.kind == ElemRun) || d_linear) &&
      ((d_after_start_q & d_before_last) != '0);
  assign d_word_match = d_match_q[0] || (d_second_piece_q && d_match_q[1]);

  for (genvar k = 0; k < Edges; k++) begin : g_edge
    assign d_before_last[k] = term_edge_i[k] <= d_last_time_q;
    assign piece_after[k]   = term_edge_i[k] > piece_time_q;
  end

  // first edge past the piece start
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

  assign piece_hit = d_fixed_hit_q[piece_index_q] | time_hits(
    piece_after_q, time_term_i, high_is_max_i
  );
  assign piece_product = product_hits(piece_hit, product_use_i, product_negate_i);
  assign piece_hold = (piece_product & product_hold_i) != '0;
  assign piece_recover = (piece_product & product_recovery_i) != '0;
  assign quotient_fits = quotient_q < TimeWidth'(piece_left_q - 1'b1);

  // every piece of a walked element lies on the same side of the join's windows
  assign piece_window = d_elem_q.in_window[piece_index_q] || !job_i.join_job || job_i.join_phase_b;

  // last sample of piece 0
  mcs_carry_select #(
    .Width  (TimeWidth),
    .Segment(LoopSegment)
  ) u_first_last (
    .a_i  (~d_piece_q[1].time_start),
    .b_i  (d_elem_q.step),
    .sum_o(first_last_inverse)
  );

  mcs_bucket_cut u_bucket (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .job_i          (job_i),
    .job_start_i    (job_start_i),
    .flush_i        (flush_i),
    .c_valid_i      (c_valid_i),
    .c_kind_i       (c_elem_i.kind),
    .c_time_start_i (c_elem_i.time_start),
    .c_bucket_pos_i (c_elem_i.bucket_pos),
    .c_bucket_edge_i(c_elem_i.bucket_edge),
    .c_next_time_i  (c_next_time_i),
    .d_ready_i      (d_ready),
    .d_valid_i      (d_valid_q),
    .d_time_start_i (d_elem_q.time_start),
    .d_next_time_i  (d_next_time_q),
    .d_last_time_i  (d_last_time_q),
    .step_i         (d_elem_q.step),
    .piece_time_i   (piece_time_q),
    .piece_last_i   (piece_last_q),
    .next_edge_i    (next_edge_q),
    .term_cut_i     (term_cut_q),
    .remainder_i    (remainder_q),
    .div_quotient_i (div_quotient_i[SampleCountWidth:0]),
    .div_remainder_i(div_remainder_i),
    .advance_i      (cursor_step),
    .piece_step_i   (piece_state_q == PieceStep),
    .count_i        (piece_state_q == PieceCount),
    .multiply_i     (piece_state_q == PieceMultiply),
    .emit_i         ((piece_state_q == PieceEmit) && out_free),
    .reach_i        (piece_state_q == PieceReach),
    .rate_wait_i    (piece_state_q == PieceRateWait),
    .rate_set_i     (piece_state_q == PieceRateSet),
    .bucket_i       (piece_state_q == PieceBucket),
    .bucket_take_i  (out_free),
    .pos_o          (cursor_pos),
    .edge_o         (cursor_edge),
    .width_o        (bucket_width),
    .start_past_o   (start_past_q),
    .second_past_o  (second_past_q),
    .piece_past_o   (piece_past_q),
    .word_past_o    (word_past),
    .last_past_o    (last_past),
    .edge_first_o   (edge_first),
    .reach_o        (reach_q),
    .rate_hit_o     (rate_hit),
    .count_o        (bucket_count),
    .start_o        (bucket_start),
    .resume_time_o  (resume_time)
  );

  assign bucket_cut = piece_match_q && last_past && edge_first;

  assign need_step = (d_elem_q.kind != ElemEnd) && (d_elem_q.count != '0) && start_past_q;
  assign to_walk = ((d_elem_q.kind == ElemRun) || d_linear) &&
      (d_split || (d_word_match && word_past));
  assign pair_split = (((d_elem_q.kind == ElemSamples) && (d_elem_q.count > SampleCountWidth'(1))) ||
                       d_second_piece_q) && second_past_q;

  // next start, three operands to two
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

  // dividend from the cut point
  assign cut_end   = bucket_cut ? cursor_edge : next_edge_q;

  // last value of a whole piece
  assign word_last = piece_index_q ? d_piece_q[1].last : d_piece_q[0].last;
  assign sum_last  = (piece_state_q == PieceEmit) ? value_last_q : word_last;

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
        d_done   = out_free && !piece_second_q;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_state_q <= PieceIdle;
      discard_q <= 1'b0;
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
          // later bucket edges by division
          PieceReach: begin
            if (!(last_past && edge_first) || d_linear) begin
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
              piece_state_q <= piece_second_q ? PieceScan : PieceIdle;
            end
          end
          default: begin
            piece_state_q <= PieceIdle;
          end
        endcase
      end

      // drop the answer to a division granted before the flush, which still arrives
      if (discard_q && div_rsp_valid_i) begin
        discard_q <= 1'b0;
      end else if (flush_i && ((((piece_state_q == PieceWait) || (piece_state_q == PieceRateWait)) &&
                              !div_rsp_valid_i) || (div_req_valid_o && div_req_ready_i))) begin
        discard_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (piece_state_q)
      PieceIdle: begin
        piece_time_q   <= d_elem_q.time_start;
        piece_left_q   <= d_elem_q.count;
        piece_last_q   <= d_second_piece_q ? ~first_last_inverse : d_last_time_q;
        piece_value_q  <= d_elem_q.value0;
        piece_index_q  <= 1'b0;
        piece_second_q <= d_second_piece_q;
      end
      PieceScan: begin
        next_edge_q   <= scan_edge;
        next_found_q  <= (scan_after != '0);
        piece_after_q <= piece_after;
      end

      // edge compare and product terms
      PieceCheck: begin
        piece_match_q <= piece_hold && piece_window;
        piece_recovery_q <= piece_recover && !piece_hold && piece_window;
        term_cut_q <= next_found_q && (next_edge_q <= piece_last_q);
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
      // the quotient is the piece count less one, which times the slope gives the value span
      PieceCount: begin
        piece_count_q <= quotient_q[SampleCountWidth-1:0] + 1'b1;
        // a count copy per step digit, to keep the fan-out of the products low
        piece_factor_q <= {SpanParts{quotient_q[SampleCountWidth-1:0] + 1'b1}};
        value_low_q <= ValueWidth'(quotient_q[SampleCountWidth-1:0]) *
            ValueWidth'(d_elem_q.slope[SlopeHalf-1:0]);
        value_high_q <= quotient_q[SlopeHalf-1:0] * d_elem_q.slope[ValueWidth-1:SlopeHalf];
      end
      PieceMultiply: begin
        for (int unsigned i = 0; i < SpanParts; i++) begin
          piece_parts_q[i] <= (2 * SpanPartWidth)'(piece_factor_q[i]) *
              (2 * SpanPartWidth)'(d_elem_q.step[i*SpanPartWidth+:SpanPartWidth]);
        end
        value_span_q <= value_low_q + {value_high_q, SlopeHalf'(0)};
      end
      // next start summed ahead of emit
      PieceSum: begin
        piece_end_q  <= piece_end;
        value_last_q <= piece_value_q + value_span_q;
      end
      PieceEmit: begin
        if (out_free) begin
          piece_time_q <= piece_end_q;
          piece_left_q <= piece_left_q - piece_count_q;
          if (d_linear) begin
            piece_value_q <= value_last_q + d_elem_q.slope;
          end
        end
      end
      PieceReach: begin
        dividend_q <= bucket_width;
      end
      PieceBucket: begin
        if (reach_q && out_free) begin
          piece_left_q <= piece_left_q - bucket_count;
        end
      end
      PieceResume: begin
        piece_time_q <= resume_time;
      end
      // second piece of a linear word
      PieceLast: begin
        if (out_free && piece_second_q) begin
          piece_time_q   <= d_piece_q[1].time_start;
          piece_left_q   <= d_piece_q[1].count;
          piece_last_q   <= d_last_time_q;
          piece_value_q  <= d_piece_q[1].first;
          piece_index_q  <= 1'b1;
          piece_second_q <= 1'b0;
        end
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
  mcs_piece_word u_word (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flush_i        (flush_i),
    .load_i         (out_load),
    .free_o         (out_free),
    .walk_i         ((piece_state_q == PieceEmit) || (piece_state_q == PieceLast)),
    .bucket_i       (piece_state_q == PieceBucket),
    .second_i       (piece_state_q == PieceSecond),
    .elem_i         (d_elem_q),
    .piece_i        (d_piece_q),
    .second_piece_i (d_second_piece_q),
    .match_i        (d_match_q),
    .recovery_i     (d_recovery_q),
    .next_time_i    (d_next_time_q),
    .pair_split_i   (pair_split),
    .walk_match_i   (piece_match_q),
    .walk_recovery_i(piece_recovery_q),
    .walk_time_i    (piece_time_q),
    .walk_count_i   ((piece_state_q == PieceEmit) ? piece_count_q : piece_left_q),
    .walk_value_i   (piece_value_q),
    .walk_last_i    (sum_last),
    .bucket_start_i (bucket_start),
    .bucket_count_i (bucket_count),
    .pos_i          (cursor_pos),
    .out_valid_o    (out_valid_o),
    .out_o          (out_o),
    .out_ready_i    (out_ready_i)
  );

  assign d_ready_o = d_ready;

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

  split_pieces_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_state_q == PieceEmit |-> piece_count_q != '0 && piece_count_q < piece_left_q);

  bucket_pieces_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_state_q == PieceBucket && reach_q |-> bucket_count < piece_left_q);

  bucket_cuts_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_state_q == PieceStep && !piece_past_q && bucket_cut |-> piece_match_q);

  walked_classes_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_state_q == PieceStep |-> !(piece_match_q && piece_recovery_q));

  word_classes_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    d_valid_q |-> (d_match_q & d_recovery_q) == '0);

  linear_pieces_skip_bucket_loop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d_linear |-> piece_state_q != PieceBucket && piece_state_q != PieceRate);

endmodule
