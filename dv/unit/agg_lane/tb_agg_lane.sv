module tb_agg_lane
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          job_start_i,
  input  logic                          abort_i,
  input  logic                          value_int_i,
  input  logic [  BucketCountWidth-1:0] bucket_count_i,
  input  logic                          pattern_job_i,
  // span word
  input  logic                          in_valid_i,
  output logic                          in_ready_o,
  input  logic                          block_end_i,
  input  logic [                   7:0] status_i,
  input  logic [PayloadLengthWidth-1:0] offset_i,
  input  logic [         TimeWidth-1:0] span0_i,
  input  logic [         TimeWidth-1:0] before0_i,
  input  logic [         TimeWidth-1:0] span1_i,
  input  logic [         TimeWidth-1:0] before1_i,
  input  logic [         TimeWidth-1:0] stop0_i,
  input  logic [         TimeWidth-1:0] stop1_i,
  input  logic                          p0_valid_i,
  input  logic                          p0_match_i,
  input  logic                          p0_recovery_i,
  input  logic [         TimeWidth-1:0] p0_time_start_i,
  input  logic [         TimeWidth-1:0] p0_step_i,
  input  logic [  SampleCountWidth-1:0] p0_count_i,
  input  logic [        ValueWidth-1:0] p0_value_i,
  input  logic                          p0_linear_i,
  input  logic [        ValueWidth-1:0] p0_value_last_i,
  input  logic [          ValueWidth:0] p0_value_sum_i,
  input  logic [  BucketCountWidth-1:0] p0_bucket_pos_i,
  input  logic                          p1_valid_i,
  input  logic                          p1_match_i,
  input  logic                          p1_recovery_i,
  input  logic [         TimeWidth-1:0] p1_time_start_i,
  input  logic [         TimeWidth-1:0] p1_step_i,
  input  logic [  SampleCountWidth-1:0] p1_count_i,
  input  logic [        ValueWidth-1:0] p1_value_i,
  input  logic                          p1_linear_i,
  input  logic [        ValueWidth-1:0] p1_value_last_i,
  input  logic [          ValueWidth:0] p1_value_sum_i,
  input  logic [  BucketCountWidth-1:0] p1_bucket_pos_i,
  // summary
  output logic                          sum_valid_o,
  input  logic                          sum_ready_i,
  output logic [                   7:0] sum_status_o,
  output logic [PayloadLengthWidth-1:0] sum_offset_o,
  output logic [    SampleCountWidth:0] sum_count_o,
  output logic [         TimeWidth-1:0] sum_time_in_range_o,
  output logic [        ValueWidth-1:0] sum_min_o,
  output logic [        ValueWidth-1:0] sum_max_o,
  output logic [         TimeWidth-1:0] sum_first_time_o,
  output logic [        ValueWidth-1:0] sum_first_value_o,
  output logic [         TimeWidth-1:0] sum_last_time_o,
  output logic [        ValueWidth-1:0] sum_last_value_o,
  output logic [                  63:0] sum_sum_o,
  output logic                          sum_overflow_o,
  // partials
  output logic                          part_valid_o,
  input  logic                          part_ready_i,
  output logic [                   1:0] part_kind_o,
  output logic [         TimeWidth-1:0] part_start_o,
  output logic [         TimeWidth-1:0] part_end_o,
  output logic [    SampleCountWidth:0] part_count_o,
  output logic                          part_at_first_o,
  output logic                          part_at_last_o,
  output logic [  BucketIndexWidth-1:0] part_bucket_o
);

  job_t job;
  span_word_t word;
  summary_t summary;
  record_t part;

  always_comb begin
    job = '0;
    job.value_int = value_int_i;
    job.bucket_count = bucket_count_i;
    job.pattern_job = pattern_job_i;
    job.recovery_mask = pattern_job_i ? 8'h02 : 8'h00;
  end

  always_comb begin
    word = '0;
    word.word.block_end = block_end_i;
    word.word.status = status_e'(status_i);
    word.word.offset = offset_i;
    word.word.piece[0].valid = p0_valid_i;
    word.word.piece[0].match = p0_match_i;
    word.word.piece[0].recovery = p0_recovery_i;
    word.word.piece[0].time_start = p0_time_start_i;
    word.word.piece[0].step = p0_step_i;
    word.word.piece[0].count = p0_count_i;
    word.word.piece[0].value = p0_value_i;
    word.word.piece[0].linear = p0_linear_i;
    word.word.piece[0].value_last = p0_value_last_i;
    word.word.piece[0].value_sum = p0_value_sum_i;
    word.word.piece[0].bucket_pos = p0_bucket_pos_i;
    word.word.piece[1].valid = p1_valid_i;
    word.word.piece[1].match = p1_match_i;
    word.word.piece[1].recovery = p1_recovery_i;
    word.word.piece[1].time_start = p1_time_start_i;
    word.word.piece[1].step = p1_step_i;
    word.word.piece[1].count = p1_count_i;
    word.word.piece[1].value = p1_value_i;
    word.word.piece[1].linear = p1_linear_i;
    word.word.piece[1].value_last = p1_value_last_i;
    word.word.piece[1].value_sum = p1_value_sum_i;
    word.word.piece[1].bucket_pos = p1_bucket_pos_i;
    word.span0 = span0_i;
    word.before0 = before0_i;
    word.span1 = span1_i;
    word.before1 = before1_i;
    word.stop0 = stop0_i;
    word.stop1 = stop1_i;
  end

  mcs_agg_lane #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_i       (job),
    .job_start_i (job_start_i),
    .abort_i     (abort_i),
    .in_valid_i  (in_valid_i),
    .in_i        (word),
    .in_ready_o  (in_ready_o),
    .sum_valid_o (sum_valid_o),
    .sum_o       (summary),
    .sum_ready_i (sum_ready_i),
    .part_valid_o(part_valid_o),
    .part_o      (part),
    .part_ready_i(part_ready_i)
  );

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
  assign sum_sum_o = summary.sum;
  assign sum_overflow_o = summary.sum_overflow;

  assign part_kind_o = part.kind;
  assign part_start_o = part.start_time;
  assign part_end_o = part.end_time;
  assign part_count_o = part.count;
  assign part_at_first_o = part.at_first;
  assign part_at_last_o = part.at_last;
  assign part_bucket_o = part.bucket;

endmodule
