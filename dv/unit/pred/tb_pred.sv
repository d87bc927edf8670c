module tb_pred
  import mcs_pkg::*;
(
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic                                         job_start_i,
  input  logic                                         abort_i,
  input  logic                                         job_value_int_i,
  input  logic                                         job_nan_ordered_i,
  input  logic [                   3:0]                job_term_count_i,
  input  logic [                   3:0]                job_product_count_i,
  input  logic                                         job_pattern_i,
  input  logic [       MaxProducts-1:0]                job_recovery_mask_i,
  input  logic [          MaxTerms-1:0][          1:0] term_kind_i,
  input  logic [          MaxTerms-1:0][TimeWidth-1:0] term_low_i,
  input  logic [          MaxTerms-1:0][TimeWidth-1:0] term_high_i,
  input  logic [       MaxProducts-1:0][ MaxTerms-1:0] product_use_i,
  input  logic [       MaxProducts-1:0][ MaxTerms-1:0] product_negate_i,
  input  logic [  BucketCountWidth-1:0]                job_bucket_count_i,
  input  logic [         TimeWidth-1:0]                job_bucket_origin_i,
  input  logic [         TimeWidth-1:0]                job_bucket_width_i,
  input  logic                                         elem_valid_i,
  input  logic [                   1:0]                elem_kind_i,
  input  logic [  SampleCountWidth-1:0]                elem_count_i,
  input  logic [        ValueWidth-1:0]                elem_value0_i,
  input  logic [        ValueWidth-1:0]                elem_value1_i,
  input  logic [        ValueWidth-1:0]                elem_slope_i,
  input  logic                                         elem_crossing_i,
  input  logic [         TimeWidth-1:0]                elem_time_i,
  input  logic [         TimeWidth-1:0]                elem_step_i,
  input  logic [      QualityWidth-1:0]                elem_quality_i,
  input  logic [                   7:0]                elem_status_i,
  input  logic [PayloadLengthWidth-1:0]                elem_offset_i,
  input  logic [  BucketCountWidth-1:0]                elem_bucket_pos_i,
  input  logic [   BucketEdgeWidth-1:0]                elem_bucket_edge_i,
  output logic                                         elem_ready_o,
  output logic                                         pred_take_o,
  output logic                                         pred_block_end_o,
  output logic [                   1:0]                piece_valid_o,
  output logic [                   1:0]                piece_match_o,
  output logic [                   1:0]                piece_recovery_o,
  output logic [                   1:0]                piece_linear_o,
  output logic [         TimeWidth-1:0]                piece0_time_o,
  output logic [         TimeWidth-1:0]                piece1_time_o,
  output logic [         TimeWidth-1:0]                piece0_step_o,
  output logic [         TimeWidth-1:0]                piece1_step_o,
  output logic [  SampleCountWidth-1:0]                piece0_count_o,
  output logic [  SampleCountWidth-1:0]                piece1_count_o,
  output logic [        ValueWidth-1:0]                piece0_value_o,
  output logic [        ValueWidth-1:0]                piece1_value_o,
  output logic [        ValueWidth-1:0]                piece0_last_o,
  output logic [        ValueWidth-1:0]                piece1_last_o,
  output logic [          ValueWidth:0]                piece0_sum_o,
  output logic [          ValueWidth:0]                piece1_sum_o,
  output logic [  BucketCountWidth-1:0]                piece0_pos_o,
  output logic [  BucketCountWidth-1:0]                piece1_pos_o,
  input  logic                                         other_req_valid_i,
  input  logic [         TimeWidth-1:0]                other_dividend_i,
  input  logic [         TimeWidth-1:0]                other_divisor_i,
  output logic                                         other_req_ready_o,
  output logic                                         other_rsp_valid_o,
  output logic [         TimeWidth-1:0]                div_quotient_o,
  output logic [         TimeWidth-1:0]                div_remainder_o,
  output logic                                         lane_div_grant_o,
  input  logic                                         rec_ready_i,
  output logic                                         rec_valid_o,
  output logic [                   1:0]                rec_kind_o,
  output logic [         TimeWidth-1:0]                rec_start_o,
  output logic [         TimeWidth-1:0]                rec_end_o,
  output logic [    SampleCountWidth:0]                rec_count_o,
  output logic                                         rec_at_first_o,
  output logic                                         rec_at_last_o,
  output logic                                         rec_recovery_o,
  output logic [  BucketIndexWidth-1:0]                rec_bucket_o,
  input  logic                                         sum_ready_i,
  output logic                                         sum_valid_o,
  output logic [                   7:0]                sum_status_o,
  output logic [PayloadLengthWidth-1:0]                sum_offset_o,
  output logic [    SampleCountWidth:0]                sum_count_o,
  output logic [         TimeWidth-1:0]                sum_time_in_range_o,
  output logic [        ValueWidth-1:0]                sum_min_o,
  output logic [        ValueWidth-1:0]                sum_max_o,
  output logic [         TimeWidth-1:0]                sum_first_time_o,
  output logic [        ValueWidth-1:0]                sum_first_value_o,
  output logic [         TimeWidth-1:0]                sum_last_time_o,
  output logic [        ValueWidth-1:0]                sum_last_value_o,
  output logic [                  63:0]                sum_total_o,
  output logic                                         sum_overflow_o
);

  job_t job;
  elem_t elem;
  logic [1:0] div_req_valid;
  logic [1:0][TimeWidth-1:0] div_dividend;
  logic [1:0][TimeWidth-1:0] div_divisor;
  logic [1:0] div_req_ready;
  logic [1:0] div_rsp_valid;
  logic pred_valid;
  pred_out_t pred_out;
  logic pred_ready;
  logic span_valid;
  mcs_pred_pkg::span_word_t span_word;
  logic build_ready;
  logic agg_ready;
  logic build_valid;
  record_t build_record;
  logic build_record_ready;
  logic part_valid;
  record_t part;
  logic part_ready;
  logic push_valid;
  record_t push_record;
  logic push_ready;
  logic agg_sum_valid;
  summary_t agg_summary;
  logic agg_sum_ready;
  record_t record;
  summary_t summary;
  logic [7:0] queue_level;

  always_comb begin
    job = '0;
    job.value_int = job_value_int_i;
    job.nan_ordered = job_nan_ordered_i;
    job.term_count = job_term_count_i;
    job.product_count = job_product_count_i;
    job.pattern_job = job_pattern_i;
    job.recovery_mask = job_recovery_mask_i;
    job.bucket_count = job_bucket_count_i;
    job.bucket_origin = job_bucket_origin_i;
    job.bucket_width = job_bucket_width_i;
    for (int unsigned t = 0; t < MaxTerms; t++) begin
      job.terms[t].kind = term_kind_e'(term_kind_i[t]);
      job.terms[t].low  = term_low_i[t];
      job.terms[t].high = term_high_i[t];
    end
    for (int unsigned p = 0; p < MaxProducts; p++) begin
      job.products[p].use_mask = product_use_i[p];
      job.products[p].negate_mask = product_negate_i[p];
    end
  end

  always_comb begin
    elem.kind = elem_kind_e'(elem_kind_i);
    elem.count = elem_count_i;
    elem.value0 = elem_value0_i;
    elem.value1 = elem_value1_i;
    elem.slope = elem_slope_i;
    elem.crossing = elem_crossing_i;
    elem.time_start = elem_time_i;
    elem.step = elem_step_i;
    elem.quality = elem_quality_i;
    elem.status = status_e'(elem_status_i);
    elem.offset = elem_offset_i;
    elem.bucket_pos = elem_bucket_pos_i;
    elem.bucket_edge = elem_bucket_edge_i;
  end

  mcs_pred_lane u_pred_lane (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .job_i             (job),
    .job_start_i       (job_start_i),
    .abort_i           (abort_i),
    .elem_valid_i      (elem_valid_i),
    .elem_i            (elem),
    .elem_ready_o      (elem_ready_o),
    .value_edge_o      (),
    .value_edge_valid_o(),
    .div_req_valid_o   (div_req_valid[0]),
    .div_dividend_o    (div_dividend[0]),
    .div_divisor_o     (div_divisor[0]),
    .div_req_ready_i   (div_req_ready[0]),
    .div_rsp_valid_i   (div_rsp_valid[0]),
    .div_quotient_i    (div_quotient_o),
    .div_remainder_i   (div_remainder_o),
    .out_valid_o       (pred_valid),
    .out_o             (pred_out),
    .out_ready_i       (pred_ready)
  );

  // predicate words, checked against the samples before any later unit
  assign pred_take_o = pred_valid & pred_ready;
  assign pred_block_end_o = pred_out.block_end;
  for (genvar p = 0; p < 2; p++) begin : g_piece
    assign piece_valid_o[p] = pred_out.piece[p].valid;
    assign piece_match_o[p] = pred_out.piece[p].match;
    assign piece_recovery_o[p] = pred_out.piece[p].recovery;
    assign piece_linear_o[p] = pred_out.piece[p].linear;
  end
  assign piece0_time_o = pred_out.piece[0].time_start;
  assign piece1_time_o = pred_out.piece[1].time_start;
  assign piece0_step_o = pred_out.piece[0].step;
  assign piece1_step_o = pred_out.piece[1].step;
  assign piece0_count_o = pred_out.piece[0].count;
  assign piece1_count_o = pred_out.piece[1].count;
  assign piece0_value_o = pred_out.piece[0].value;
  assign piece1_value_o = pred_out.piece[1].value;
  assign piece0_last_o = pred_out.piece[0].value_last;
  assign piece1_last_o = pred_out.piece[1].value_last;
  assign piece0_sum_o = pred_out.piece[0].value_sum;
  assign piece1_sum_o = pred_out.piece[1].value_sum;
  assign piece0_pos_o = pred_out.piece[0].bucket_pos;
  assign piece1_pos_o = pred_out.piece[1].bucket_pos;

  assign div_req_valid[1] = other_req_valid_i;
  assign div_dividend[1] = other_dividend_i;
  assign div_divisor[1] = other_divisor_i;
  assign other_req_ready_o = div_req_ready[1];
  assign other_rsp_valid_o = div_rsp_valid[1];
  assign lane_div_grant_o = div_req_valid[0] & div_req_ready[0];

  mcs_div64 #(
    .Requesters(2)
  ) u_div64 (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(div_req_valid),
    .dividend_i (div_dividend),
    .divisor_i  (div_divisor),
    .req_ready_o(div_req_ready),
    .rsp_valid_o(div_rsp_valid),
    .quotient_o (div_quotient_o),
    .remainder_o(div_remainder_o)
  );

  mcs_piece_span u_piece_span (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .job_start_i(job_start_i),
    .abort_i    (abort_i),
    .in_valid_i (pred_valid),
    .in_i       (pred_out),
    .in_ready_o (pred_ready),
    .out_valid_o(span_valid),
    .out_o      (span_word),
    .out_ready_i(build_ready & agg_ready)
  );

  mcs_result_build u_result_build (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_i       (job),
    .job_start_i (job_start_i),
    .abort_i     (abort_i),
    .block_take_i(1'b0),
    .block_i     ('0),
    .in_valid_i  (span_valid & agg_ready),
    .in_i        (span_word),
    .in_ready_o  (build_ready),
    .rec_valid_o (build_valid),
    .rec_o       (build_record),
    .rec_ready_i (build_record_ready)
  );

  mcs_agg_lane u_agg_lane (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_i       (job),
    .job_start_i (job_start_i),
    .abort_i     (abort_i),
    .in_valid_i  (span_valid & build_ready),
    .in_i        (span_word),
    .in_ready_o  (agg_ready),
    .sum_valid_o (agg_sum_valid),
    .sum_o       (agg_summary),
    .sum_ready_i (agg_sum_ready),
    .part_valid_o(part_valid),
    .part_o      (part),
    .part_ready_i(part_ready)
  );

  mcs_part_arbiter u_part_arbiter (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (abort_i | job_start_i),
    .rec_valid_i (build_valid),
    .rec_i       (build_record),
    .rec_ready_o (build_record_ready),
    .part_valid_i(part_valid),
    .part_i      (part),
    .part_ready_o(part_ready),
    .sum_valid_i (agg_sum_valid),
    .sum_ready_i (agg_sum_ready),
    .push_valid_o(push_valid),
    .push_o      (push_record),
    .push_ready_i(push_ready)
  );

  mcs_result_queue u_result_queue (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .flush_i         (abort_i | job_start_i),
    .rec_valid_i     (push_valid),
    .rec_i           (push_record),
    .rec_ready_o     (push_ready),
    .sum_valid_i     (agg_sum_valid),
    .sum_i           (agg_summary),
    .sum_ready_o     (agg_sum_ready),
    .head_rec_valid_o(rec_valid_o),
    .head_rec_o      (record),
    .head_rec_pop_i  (rec_valid_o & rec_ready_i),
    .head_sum_valid_o(sum_valid_o),
    .head_sum_o      (summary),
    .head_sum_pop_i  (sum_valid_o & sum_ready_i),
    .level_o         (queue_level),
    .stall_o         ()
  );

  assign rec_kind_o = record.kind;
  assign rec_start_o = record.start_time;
  assign rec_end_o = record.end_time;
  assign rec_count_o = record.count;
  assign rec_at_first_o = record.at_first;
  assign rec_at_last_o = record.at_last;
  assign rec_recovery_o = record.recovery;
  assign rec_bucket_o = record.bucket;

  assign sum_status_o = summary.status;
  assign sum_offset_o = summary.offset;
  assign sum_count_o = summary.count;
  assign sum_time_in_range_o = summary.time_in_range;
  assign sum_min_o = summary.min_value;
  assign sum_max_o = summary.max_value;
  assign sum_first_time_o = summary.first_time;
  assign sum_first_value_o = summary.first_value;
  assign sum_last_time_o = summary.last_time;
  assign sum_last_value_o = summary.last_value;
  assign sum_total_o = summary.sum;
  assign sum_overflow_o = summary.sum_overflow;

endmodule
