module tb_join_walk
  import mcs_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         job_start_i,
  input  logic         abort_i,
  input  logic         join_job_i,
  input  logic         join_phase_b_i,
  input  logic         abort_at_start_i,
  input  logic [ 63:0] join_base_i,
  input  logic [ 31:0] window_total_i,
  input  logic         in_valid_i,
  input  logic [ 15:0] in_index_i,
  input  logic [  7:0] in_status_i,
  input  logic [ 63:0] in_base_i,
  input  logic         in_next_valid_i,
  input  logic         in_next_trusted_i,
  input  logic [ 63:0] in_next_base_i,
  input  logic [ 63:0] in_addr_i,
  input  logic [ 16:0] in_length_i,
  output logic         in_ready_o,
  output logic         out_valid_o,
  output logic [ 15:0] out_index_o,
  output logic [  7:0] out_status_o,
  output logic [ 63:0] out_base_o,
  output logic         out_next_valid_o,
  output logic         out_next_trusted_o,
  output logic [ 63:0] out_next_base_o,
  output logic [ 63:0] out_addr_o,
  output logic [ 16:0] out_length_o,
  output logic [ 31:0] out_first_o,
  output logic [ 31:0] out_count_o,
  input  logic         out_ready_i,
  output logic         cmd_valid_o,
  output logic [ 63:0] cmd_addr_o,
  output logic [  5:0] cmd_beats_o,
  input  logic         cmd_ready_i,
  input  logic         data_valid_i,
  input  logic [255:0] data_i,
  input  logic         data_error_i,
  input  logic         data_last_i,
  output logic         window_error_o,
  output logic         stopped_o,
  output logic         idle_o
);

  job_t job;
  block_t in_block;
  block_t out_block;
  rd_cmd_t cmd;

  always_comb begin
    job = '0;
    job.join_job = join_job_i;
    job.join_phase_b = join_phase_b_i;
    job.abort_at_start = abort_at_start_i;
    job.join_base = join_base_i;
    job.window_total = window_total_i;
  end

  // the fields the walk leaves alone carry a pattern of the index, so a change shows
  always_comb begin
    in_block = '0;
    in_block.index = in_index_i;
    in_block.status = status_e'(in_status_i);
    in_block.base_time = in_base_i;
    in_block.next_valid = in_next_valid_i;
    in_block.next_trusted = in_next_trusted_i;
    in_block.next_base = in_next_base_i;
    in_block.payload_addr = in_addr_i;
    in_block.payload_length = in_length_i;
    in_block.block_crc = {in_index_i, ~in_index_i};
    in_block.header_state = {~in_index_i, in_index_i};
    in_block.min_value = {2{in_index_i}};
  end

  mcs_join_walk u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_i            (job),
    .job_start_i      (job_start_i),
    .abort_i          (abort_i),
    .cand_valid_i     (in_valid_i),
    .cand_i           (in_block),
    .cand_ready_o     (in_ready_o),
    .cand_valid_o     (out_valid_o),
    .cand_o           (out_block),
    .cand_ready_i     (out_ready_i),
    .list_cmd_valid_o (cmd_valid_o),
    .list_cmd_o       (cmd),
    .list_cmd_ready_i (cmd_ready_i),
    .list_data_valid_i(data_valid_i),
    .list_data_i      ('{data: data_i, error: data_error_i, last: data_last_i}),
    .window_error_o   (window_error_o),
    .stopped_o        (stopped_o),
    .idle_o           (idle_o)
  );

  assign out_index_o = out_block.index;
  assign out_status_o = out_block.status;
  assign out_base_o = out_block.base_time;
  assign out_next_valid_o = out_block.next_valid;
  assign out_next_trusted_o = out_block.next_trusted;
  assign out_next_base_o = out_block.next_base;
  assign out_addr_o = out_block.payload_addr;
  assign out_length_o = out_block.payload_length;
  assign out_first_o = out_block.first_window;
  assign out_count_o = out_block.window_count;
  assign cmd_addr_o = cmd.addr;
  assign cmd_beats_o = cmd.beats;

  // the untouched fields must leave as they came
  always @(posedge clk_i) begin
    if (rst_ni && out_valid_o) begin
      if (out_block.block_crc != {out_block.index, ~out_block.index}
          || out_block.header_state != {~out_block.index, out_block.index}
          || out_block.min_value != {2{out_block.index}}) begin
        $error("block %0d left the walk with changed fields", out_block.index);
      end
    end
  end

  bit debug;
  initial debug = $test$plusargs("debug");
  always @(posedge clk_i) begin
    if (debug) begin
      $display(
        "%0t walk %0d pos %0d left %0d first %0d count %0d lvl %0d res %0d beats %0d drop %0d",
        $time, u_dut.state_q, u_dut.position_q, u_dut.left_q, u_dut.first_q, u_dut.count_q,
        u_dut.buffer_level, u_dut.reserved_q, u_dut.beats_q, u_dut.drop_q);
    end
  end

endmodule
