module tb_agg
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          job_start_i,
  input  logic                          finish_i,
  output logic                          finish_done_o,
  // job fields
  input  logic [                  15:0] job_id_i,
  input  logic                          value_int_i,
  input  logic                          nan_ordered_i,
  input  logic [  BucketCountWidth-1:0] bucket_count_i,
  input  logic [         TimeWidth-1:0] bucket_origin_i,
  input  logic [         TimeWidth-1:0] bucket_width_i,
  input  logic [         AddrWidth-1:0] aggregate_addr_i,
  // commit stream as the reorder unit drives it
  input  logic                          commit_valid_i,
  input  logic                          merge_ready_i,
  input  logic [                   1:0] commit_kind_i,
  input  logic [   BlockIndexWidth-1:0] commit_index_i,
  input  logic [                   1:0] rec_kind_i,
  input  logic [         TimeWidth-1:0] rec_start_i,
  input  logic [         TimeWidth-1:0] rec_end_i,
  input  logic [    SampleCountWidth:0] rec_count_i,
  input  logic                          rec_at_first_i,
  input  logic                          rec_at_last_i,
  input  logic [  BucketIndexWidth-1:0] rec_bucket_i,
  input  logic [                   7:0] sum_status_i,
  input  logic [PayloadLengthWidth-1:0] sum_offset_i,
  input  logic [    SampleCountWidth:0] sum_count_i,
  input  logic [         TimeWidth-1:0] sum_time_in_range_i,
  input  logic [        ValueWidth-1:0] sum_min_i,
  input  logic [        ValueWidth-1:0] sum_max_i,
  input  logic [         TimeWidth-1:0] sum_first_time_i,
  input  logic [        ValueWidth-1:0] sum_first_value_i,
  input  logic [         TimeWidth-1:0] sum_last_time_i,
  input  logic [        ValueWidth-1:0] sum_last_value_i,
  input  logic [                  63:0] sum_sum_i,
  input  logic                          sum_overflow_i,
  output logic                          commit_ready_o,
  output logic                          commit_fire_o,
  // write client
  output logic                          wr_valid_o,
  input  logic                          wr_ready_i,
  output logic [         AddrWidth-1:0] wr_addr_o,
  output logic [         DataWidth-1:0] wr_data_o,
  output logic [         BeatBytes-1:0] wr_strb_o
);

  job_t job;
  commit_t commit;
  wr_cmd_t wr_cmd;
  logic agg_ready;

  always_comb begin
    job = '0;
    job.job_id = job_id_i;
    job.value_int = value_int_i;
    job.nan_ordered = nan_ordered_i;
    job.block_count = BlockCountWidth'(MaxBlocks);
    job.bucket_count = bucket_count_i;
    job.bucket_origin = bucket_origin_i;
    job.bucket_width = bucket_width_i;
    job.aggregate_addr = aggregate_addr_i;
    job.product_count = 4'd1;
  end

  always_comb begin
    commit = '0;
    commit.kind = commit_kind_e'(commit_kind_i);
    commit.index = commit_index_i;
    commit.record.kind = record_kind_e'(rec_kind_i);
    commit.record.start_time = rec_start_i;
    commit.record.end_time = rec_end_i;
    commit.record.count = rec_count_i;
    commit.record.at_first = rec_at_first_i;
    commit.record.at_last = rec_at_last_i;
    commit.record.bucket = rec_bucket_i;
    commit.summary.status = status_e'(sum_status_i);
    commit.summary.offset = sum_offset_i;
    commit.summary.count = sum_count_i;
    commit.summary.time_in_range = sum_time_in_range_i;
    commit.summary.min_value = sum_min_i;
    commit.summary.max_value = sum_max_i;
    commit.summary.first_time = sum_first_time_i;
    commit.summary.first_value = sum_first_value_i;
    commit.summary.last_time = sum_last_time_i;
    commit.summary.last_value = sum_last_value_i;
    commit.summary.sum = sum_sum_i;
    commit.summary.sum_overflow = sum_overflow_i;
  end

  // the merge shares the stream, so the aggregator sees valid only while the merge is ready
  mcs_agg #(
    .Cfg(Cfg)
  ) u_agg (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .job_i         (job),
    .job_start_i   (job_start_i),
    .finish_i      (finish_i),
    .finish_done_o (finish_done_o),
    .commit_valid_i(commit_valid_i & merge_ready_i),
    .commit_i      (commit),
    .commit_ready_o(agg_ready),
    .wr_valid_o    (wr_valid_o),
    .wr_cmd_o      (wr_cmd),
    .wr_ready_i    (wr_ready_i)
  );

  assign commit_ready_o = agg_ready;
  assign commit_fire_o = commit_valid_i & merge_ready_i & agg_ready;

  assign wr_addr_o = wr_cmd.addr;
  assign wr_data_o = wr_cmd.data;
  assign wr_strb_o = wr_cmd.strb;

endmodule
