module tb_lane
  import mcs_pkg::*;
(
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  logic                                    job_start_i,
  input  logic                                    abort_i,
  input  logic                                    timeout_i,
  input  logic [             PayloadPosWidth-1:0] timeout_number_i,
  input  logic                                    value_int_i,
  input  logic [MaxValueEdges*ValueEdgeWidth-1:0] value_edge_i,
  input  logic [               MaxValueEdges-1:0] value_edge_valid_i,
  input  logic                                    block_valid_i,
  output logic                                    block_ready_o,
  input  logic [             BlockIndexWidth-1:0] block_index_i,
  input  logic [                   TimeWidth-1:0] block_base_time_i,
  input  logic [            SampleCountWidth-1:0] block_sample_count_i,
  input  logic [                  ValueWidth-1:0] block_min_value_i,
  input  logic [                  ValueWidth-1:0] block_max_value_i,
  input  logic [                QualityWidth-1:0] block_quality_low_i,
  input  logic [                QualityWidth-1:0] block_quality_high_i,
  input  logic [          PayloadLengthWidth-1:0] block_payload_length_i,
  input  logic                                    block_next_valid_i,
  input  logic [                   TimeWidth-1:0] block_next_base_i,
  input  logic [            BucketCountWidth-1:0] block_bucket_pos_i,
  input  logic [             BucketEdgeWidth-1:0] block_bucket_edge_i,
  input  logic                                    beat_valid_i,
  input  logic [                   DataWidth-1:0] beat_data_i,
  input  logic [                             5:0] beat_bytes_i,
  input  logic                                    beat_read_error_i,
  input  logic                                    beat_filler_i,
  input  logic                                    beat_first_i,
  input  logic                                    beat_last_i,
  output logic                                    line_free_o,
  input  logic                                    verdict_valid_i,
  input  logic                                    verdict_ok_i,
  output logic                                    elem_valid_o,
  input  logic                                    elem_ready_i,
  output logic [                             1:0] elem_kind_o,
  output logic [            SampleCountWidth-1:0] elem_count_o,
  output logic [                  ValueWidth-1:0] elem_value0_o,
  output logic [                  ValueWidth-1:0] elem_value1_o,
  output logic [                  ValueWidth-1:0] elem_slope_o,
  output logic                                    elem_crossing_o,
  output logic [                   TimeWidth-1:0] elem_time_start_o,
  output logic [                   TimeWidth-1:0] elem_step_o,
  output logic [                   TimeWidth-1:0] elem_last_o,
  output logic [                QualityWidth-1:0] elem_quality_o,
  output logic [                             7:0] elem_status_o,
  output logic [          PayloadLengthWidth-1:0] elem_offset_o,
  output logic [            BucketCountWidth-1:0] elem_bucket_pos_o,
  output logic [             BucketEdgeWidth-1:0] elem_bucket_edge_o,
  output logic                                    busy_o,
  output logic                                    block_start_o,
  output logic [             PayloadPosWidth-1:0] block_number_o,
  output logic                                    starved_o,
  output logic                                    skip_valid_o,
  output logic [             PayloadPosWidth-1:0] skip_pos_o,
  input  logic [                            31:0] power_up_seed_i
);

  job_t job;
  block_t block;
  lane_beat_t beat;
  elem_t elem;
  payload_skip_t skip;

  always_comb begin
    job = '0;
    job.value_int = value_int_i;

    block = '0;
    block.index = block_index_i;
    block.base_time = block_base_time_i;
    block.sample_count = block_sample_count_i;
    block.min_value = block_min_value_i;
    block.max_value = block_max_value_i;
    block.quality_low = block_quality_low_i;
    block.quality_high = block_quality_high_i;
    block.payload_length = block_payload_length_i;
    block.next_valid = block_next_valid_i;
    block.next_base = block_next_base_i;
    block.bucket_pos = block_bucket_pos_i;
    block.bucket_edge = block_bucket_edge_i;

    beat.data = beat_data_i;
    beat.bytes = beat_bytes_i;
    beat.read_error = beat_read_error_i;
    beat.filler = beat_filler_i;
    beat.first = beat_first_i;
    beat.last = beat_last_i;
  end

  mcs_lane #(
    .Cfg(DefaultCfg)
  ) u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .job_i             (job),
    .value_edge_i      (value_edge_i),
    .value_edge_valid_i(value_edge_valid_i),
    .job_start_i       (job_start_i),
    .abort_i           (abort_i),
    .timeout_i         (timeout_i),
    .timeout_number_i  (timeout_number_i),
    .block_valid_i     (block_valid_i),
    .block_i           (block),
    .block_ready_o     (block_ready_o),
    .beat_valid_i      (beat_valid_i),
    .beat_i            (beat),
    .line_free_o       (line_free_o),
    .verdict_valid_i   (verdict_valid_i),
    .verdict_ok_i      (verdict_ok_i),
    .elem_valid_o      (elem_valid_o),
    .elem_o            (elem),
    .elem_last_o       (elem_last_o),
    .elem_ready_i      (elem_ready_i),
    .busy_o            (busy_o),
    .block_start_o     (block_start_o),
    .block_number_o    (block_number_o),
    .starved_o         (starved_o),
    .skip_valid_o      (skip_valid_o),
    .skip_o            (skip)
  );

  assign elem_kind_o = elem.kind;
  assign elem_count_o = elem.count;
  assign elem_value0_o = elem.value0;
  assign elem_value1_o = elem.value1;
  assign elem_slope_o = elem.slope;
  assign elem_crossing_o = elem.crossing;
  assign elem_time_start_o = elem.time_start;
  assign elem_step_o = elem.step;
  assign elem_quality_o = elem.quality;
  assign elem_status_o = elem.status;
  assign elem_offset_o = elem.offset;
  assign elem_bucket_pos_o = elem.bucket_pos;
  assign elem_bucket_edge_o = elem.bucket_edge;
  assign skip_pos_o = skip.pos;

  // the simulator draws the same initial values for every seed and instance, so while reset
  // is held the byte window is loaded with values drawn from the port's seed, when not zero
  always @(negedge clk_i) begin
    logic [2*$bits(mcs_lane_pkg::line_t)-1:0] noise;
    int unsigned draw;
    if (!rst_ni && power_up_seed_i != '0) begin
      draw = $urandom(power_up_seed_i);
      for (int i = 0; i < $bits(noise); i++) begin
        noise[i] = $urandom() & 1;
      end
      u_dut.u_window.window_q = noise;
    end
  end

endmodule
