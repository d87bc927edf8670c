module mcs_zone_eval
  import mcs_pkg::*;
#(
  parameter type tag_t = logic
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // verilator lint_off UNUSEDSIGNAL
  // only the predicate and value type fields of the job are read
  input  job_t                    job_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                    in_valid_i,
  input  logic [  ValueWidth-1:0] in_min_value_i,
  input  logic [  ValueWidth-1:0] in_max_value_i,
  input  logic [QualityWidth-1:0] in_quality_low_i,
  input  logic [QualityWidth-1:0] in_quality_high_i,
  input  logic [   TimeWidth-1:0] in_base_time_i,
  input  logic                    in_next_valid_i,
  input  logic [   TimeWidth-1:0] in_next_end_i,
  input  tag_t                    in_tag_i,
  output logic                    out_valid_o,
  output logic                    out_pruned_o,
  output tag_t                    out_tag_o
);

  localparam logic [ValueWidth-1:0] NegativeInfinity = 32'hff80_0000;
  localparam logic [ValueWidth-1:0] PositiveInfinity = 32'h7f80_0000;
  localparam int unsigned CompareSegment = 16;
  localparam int unsigned CompareSegments = TimeWidth / CompareSegment;

  // segment compares side by side, so no full-width borrow follows the kind select
  function automatic logic less(input logic [TimeWidth-1:0] a, input logic [TimeWidth-1:0] b);
    logic result;

    result = 1'b0;
    for (int unsigned k = 0; k < CompareSegments; k++) begin
      if (a[CompareSegment*k+:CompareSegment] != b[CompareSegment*k+:CompareSegment]) begin
        result = a[CompareSegment*k+:CompareSegment] < b[CompareSegment*k+:CompareSegment];
      end
    end
    return result;
  endfunction

  // term bounds in compare form, refreshed every cycle from the stable job
  logic [MaxTerms-1:0][TimeWidth-1:0] term_low_q;
  logic [MaxTerms-1:0][TimeWidth-1:0] term_high_q;
  logic [MaxTerms-1:0] term_empty_q;
  logic [MaxTerms-1:0][1:0] term_kind_q;
  logic [MaxTerms-1:0] term_present_q;
  logic [MaxProducts-1:0] product_present_q;
  logic nan_fails_q;
  logic [MaxTerms-1:0][TimeWidth-1:0] term_low;
  logic [MaxTerms-1:0][TimeWidth-1:0] term_high;

  for (genvar t = 0; t < MaxTerms; t++) begin : g_bound
    always_comb begin
      if (job_i.terms[t].kind == TermValue) begin
        term_low[t]  = TimeWidth'(value_key(job_i.value_int, job_i.terms[t].low[ValueWidth-1:0]));
        term_high[t] = TimeWidth'(value_key(job_i.value_int, job_i.terms[t].high[ValueWidth-1:0]));
      end else begin
        term_low[t]  = job_i.terms[t].low;
        term_high[t] = job_i.terms[t].high;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < MaxTerms; t++) begin
      term_low_q[t] <= term_low[t];
      term_high_q[t] <= term_high[t];
      // a cycle behind the bounds, so the key select and the compare do not share a stage
      term_empty_q[t] <= term_low_q[t] > term_high_q[t];
      term_kind_q[t] <= job_i.terms[t].kind;
      term_present_q[t] <= t < 32'(job_i.term_count);
    end
    for (int unsigned p = 0; p < MaxProducts; p++) begin
      product_present_q[p] <= p < 32'(job_i.product_count);
    end
    nan_fails_q <= !job_i.value_int && !job_i.nan_ordered;
  end

  // span end and value keys
  logic span_valid_q;
  logic [ValueWidth-1:0] span_min_key_q;
  logic [ValueWidth-1:0] span_max_key_q;
  logic [QualityWidth-1:0] span_quality_low_q;
  logic [QualityWidth-1:0] span_quality_high_q;
  logic [TimeWidth-1:0] span_start_q;
  logic [TimeWidth-1:0] span_end_q;
  tag_t span_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_valid_q <= 1'b0;
    end else begin
      span_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      span_min_key_q <= value_key(job_i.value_int, in_min_value_i);
      span_max_key_q <= value_key(job_i.value_int, in_max_value_i);
      span_quality_low_q <= in_quality_low_i;
      span_quality_high_q <= in_quality_high_i;
      span_start_q <= in_base_time_i;
      span_end_q <= in_next_valid_i ? in_next_end_i : '1;
      span_tag_q <= in_tag_i;
    end
  end

  // range compares per term
  logic compare_valid_q;
  logic [MaxTerms-1:0] term_false_q;
  logic [MaxTerms-1:0] term_true_q;
  tag_t compare_tag_q;
  logic reaches_nan;
  logic [MaxTerms-1:0] term_false;
  logic [MaxTerms-1:0] term_true;

  assign reaches_nan = nan_fails_q && ((span_min_key_q < float_key(
    NegativeInfinity
  )) || (span_max_key_q > float_key(
    PositiveInfinity
  )));

  for (genvar t = 0; t < MaxTerms; t++) begin : g_compare
    logic [TimeWidth-1:0] block_low;
    logic [TimeWidth-1:0] block_high;
    logic contained;
    logic disjoint;

    always_comb begin
      unique case (term_kind_q[t])
        TermValue: begin
          block_low  = TimeWidth'(span_min_key_q);
          block_high = TimeWidth'(span_max_key_q);
        end
        TermTime: begin
          block_low  = span_start_q;
          block_high = span_end_q;
        end
        default: begin
          block_low  = TimeWidth'(span_quality_low_q);
          block_high = TimeWidth'(span_quality_high_q);
        end
      endcase
    end

    assign contained = !less(block_low, term_low_q[t]) && !less(term_high_q[t], block_high);
    assign disjoint = less(term_high_q[t], block_low) || less(block_high, term_low_q[t]);
    assign term_false[t] = term_empty_q[t] || disjoint;
    // blocks that failed their bounds can have inverted ranges, false wins for them
    assign term_true[t] = contained && !term_false[t]
                          && !((term_kind_q[t] == TermValue) && reaches_nan)
                          && (term_kind_q[t] != TermInvalid);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= span_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (span_valid_q) begin
      term_false_q  <= term_false & term_present_q;
      term_true_q   <= term_true & term_present_q;
      compare_tag_q <= span_tag_q;
    end
  end

  // sum of products in three values
  logic [MaxProducts-1:0] product_false;
  logic [MaxProducts-1:0] product_true;
  logic predicate_false;

  for (genvar p = 0; p < MaxProducts; p++) begin : g_product
    logic [MaxTerms-1:0] used;
    logic [MaxTerms-1:0] negate;
    logic [MaxTerms-1:0] literal_false;
    logic [MaxTerms-1:0] literal_true;

    assign used = job_i.products[p].use_mask & term_present_q;
    assign negate = job_i.products[p].negate_mask;
    assign literal_false = (term_false_q & ~negate) | (term_true_q & negate);
    assign literal_true = (term_true_q & ~negate) | (term_false_q & negate);
    assign product_false[p] = |(used & literal_false);
    assign product_true[p] = &(~used | literal_true);
  end

  assign predicate_false = &(product_false | ~product_present_q);

  logic out_valid_q;
  logic out_pruned_q;
  tag_t out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= compare_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (compare_valid_q) begin
      out_pruned_q <= predicate_false;
      out_tag_q <= compare_tag_q;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_pruned_o = out_pruned_q;
  assign out_tag_o = out_tag_q;

  // a pruned block never has a true product
  pruned_has_no_true_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    compare_valid_q && predicate_false |-> !(|(product_true & product_present_q)));

endmodule
