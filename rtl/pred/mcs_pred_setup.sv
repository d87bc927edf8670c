module mcs_pred_setup
  import mcs_pkg::*;
#(
  parameter int unsigned Terms = MaxTerms,
  parameter int unsigned Products = MaxProducts,
  localparam int unsigned Edges = 2 * Terms
) (
  input  logic                                              clk_i,
  input  logic                                              rst_ni,
  input  job_t                                              job_i,
  input  logic                                              job_start_i,
  output logic                                              ready_o,
  output logic                                              value_int_o,
  output logic                                              nan_fails_o,
  output logic        [        Terms-1:0]                   value_term_o,
  output logic        [        Terms-1:0]                   time_term_o,
  output logic        [        Terms-1:0]                   quality_term_o,
  output logic        [        Terms-1:0][  ValueWidth-1:0] value_low_o,
  output logic        [        Terms-1:0][  ValueWidth-1:0] value_high_o,
  output logic        [        Terms-1:0][QualityWidth-1:0] quality_low_o,
  output logic        [        Terms-1:0][QualityWidth-1:0] quality_high_o,
  output logic        [        Terms-1:0]                   high_is_max_o,
  output logic        [        Edges-1:0][   TimeWidth-1:0] edge_o,
  output logic        [        Edges-1:0]                   edge_valid_o,
  output logic        [        Edges-1:0][   TimeWidth-1:0] sorted_edge_o,
  output logic        [        Edges-1:0]                   sorted_valid_o,
  output logic        [     Products-1:0]                   product_used_o,
  output logic        [     Products-1:0]                   product_hold_o,
  output logic        [     Products-1:0]                   product_recovery_o,
  output logic        [     Products-1:0][       Terms-1:0] product_use_o,
  output logic        [     Products-1:0][       Terms-1:0] product_negate_o,
  output value_edge_t [MaxValueEdges-1:0]                   value_edge_o,
  output logic        [MaxValueEdges-1:0]                   value_edge_valid_o
);

  localparam int unsigned PassWidth = $clog2(Edges + 1);

  logic [Terms-1:0][ValueWidth-1:0] low_float_key;
  logic [Terms-1:0][ValueWidth-1:0] high_float_key;
  logic [Terms-1:0] term_used;
  logic [Products-1:0] product_used;
  logic [Products-1:0] product_recovery;
  logic [Edges-1:0][TimeWidth-1:0] job_edge;
  logic [Edges-1:0] job_edge_valid;

  logic [PassWidth-1:0] passes_left_q;
  logic odd_pass_q;
  logic bump_q;
  logic [Edges-1:0][TimeWidth-1:0] sort_edge_q;
  logic [Edges-1:0] sort_valid_q;

  logic compact_q;
  value_edge_t [Edges-1:0] value_edge_q;
  logic [Edges-1:0] value_valid_q;
  logic [Edges-1:0] value_keep;
  logic [Edges-1:0][PassWidth-1:0] value_place;
  value_edge_t [Edges-1:0] value_packed;
  logic [Edges-1:0] value_packed_valid;

  // invalid edges sort to the top
  function automatic logic swap(input logic lower_valid, input logic [TimeWidth-1:0] lower_edge,
                                input logic upper_valid, input logic [TimeWidth-1:0] upper_edge);
    if (!lower_valid) begin
      return upper_valid;
    end
    return upper_valid && (upper_edge < lower_edge);
  endfunction

  function automatic logic value_swap(input logic lower_valid, input value_edge_t lower_edge,
                                      input logic upper_valid, input value_edge_t upper_edge);
    if (!lower_valid) begin
      return upper_valid;
    end
    return upper_valid && (upper_edge < lower_edge);
  endfunction

  // bound keys
  for (genvar t = 0; t < Terms; t++) begin : g_key
    mcs_float_key u_low_key (
      .bits_i(job_i.terms[t].low[ValueWidth-1:0]),
      .key_o (low_float_key[t])
    );

    mcs_float_key u_high_key (
      .bits_i(job_i.terms[t].high[ValueWidth-1:0]),
      .key_o (high_float_key[t])
    );

    assign term_used[t] = (4'(t) < job_i.term_count);

    // edges of 0 and 2^64 are left out, because neither can fall strictly inside a run
    assign job_edge[2*t] = job_i.terms[t].low;
    assign job_edge[2*t+1] = job_i.terms[t].high;
    assign job_edge_valid[2*t] = term_used[t] && (job_i.terms[t].kind == TermTime) &&
        (job_i.terms[t].low != '0);
    assign job_edge_valid[2*t+1] = term_used[t] && (job_i.terms[t].kind == TermTime) &&
        (job_i.terms[t].high != '1);
  end

  // hold and recovery products
  for (genvar p = 0; p < Products; p++) begin : g_product
    assign product_used[p] = (4'(p) < job_i.product_count);
    assign product_recovery[p] = product_used[p] && job_i.pattern_job && job_i.recovery_mask[p];
  end

  // per-job registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_int_o <= 1'b0;
      nan_fails_o <= 1'b0;
      value_term_o <= '0;
      time_term_o <= '0;
      quality_term_o <= '0;
      high_is_max_o <= '0;
      edge_valid_o <= '0;
      product_used_o <= '0;
      product_hold_o <= '0;
      product_recovery_o <= '0;
      product_use_o <= '0;
      product_negate_o <= '0;
    end else if (job_start_i) begin
      value_int_o <= job_i.value_int;
      nan_fails_o <= !job_i.value_int && !job_i.nan_ordered;
      for (int unsigned t = 0; t < Terms; t++) begin
        value_term_o[t] <= term_used[t] && (job_i.terms[t].kind == TermValue);
        time_term_o[t] <= term_used[t] && (job_i.terms[t].kind == TermTime);
        quality_term_o[t] <= term_used[t] && (job_i.terms[t].kind == TermQuality);
        high_is_max_o[t] <= (job_i.terms[t].high == '1);
      end
      edge_valid_o <= job_edge_valid;
      for (int unsigned p = 0; p < Products; p++) begin
        product_used_o[p] <= product_used[p];
        product_hold_o[p] <= product_used[p] && !product_recovery[p];
        product_recovery_o[p] <= product_recovery[p];
        product_use_o[p] <= job_i.products[p].use_mask[Terms-1:0] & term_used;
        product_negate_o[p] <= job_i.products[p].negate_mask[Terms-1:0] & term_used;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_start_i) begin
      for (int unsigned t = 0; t < Terms; t++) begin
        value_low_o[t] <= job_i.value_int ? (job_i.terms[t].low[ValueWidth-1:0] ^ 32'h8000_0000)
                                          : low_float_key[t];
        value_high_o[t] <= job_i.value_int ? (job_i.terms[t].high[ValueWidth-1:0] ^ 32'h8000_0000)
                                           : high_float_key[t];
        quality_low_o[t] <= job_i.terms[t].low[QualityWidth-1:0];
        quality_high_o[t] <= job_i.terms[t].high[QualityWidth-1:0];
      end
      edge_o <= job_edge;
    end else if (bump_q) begin
      for (int unsigned t = 0; t < Terms; t++) begin
        edge_o[2*t+1] <= edge_o[2*t+1] + 1'b1;
      end
    end
  end

  // bound bump and odd-even edge sort
  // the high bounds take their + 1 a cycle after loading, to keep the add off the job port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bump_q <= 1'b0;
      passes_left_q <= '0;
      odd_pass_q <= 1'b0;
      sort_valid_q <= '0;
    end else if (job_start_i) begin
      bump_q <= 1'b1;
      passes_left_q <= PassWidth'(Edges);
      odd_pass_q <= 1'b0;
      sort_valid_q <= job_edge_valid;
    end else if (bump_q) begin
      bump_q <= 1'b0;
    end else if (passes_left_q != '0) begin
      passes_left_q <= passes_left_q - 1'b1;
      odd_pass_q <= !odd_pass_q;
      for (int unsigned k = 0; k + 1 < Edges; k++) begin
        if (k[0] == odd_pass_q && swap(
            sort_valid_q[k], sort_edge_q[k], sort_valid_q[k+1], sort_edge_q[k+1]
          )) begin
          sort_valid_q[k]   <= sort_valid_q[k+1];
          sort_valid_q[k+1] <= sort_valid_q[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_start_i) begin
      sort_edge_q <= job_edge;
    end else if (bump_q) begin
      for (int unsigned t = 0; t < Terms; t++) begin
        sort_edge_q[2*t+1] <= sort_edge_q[2*t+1] + 1'b1;
      end
    end else if (passes_left_q != '0) begin
      for (int unsigned k = 0; k + 1 < Edges; k++) begin
        if (k[0] == odd_pass_q && swap(
            sort_valid_q[k], sort_edge_q[k], sort_valid_q[k+1], sort_edge_q[k+1]
          )) begin
          sort_edge_q[k]   <= sort_edge_q[k+1];
          sort_edge_q[k+1] <= sort_edge_q[k];
        end
      end
    end
  end

  // integer value edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compact_q <= 1'b0;
      value_valid_q <= '0;
    end else if (job_start_i) begin
      compact_q <= 1'b0;
      for (int unsigned t = 0; t < Terms; t++) begin
        value_valid_q[2*t] <= job_i.value_int && term_used[t] && (job_i.terms[t].kind == TermValue);
        value_valid_q[2*t+1] <= job_i.value_int && term_used[t] &&
            (job_i.terms[t].kind == TermValue);
      end
    end else if (bump_q) begin
      for (int unsigned t = 0; t < Terms; t++) begin
        if ($signed(value_edge_q[2*t]) > $signed(value_edge_q[2*t+1])) begin
          value_valid_q[2*t]   <= 1'b0;
          value_valid_q[2*t+1] <= 1'b0;
        end
      end
    end else if (passes_left_q != '0) begin
      compact_q <= (passes_left_q == PassWidth'(1));
      for (int unsigned k = 0; k + 1 < Edges; k++) begin
        if (k[0] == odd_pass_q && value_swap(
            value_valid_q[k], value_edge_q[k], value_valid_q[k+1], value_edge_q[k+1]
          )) begin
          value_valid_q[k]   <= value_valid_q[k+1];
          value_valid_q[k+1] <= value_valid_q[k];
        end
      end
    end else if (compact_q) begin
      compact_q <= 1'b0;
      value_valid_q <= value_packed_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_start_i) begin
      for (int unsigned t = 0; t < Terms; t++) begin
        value_edge_q[2*t]   <= value_edge_t'($signed(job_i.terms[t].low[ValueWidth-1:0]));
        value_edge_q[2*t+1] <= value_edge_t'($signed(job_i.terms[t].high[ValueWidth-1:0]));
      end
    end else if (bump_q) begin
      for (int unsigned t = 0; t < Terms; t++) begin
        value_edge_q[2*t+1] <= value_edge_q[2*t+1] + 1'b1;
      end
    end else if (passes_left_q != '0) begin
      for (int unsigned k = 0; k + 1 < Edges; k++) begin
        if (k[0] == odd_pass_q && value_swap(
            value_valid_q[k], value_edge_q[k], value_valid_q[k+1], value_edge_q[k+1]
          )) begin
          value_edge_q[k]   <= value_edge_q[k+1];
          value_edge_q[k+1] <= value_edge_q[k];
        end
      end
    end else if (compact_q) begin
      value_edge_q <= value_packed;
    end
  end

  // drop repeats and pack down
  always_comb begin
    logic [PassWidth-1:0] place;
    place = '0;
    value_keep = value_valid_q;
    for (int unsigned k = 1; k < Edges; k++) begin
      if (value_valid_q[k-1] && (value_edge_q[k] == value_edge_q[k-1])) begin
        value_keep[k] = 1'b0;
      end
    end
    for (int unsigned k = 0; k < Edges; k++) begin
      value_place[k] = place;
      place += PassWidth'(value_keep[k]);
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < Edges; j++) begin
      value_packed[j] = '0;
      value_packed_valid[j] = 1'b0;
      for (int unsigned k = j; k < Edges; k++) begin
        if (value_keep[k] && value_place[k] == PassWidth'(j)) begin
          value_packed[j] = value_packed[j] | value_edge_q[k];
          value_packed_valid[j] = 1'b1;
        end
      end
    end
  end

  for (genvar j = 0; j < MaxValueEdges; j++) begin : g_value_edge
    if (j < Edges) begin : g_used
      assign value_edge_o[j] = value_edge_q[j];
      assign value_edge_valid_o[j] = value_valid_q[j];
    end else begin : g_unused
      assign value_edge_o[j] = '0;
      assign value_edge_valid_o[j] = 1'b0;
    end
  end

  assign ready_o = (passes_left_q == '0) && !bump_q && !compact_q;
  assign sorted_edge_o = sort_edge_q;
  assign sorted_valid_o = sort_valid_q;

  // the two classes split the products in use
  product_classes_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (product_hold_o & product_recovery_o) == '0);

  product_classes_cover :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (product_hold_o | product_recovery_o) == product_used_o);

  valid_edges_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ready_o |-> ((sort_valid_q >> 1) & ~sort_valid_q) == '0);

  for (genvar k = 0; k + 1 < Edges; k++) begin : g_sorted
    edges_ascending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_o && sort_valid_q[k+1] |-> sort_edge_q[k] <= sort_edge_q[k+1]);
  end

  value_edges_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ready_o |-> ((value_valid_q >> 1) & ~value_valid_q) == '0);

  for (genvar k = 0; k + 1 < Edges; k++) begin : g_value_sorted
    value_edges_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_o && value_valid_q[k+1] |-> value_edge_q[k] < value_edge_q[k+1]);
  end

`ifndef SYNTHESIS
  initial
    assert (Terms <= MaxTerms && Products <= MaxProducts)
    else $fatal(1, "predicate larger than a job descriptor holds");
`endif

endmodule
