module tb_window_split
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
(
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  input  logic                                                flush_i,
  input  logic                                                join_i,
  input  logic [       MaxValueEdges-1:0][ValueEdgeWidth-1:0] value_edge_i,
  input  logic [       MaxValueEdges-1:0]                     value_edge_valid_i,
  input  logic                                                block_valid_i,
  input  logic                                                block_odd_i,
  input  logic [JoinWindowIndexWidth-1:0]                     block_count_i,
  input  logic [           TimeWidth-1:0]                     block_base_i,
  output logic                                                block_ready_o,
  input  logic                                                beat_valid_i,
  input  logic [           DataWidth-1:0]                     beat_data_i,
  input  logic                                                beat_read_error_i,
  input  logic                                                beat_filler_i,
  input  logic                                                beat_first_i,
  input  logic                                                beat_last_i,
  output logic                                                line_free_o,
  input  logic                                                elem_valid_i,
  input  logic [                     1:0]                     elem_kind_i,
  input  logic [    SampleCountWidth-1:0]                     elem_count_i,
  input  logic [          ValueWidth-1:0]                     elem_value0_i,
  input  logic [          ValueWidth-1:0]                     elem_value1_i,
  input  logic [          ValueWidth-1:0]                     elem_slope_i,
  input  logic                                                elem_crossing_i,
  input  logic [           TimeWidth-1:0]                     elem_time_i,
  input  logic [           TimeWidth-1:0]                     elem_step_i,
  input  logic [           TimeWidth-1:0]                     elem_last_i,
  input  logic [        QualityWidth-1:0]                     elem_quality_i,
  input  logic [                     7:0]                     elem_status_i,
  input  logic [  PayloadLengthWidth-1:0]                     elem_offset_i,
  input  logic [    BucketCountWidth-1:0]                     elem_bucket_pos_i,
  input  logic [     BucketEdgeWidth-1:0]                     elem_bucket_edge_i,
  input  logic [                     1:0]                     elem_in_window_i,
  output logic                                                elem_ready_o,
  output logic                                                out_valid_o,
  input  logic                                                out_ready_i,
  output logic [                     1:0]                     out_kind_o,
  output logic [    SampleCountWidth-1:0]                     out_count_o,
  output logic [          ValueWidth-1:0]                     out_value0_o,
  output logic [          ValueWidth-1:0]                     out_value1_o,
  output logic [          ValueWidth-1:0]                     out_slope_o,
  output logic                                                out_crossing_o,
  output logic [           TimeWidth-1:0]                     out_time_o,
  output logic [           TimeWidth-1:0]                     out_step_o,
  output logic [        QualityWidth-1:0]                     out_quality_o,
  output logic [                     7:0]                     out_status_o,
  output logic [  PayloadLengthWidth-1:0]                     out_offset_o,
  output logic [    BucketCountWidth-1:0]                     out_bucket_pos_o,
  output logic [     BucketEdgeWidth-1:0]                     out_bucket_edge_o,
  output logic [                     1:0]                     out_in_window_o,
  output logic                                                in_flight_o,
  output logic                                                late_drop_o,
  output logic                                                tok_pop_o,
  output logic                                                tok_last_o,
  output logic                                                tok_drop_o,
  output logic                                                wait_o,
  output logic [     PayloadPosWidth-1:0]                     wait_pos_o,
  output logic                                                skip_valid_o,
  output logic [     PayloadPosWidth-1:0]                     skip_pos_o,
  input  logic [                    31:0]                     limit_i,
  input  logic                                                payload_wait_i,
  input  logic                                                window_mem_wait_i,
  input  logic                                                block_start_i,
  input  logic [     PayloadPosWidth-1:0]                     block_number_i,
  output logic                                                timeout_o,
  output logic [     PayloadPosWidth-1:0]                     timeout_number_o,
  output logic [                    31:0]                     decode_count_o,
  output logic [                    31:0]                     early_count_o,
  output logic [     PayloadPosWidth-1:0]                     early_number_o,
  output logic                                                bad_o,
  output logic [     PayloadPosWidth-1:0]                     walker_pos_o,
  output logic                                                cut_skip_valid_o,
  output logic [     PayloadPosWidth-1:0]                     cut_skip_pos_o,
  output logic                                                expired_o
);

  elem_t elem;
  elem_t out;
  drain_beat_t beat;
  value_edge_t [MaxValueEdges-1:0] value_edge;
  logic win_valid;
  window_token_t win;
  logic win_ready;
  logic win_drop;
  payload_skip_t skip;
  payload_skip_t cut_skip;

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
    elem.in_window = elem_in_window_i;
  end

  always_comb begin
    beat = '0;
    beat.data = beat_data_i;
    beat.read_error = beat_read_error_i;
    beat.filler = beat_filler_i;
    beat.first = beat_first_i;
    beat.last = beat_last_i;
    beat.window = 1'b1;
  end

  for (genvar j = 0; j < MaxValueEdges; j++) begin : g_edge
    assign value_edge[j] = value_edge_t'(value_edge_i[j]);
  end

  mcs_window_queue u_queue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush_i),
    .block_valid_i(block_valid_i),
    .block_odd_i  (block_odd_i),
    .block_count_i(block_count_i),
    .block_base_i (block_base_i),
    .block_ready_o(block_ready_o),
    .beat_valid_i (beat_valid_i),
    .beat_i       (beat),
    .line_free_o  (line_free_o),
    .win_valid_o  (win_valid),
    .win_o        (win),
    .win_ready_i  (win_ready),
    .win_drop_i   (win_drop),
    .skip_valid_o (skip_valid_o),
    .skip_o       (skip),
    .wait_pos_o   (wait_pos_o)
  );

  mcs_window_split u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (flush_i),
    .join_i            (join_i),
    .value_edge_i      (value_edge),
    .value_edge_valid_i(value_edge_valid_i),
    .elem_valid_i      (elem_valid_i),
    .elem_i            (elem),
    .elem_last_i       (elem_last_i),
    .elem_ready_o      (elem_ready_o),
    .win_valid_i       (win_valid),
    .win_i             (win),
    .win_ready_o       (win_ready),
    .win_drop_o        (win_drop),
    .win_wait_o        (wait_o),
    .win_wait_pos_o    (walker_pos_o),
    .timeout_i         (timeout_o),
    .timeout_number_i  (timeout_number_o),
    .cut_skip_valid_o  (cut_skip_valid_o),
    .cut_skip_o        (cut_skip),
    .elem_valid_o      (out_valid_o),
    .elem_o            (out),
    .elem_ready_i      (out_ready_i)
  );

  // the lane's watchdog, with the splitter's window wait beside a payload wait from the bench
  mcs_watchdog u_watchdog (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .clear_i         (flush_i),
    .limit_i         (limit_i),
    .busy_i          (1'b1),
    .starved_i       (payload_wait_i),
    .mem_wait_i      (1'b1),
    .window_wait_i   (wait_o && window_mem_wait_i),
    .window_number_i (walker_pos_o),
    .block_start_i   (block_start_i),
    .block_number_i  (block_number_i),
    .timeout_o       (timeout_o),
    .timeout_number_o(timeout_number_o)
  );

  assign decode_count_o = u_watchdog.count_q;
  assign early_count_o = u_watchdog.early_count_q;
  assign early_number_o = u_watchdog.early_number_q;
  assign bad_o = u_dut.bad_q;

  assign out_kind_o = out.kind;
  assign out_count_o = out.count;
  assign out_value0_o = out.value0;
  assign out_value1_o = out.value1;
  assign out_slope_o = out.slope;
  assign out_crossing_o = out.crossing;
  assign out_time_o = out.time_start;
  assign out_step_o = out.step;
  assign out_quality_o = out.quality;
  assign out_status_o = out.status;
  assign out_offset_o = out.offset;
  assign out_bucket_pos_o = out.bucket_pos;
  assign out_bucket_edge_o = out.bucket_edge;
  assign out_in_window_o = out.in_window;
  assign in_flight_o = (u_dut.credit_q != '0);
  assign late_drop_o = u_dut.discard_q;
  assign tok_pop_o = win_valid && win_ready;
  assign tok_last_o = win.last;
  assign tok_drop_o = win_drop;
  assign skip_pos_o = skip.pos;
  assign cut_skip_pos_o = cut_skip.pos;
  assign expired_o = u_dut.expired_q;

  // the plain path is a wire in both directions
  plain_is_wire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !join_i |-> out_valid_o == elem_valid_i && elem_ready_o == out_ready_i &&
    out.in_window == 2'b11 && out.count == elem.count && out.time_start == elem.time_start);

  // the splitter names the block that the queue waits for
  wait_pos_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !join_i || flush_i)
    wait_o |-> walker_pos_o == wait_pos_o);

  no_output_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i && join_i |-> !out_valid_o);

endmodule
