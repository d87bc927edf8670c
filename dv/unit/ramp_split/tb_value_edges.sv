module tb_value_edges
  import mcs_pkg::*;
(
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic                                         job_start_i,
  input  logic                                         job_value_int_i,
  input  logic [              3:0]                     job_term_count_i,
  input  logic [     MaxTerms-1:0][               1:0] term_kind_i,
  input  logic [     MaxTerms-1:0][     TimeWidth-1:0] term_low_i,
  input  logic [     MaxTerms-1:0][     TimeWidth-1:0] term_high_i,
  output logic                                         ready_o,
  output logic [MaxValueEdges-1:0][ValueEdgeWidth-1:0] value_edge_o,
  output logic [MaxValueEdges-1:0]                     value_edge_valid_o
);

  localparam int unsigned Edges = 2 * MaxTerms;

  job_t job;
  value_edge_t [MaxValueEdges-1:0] value_edge;
  logic value_int;
  logic nan_fails;
  logic [MaxTerms-1:0] value_term;
  logic [MaxTerms-1:0] time_term;
  logic [MaxTerms-1:0] quality_term;
  logic [MaxTerms-1:0][ValueWidth-1:0] value_low;
  logic [MaxTerms-1:0][ValueWidth-1:0] value_high;
  logic [MaxTerms-1:0][QualityWidth-1:0] quality_low;
  logic [MaxTerms-1:0][QualityWidth-1:0] quality_high;
  logic [MaxTerms-1:0] high_is_max;
  logic [Edges-1:0][TimeWidth-1:0] term_edge;
  logic [Edges-1:0] term_edge_valid;
  logic [Edges-1:0][TimeWidth-1:0] sorted_edge;
  logic [Edges-1:0] sorted_valid;
  logic [MaxProducts-1:0] product_used;
  logic [MaxProducts-1:0][MaxTerms-1:0] product_use;
  logic [MaxProducts-1:0][MaxTerms-1:0] product_negate;

  always_comb begin
    job = '0;
    job.value_int = job_value_int_i;
    job.term_count = job_term_count_i;
    for (int unsigned t = 0; t < MaxTerms; t++) begin
      job.terms[t].kind = term_kind_e'(term_kind_i[t]);
      job.terms[t].low  = term_low_i[t];
      job.terms[t].high = term_high_i[t];
    end
  end

  mcs_pred_setup u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .job_i             (job),
    .job_start_i       (job_start_i),
    .ready_o           (ready_o),
    .value_int_o       (value_int),
    .nan_fails_o       (nan_fails),
    .value_term_o      (value_term),
    .time_term_o       (time_term),
    .quality_term_o    (quality_term),
    .value_low_o       (value_low),
    .value_high_o      (value_high),
    .quality_low_o     (quality_low),
    .quality_high_o    (quality_high),
    .high_is_max_o     (high_is_max),
    .edge_o            (term_edge),
    .edge_valid_o      (term_edge_valid),
    .sorted_edge_o     (sorted_edge),
    .sorted_valid_o    (sorted_valid),
    .product_used_o    (product_used),
    .product_use_o     (product_use),
    .product_negate_o  (product_negate),
    .value_edge_o      (value_edge),
    .value_edge_valid_o(value_edge_valid_o)
  );

  for (genvar j = 0; j < MaxValueEdges; j++) begin : g_edge
    assign value_edge_o[j] = value_edge[j];
  end

endmodule
