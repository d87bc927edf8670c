module mcs_pred_lane
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  job_t                            job_i,
  input  logic                            job_start_i,
  input  logic                            abort_i,
  input  logic                            elem_valid_i,
  input  elem_t                           elem_i,
  output logic                            elem_ready_o,
  output value_edge_t [MaxValueEdges-1:0] value_edge_o,
  output logic        [MaxValueEdges-1:0] value_edge_valid_o,
  output logic                            div_req_valid_o,
  output logic        [    TimeWidth-1:0] div_dividend_o,
  output logic        [    TimeWidth-1:0] div_divisor_o,
  input  logic                            div_req_ready_i,
  input  logic                            div_rsp_valid_i,
  input  logic        [    TimeWidth-1:0] div_quotient_i,
  input  logic        [    TimeWidth-1:0] div_remainder_i,
  output logic                            out_valid_o,
  output pred_out_t                       out_o,
  input  logic                            out_ready_i
);

  localparam int unsigned Terms = Cfg.terms;
  localparam int unsigned Products = Cfg.products;
  localparam int unsigned Edges = 2 * Terms;
  localparam int unsigned Samples = 2;

  logic flush;
  logic windows;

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
  logic [Products-1:0] product_hold;
  logic [Products-1:0] product_recovery;
  logic [Products-1:0][Terms-1:0] product_use;
  logic [Products-1:0][Terms-1:0] product_negate;

  // ramp splitter to evaluation
  logic split_elem_valid;
  logic split_elem_ready;
  logic word_valid;
  split_word_t word;
  logic word_ready;

  // evaluation pipeline to piece walk
  logic c_valid;
  elem_t c_elem;
  ramp_piece_t [1:0] c_piece;
  logic c_second_piece;
  logic [Samples-1:0][Terms-1:0] c_fixed_hit;
  logic [Samples-1:0] c_match;
  logic [Samples-1:0] c_recovery;
  logic [TimeWidth-1:0] c_next_time;
  logic [TimeWidth-1:0] c_last_time;
  logic [Edges-1:0] c_after_start;
  logic d_ready;

  mcs_pred_setup #(
    .Terms   (Terms),
    .Products(Products)
  ) u_setup (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .job_i             (job_i),
    .job_start_i       (job_start_i),
    .ready_o           (setup_ready),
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
    .product_hold_o    (product_hold),
    .product_recovery_o(product_recovery),
    .product_use_o     (product_use),
    .product_negate_o  (product_negate),
    .value_edge_o      (value_edge_o),
    .value_edge_valid_o(value_edge_valid_o)
  );

  assign flush = abort_i || job_start_i;
  assign windows = job_i.join_job && !job_i.join_phase_b;

  // elements offered during an abort are taken and dropped
  assign split_elem_valid = elem_valid_i && setup_ready && !flush;
  assign elem_ready_o = abort_i || (setup_ready && !job_start_i && split_elem_ready);

  mcs_ramp_split u_split (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (flush),
    .value_edge_i      (value_edge_o),
    .value_edge_valid_i(value_edge_valid_o),
    .elem_valid_i      (split_elem_valid),
    .elem_i            (elem_i),
    .elem_ready_o      (split_elem_ready),
    .word_valid_o      (word_valid),
    .word_o            (word),
    .word_ready_i      (word_ready)
  );

  mcs_pred_eval #(
    .Terms   (Terms),
    .Products(Products)
  ) u_eval (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (flush),
    .windows_i         (windows),
    .value_int_i       (value_int),
    .nan_fails_i       (nan_fails),
    .value_term_i      (value_term),
    .time_term_i       (time_term),
    .quality_term_i    (quality_term),
    .value_low_i       (value_low),
    .value_high_i      (value_high),
    .quality_low_i     (quality_low),
    .quality_high_i    (quality_high),
    .high_is_max_i     (high_is_max),
    .term_edge_i       (term_edge),
    .term_edge_valid_i (term_edge_valid),
    .product_hold_i    (product_hold),
    .product_recovery_i(product_recovery),
    .product_use_i     (product_use),
    .product_negate_i  (product_negate),
    .word_valid_i      (word_valid),
    .word_i            (word),
    .word_ready_o      (word_ready),
    .c_valid_o         (c_valid),
    .c_elem_o          (c_elem),
    .c_piece_o         (c_piece),
    .c_second_piece_o  (c_second_piece),
    .c_fixed_hit_o     (c_fixed_hit),
    .c_match_o         (c_match),
    .c_recovery_o      (c_recovery),
    .c_next_time_o     (c_next_time),
    .c_last_time_o     (c_last_time),
    .c_after_start_o   (c_after_start),
    .d_ready_i         (d_ready)
  );

  mcs_piece_walk #(
    .Terms   (Terms),
    .Products(Products)
  ) u_walk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .job_i             (job_i),
    .job_start_i       (job_start_i),
    .flush_i           (flush),
    .time_term_i       (time_term),
    .high_is_max_i     (high_is_max),
    .term_edge_i       (term_edge),
    .sorted_edge_i     (sorted_edge),
    .sorted_valid_i    (sorted_valid),
    .product_hold_i    (product_hold),
    .product_recovery_i(product_recovery),
    .product_use_i     (product_use),
    .product_negate_i  (product_negate),
    .c_valid_i         (c_valid),
    .c_elem_i          (c_elem),
    .c_piece_i         (c_piece),
    .c_second_piece_i  (c_second_piece),
    .c_fixed_hit_i     (c_fixed_hit),
    .c_match_i         (c_match),
    .c_recovery_i      (c_recovery),
    .c_next_time_i     (c_next_time),
    .c_last_time_i     (c_last_time),
    .c_after_start_i   (c_after_start),
    .d_ready_o         (d_ready),
    .div_req_valid_o   (div_req_valid_o),
    .div_dividend_o    (div_dividend_o),
    .div_divisor_o     (div_divisor_o),
    .div_req_ready_i   (div_req_ready_i),
    .div_rsp_valid_i   (div_rsp_valid_i),
    .div_quotient_i    (div_quotient_i),
    .div_remainder_i   (div_remainder_i),
    .out_valid_o       (out_valid_o),
    .out_o             (out_o),
    .out_ready_i       (out_ready_i)
  );

  // element handshake
  elem_taken_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_i && elem_ready_o && !abort_i |-> setup_ready);

  nothing_split_during_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |-> !split_elem_valid);

  split_only_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) split_elem_valid |-> setup_ready);

  taken_by_splitter :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_i && elem_ready_o && !abort_i |-> split_elem_valid && split_elem_ready);

  // classes
  for (genvar i = 0; i < 2; i++) begin : g_class
    out_classes_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_o.piece[i].valid |-> !(out_o.piece[i].match && out_o.piece[i].recovery));

    no_recovery_outside_patterns :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
      out_valid_o && out_o.piece[i].valid && !(job_i.pattern_job && job_i.recovery_mask != '0) |->
          !out_o.piece[i].recovery);
  end

  recovery_products_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    setup_ready |-> (product_recovery & ~product_used) == '0);

  split_only_when_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    split_elem_valid && split_elem_ready |-> elem_ready_o);

endmodule
