module mcs_pred_lane
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  job_t                      job_i,
  input  logic                      job_start_i,
  input  logic                      abort_i,
  input  logic                      elem_valid_i,
  input  elem_t                     elem_i,
  output logic                      elem_ready_o,
  output logic                      div_req_valid_o,
  output logic      [TimeWidth-1:0] div_dividend_o,
  output logic      [TimeWidth-1:0] div_divisor_o,
  input  logic                      div_req_ready_i,
  input  logic                      div_rsp_valid_i,
  input  logic      [TimeWidth-1:0] div_quotient_i,
  output logic                      out_valid_o,
  output pred_out_t                 out_o,
  input  logic                      out_ready_i
);

  localparam int unsigned Terms = Cfg.terms;
  localparam int unsigned Products = Cfg.products;
  localparam int unsigned Edges = 2 * Terms;
  localparam int unsigned Samples = 2;

  typedef enum logic [3:0] {
    PieceIdle,
    PieceScan,
    PieceCheck,
    PieceDivide,
    PieceWait,
    PieceMultiply,
    PieceSum,
    PieceEmit,
    PieceLast
  } piece_state_e;

  // job setup
  logic setup_ready;
  logic value_int;
  logic nan_fails;
  logic [Terms-1:0] value_term;
  logic [Terms-1:0] time_term;
  logic [Terms-1:0] quality_term;
  logic [Terms-1:0][ValueWidth-1:0] value_low;
  logic [Terms-1:0][ValueWidth-1:0] value_high;
  logic [Terms-1:0][QualityWidth-1:0] quality_low;
  logic [Terms-1:0][QualityWidth-1:0] quality_high;
  logic [Terms-1:0] high_is_max;
  logic [Edges-1:0][TimeWidth-1:0] term_edge;
  logic [Edges-1:0] term_edge_valid;
  logic [Edges-1:0][TimeWidth-1:0] sorted_edge;
  logic [Edges-1:0] sorted_valid;
  logic [Products-1:0] product_used;
  logic [Products-1:0][Terms-1:0] product_use;
  logic [Products-1:0][Terms-1:0] product_negate;

  // pipeline control
  logic flush;
  logic take;
  logic a_ready;
  logic b_ready;
  logic c_ready;
  logic d_ready;
  logic d_done;
  logic out_free;
  logic out_load;

  // stage a: element, value and quality terms
  logic a_valid_q;
  elem_t a_elem_q;
  logic [Samples-1:0][ValueWidth-1:0] a_value;
  logic [Samples-1:0][ValueWidth-1:0] a_float_key;
  logic [Samples-1:0][ValueWidth-1:0] a_key;
  logic [Samples-1:0] a_nan;
  logic [Samples-1:0][Terms-1:0] a_fixed_hit;
  logic [TimeWidth-1:0] a_next_time;
  span_parts_t a_parts;

  // stage b: span of the run, time terms
  logic b_valid_q;
  elem_t b_elem_q;
  logic [Samples-1:0][Terms-1:0] b_fixed_hit_q;
  logic [TimeWidth-1:0] b_next_time_q;
  span_parts_t b_parts_q;
  logic [Edges-1:0] b_after_start;
  logic [Edges-1:0] b_after_next;
  logic [Samples-1:0][Terms-1:0] b_time_hit;

  // stage c: last sample time, predicate
  logic c_valid_q;
  elem_t c_elem_q;
  logic [Terms-1:0] c_fixed_hit_q;
  logic [Samples-1:0][Terms-1:0] c_hit_q;
  logic [TimeWidth-1:0] c_next_time_q;
  logic [TimeWidth-1:0] c_span_q;
  logic [Edges-1:0] c_after_start_q;
  logic [Samples-1:0] c_match;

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
  logic piece_match_q;
  logic [TimeWidth-1:0] next_edge_q;
  logic next_found_q;
  logic [TimeWidth-1:0] dividend_q;
  span_parts_t piece_parts_q;
  logic [TimeWidth-1:0] piece_span_q;
  logic discard_q;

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

  mcs_pred_setup #(
    .Terms   (Terms),
    .Products(Products)
  ) u_setup (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .job_i           (job_i),
    .job_start_i     (job_start_i),
    .ready_o         (setup_ready),
    .value_int_o     (value_int),
    .nan_fails_o     (nan_fails),
    .value_term_o    (value_term),
    .time_term_o     (time_term),
    .quality_term_o  (quality_term),
    .value_low_o     (value_low),
    .value_high_o    (value_high),
    .quality_low_o   (quality_low),
    .quality_high_o  (quality_high),
    .high_is_max_o   (high_is_max),
    .edge_o          (term_edge),
    .edge_valid_o    (term_edge_valid),
    .sorted_edge_o   (sorted_edge),
    .sorted_valid_o  (sorted_valid),
    .product_used_o  (product_used),
    .product_use_o   (product_use),
    .product_negate_o(product_negate)
  );

  // handshakes
  assign flush = abort_i || job_start_i;
  assign out_free = !out_valid_q || out_ready_i;
  assign d_ready = !d_valid_q || d_done;
  assign c_ready = !c_valid_q || d_ready;
  assign b_ready = !b_valid_q || c_ready;
  assign a_ready = !a_valid_q || b_ready;

  // elements offered during an abort are taken and dropped
  assign elem_ready_o = abort_i || (setup_ready && !job_start_i && a_ready);
  assign take = elem_valid_i && elem_ready_o && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
    end else if (flush) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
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
      if (d_ready) begin
        d_valid_q <= c_valid_q;
      end
    end
  end

  // stage a
  assign a_value[0] = a_elem_q.value0;
  assign a_value[1] = a_elem_q.value1;

  for (genvar s = 0; s < Samples; s++) begin : g_sample
    mcs_float_key u_key (
      .bits_i(a_value[s]),
      .key_o (a_float_key[s])
    );

    assign a_key[s] = value_int ? (a_value[s] ^ 32'h8000_0000) : a_float_key[s];
    assign a_nan[s] = nan_fails && is_nan(a_value[s]);

    for (genvar t = 0; t < Terms; t++) begin : g_term
      assign a_fixed_hit[s][t] =
          (value_term[t] && !a_nan[s] && (value_low[t] <= a_key[s]) &&
           (a_key[s] <= value_high[t])) ||
          (quality_term[t] && (quality_low[t] <= a_elem_q.quality) &&
           (a_elem_q.quality <= quality_high[t]));
    end
  end

  assign a_next_time = a_elem_q.time_start + a_elem_q.step;
  assign a_parts = span_parts(a_elem_q.count - 1'b1, a_elem_q.step);

  always_ff @(posedge clk_i) begin
    if (a_ready) begin
      a_elem_q <= elem_i;
    end
    if (b_ready) begin
      b_elem_q <= a_elem_q;
      b_fixed_hit_q <= a_fixed_hit;
      b_next_time_q <= a_next_time;
      b_parts_q <= a_parts;
    end
  end

  // stage b
  for (genvar k = 0; k < Edges; k++) begin : g_edge
    assign b_after_start[k] = term_edge[k] > b_elem_q.time_start;
    assign b_after_next[k]  = term_edge[k] > b_next_time_q;
    assign d_before_last[k] = term_edge[k] <= d_last_time_q;
    assign piece_after[k]   = term_edge[k] > piece_time_q;
  end

  assign b_time_hit[0] = time_hits(b_after_start, time_term, high_is_max);
  assign b_time_hit[1] = time_hits(b_after_next, time_term, high_is_max);

  always_ff @(posedge clk_i) begin
    if (c_ready) begin
      c_elem_q <= b_elem_q;
      c_fixed_hit_q <= b_fixed_hit_q[0];
      c_hit_q[0] <= b_fixed_hit_q[0] | b_time_hit[0];
      c_hit_q[1] <= b_fixed_hit_q[1] | b_time_hit[1];
      c_next_time_q <= b_next_time_q;
      c_span_q <= span_sum(b_parts_q);
      c_after_start_q <= b_after_start & term_edge_valid;
    end
  end

  // stage c
  assign c_match[0] = evaluate(c_hit_q[0], product_used, product_use, product_negate);
  assign c_match[1] = evaluate(c_hit_q[1], product_used, product_use, product_negate);

  always_ff @(posedge clk_i) begin
    if (d_ready) begin
      d_elem_q <= c_elem_q;
      d_fixed_hit_q <= c_fixed_hit_q;
      d_match_q <= c_match;
      d_next_time_q <= c_next_time_q;
      d_last_time_q <= c_elem_q.time_start + c_span_q;
      d_after_start_q <= c_after_start_q;
    end
  end

  // stage d: a run with an edge strictly inside goes to the piece walk
  assign d_split = (d_elem_q.kind == ElemRun) && ((d_after_start_q & d_before_last) != '0);

  // next edge after the piece start, the sorted list makes the hits a thermometer code
  for (genvar k = 0; k < Edges; k++) begin : g_scan
    assign scan_after[k] = sorted_valid[k] && (sorted_edge[k] > piece_time_q);
    if (k == 0) begin : g_bottom
      assign scan_first[k] = scan_after[k];
    end else begin : g_upper
      assign scan_first[k] = scan_after[k] && !scan_after[k-1];
    end
  end

  always_comb begin
    scan_edge = '0;
    for (int unsigned k = 0; k < Edges; k++) begin
      scan_edge |= scan_first[k] ? sorted_edge[k] : '0;
    end
  end

  assign piece_hit = d_fixed_hit_q | time_hits(piece_after_q, time_term, high_is_max);
  assign quotient_fits = div_quotient_i < TimeWidth'(piece_left_q - 1'b1);

  always_comb begin
    d_done   = 1'b0;
    out_load = 1'b0;
    unique case (piece_state_q)
      PieceIdle: begin
        if (d_valid_q && !d_split) begin
          out_load = out_free;
          d_done   = out_free;
        end
      end
      PieceEmit: begin
        out_load = out_free;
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
    end else begin
      if (flush) begin
        piece_state_q <= PieceIdle;
      end else begin
        unique case (piece_state_q)
          PieceIdle: begin
            if (d_valid_q && d_split) begin
              piece_state_q <= PieceScan;
            end
          end
          PieceScan: begin
            piece_state_q <= PieceCheck;
          end
          PieceCheck: begin
            if (next_found_q && (next_edge_q <= d_last_time_q)) begin
              piece_state_q <= PieceDivide;
            end else begin
              piece_state_q <= PieceLast;
            end
          end
          PieceDivide: begin
            if (div_req_valid_o && div_req_ready_i) begin
              piece_state_q <= PieceWait;
            end
          end
          PieceWait: begin
            if (div_rsp_valid_i) begin
              piece_state_q <= quotient_fits ? PieceMultiply : PieceLast;
            end
          end
          PieceMultiply: begin
            piece_state_q <= PieceSum;
          end
          PieceSum: begin
            piece_state_q <= PieceEmit;
          end
          PieceEmit: begin
            if (out_free) begin
              piece_state_q <= PieceScan;
            end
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
      end else if (flush && (((piece_state_q == PieceWait) && !div_rsp_valid_i) ||
                             (div_req_valid_o && div_req_ready_i))) begin
        discard_q <= 1'b1;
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
        dividend_q    <= next_edge_q + ~piece_time_q;
        piece_match_q <= evaluate(piece_hit, product_used, product_use, product_negate);
      end
      PieceWait: begin
        piece_count_q <= div_quotient_i[SampleCountWidth-1:0] + 1'b1;
      end
      PieceMultiply: begin
        piece_parts_q <= span_parts(piece_count_q, d_elem_q.step);
      end
      PieceSum: begin
        piece_span_q <= span_sum(piece_parts_q);
      end
      PieceEmit: begin
        if (out_free) begin
          piece_time_q <= piece_time_q + piece_span_q;
          piece_left_q <= piece_left_q - piece_count_q;
        end
      end
      default: begin
      end
    endcase
  end

  assign div_req_valid_o = (piece_state_q == PieceDivide) && !discard_q;
  assign div_dividend_o  = dividend_q;
  assign div_divisor_o   = d_elem_q.step;

  // output word
  always_comb begin
    out_next = '0;
    if (piece_state_q == PieceEmit || piece_state_q == PieceLast) begin
      out_next.piece[0].valid = 1'b1;
      out_next.piece[0].match = piece_match_q;
      out_next.piece[0].time_start = piece_time_q;
      out_next.piece[0].step = d_elem_q.step;
      out_next.piece[0].count = (piece_state_q == PieceEmit) ? piece_count_q : piece_left_q;
      out_next.piece[0].value = d_elem_q.value0;
    end else begin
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
          out_next.piece[1].valid = (d_elem_q.count > SampleCountWidth'(1));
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
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush) begin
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

  out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
    out_o
  ));

  div_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    div_req_valid_o && !div_req_ready_i |=> div_req_valid_o && $stable(
    div_dividend_o
  ) && $stable(
    div_divisor_o
  ));

  div_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    div_rsp_valid_i |-> (piece_state_q == PieceWait) || discard_q);

  piece_counts_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_o.piece[0].valid |-> out_o.piece[0].count != '0);

  end_word_has_no_piece :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_o.block_end |-> !out_o.piece[0].valid && !out_o.piece[1].valid);

  split_pieces_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_state_q == PieceEmit |-> piece_count_q != '0 && piece_count_q < piece_left_q);

endmodule
