module tb_dir_scan
  import mcs_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         job_start_i,
  input  logic         abort_i,
  input  logic         value_int_i,
  input  logic         nan_ordered_i,
  input  logic         abort_on_error_i,
  input  logic [ 31:0] tag_i,
  input  logic [ 63:0] window_base_i,
  input  logic [ 63:0] window_size_i,
  input  logic [ 63:0] directory_addr_i,
  input  logic [ 16:0] block_count_i,
  input  logic [  3:0] term_count_i,
  input  logic [  3:0] product_count_i,
  input  logic [ 15:0] term_kinds_i,
  input  logic [511:0] term_lows_i,
  input  logic [511:0] term_highs_i,
  input  logic [127:0] products_i,
  output logic         dir_cmd_valid_o,
  output logic [ 63:0] dir_cmd_addr_o,
  output logic [  5:0] dir_cmd_beats_o,
  input  logic         dir_cmd_ready_i,
  input  logic         dir_data_valid_i,
  input  logic [255:0] dir_data_i,
  input  logic         dir_error_i,
  input  logic         dir_last_i,
  output logic         cand_cmd_valid_o,
  output logic [ 63:0] cand_cmd_addr_o,
  output logic [  5:0] cand_cmd_beats_o,
  input  logic         cand_cmd_ready_i,
  input  logic         cand_data_valid_i,
  input  logic [255:0] cand_data_i,
  input  logic         cand_error_i,
  input  logic         cand_last_i,
  output logic         cand_valid_o,
  output logic [ 15:0] cand_index_o,
  output logic [  7:0] cand_status_o,
  output logic [ 63:0] cand_base_o,
  output logic [ 15:0] cand_samples_o,
  output logic [ 31:0] cand_min_o,
  output logic [ 31:0] cand_max_o,
  output logic [  7:0] cand_quality_low_o,
  output logic [  7:0] cand_quality_high_o,
  output logic [ 63:0] cand_addr_o,
  output logic [ 16:0] cand_length_o,
  output logic [ 31:0] cand_block_crc_o,
  output logic [ 31:0] cand_state_o,
  output logic         cand_next_valid_o,
  output logic [ 63:0] cand_next_base_o,
  output logic         cand_next_trusted_o,
  input  logic         cand_ready_i,
  output logic         status_valid_o,
  output logic [ 15:0] status_index_o,
  output logic [  7:0] status_code_o,
  input  logic         status_ready_i,
  output logic         done_o
);

  job_t job;
  rd_cmd_t dir_cmd;
  rd_cmd_t cand_cmd;
  block_t cand;
  status_event_t status;

  always_comb begin
    job = '0;
    job.value_int = value_int_i;
    job.nan_ordered = nan_ordered_i;
    job.abort_on_error = abort_on_error_i;
    job.tag = tag_i;
    job.window_base = window_base_i;
    job.window_size = window_size_i;
    job.directory_addr = directory_addr_i;
    job.block_count = block_count_i;
    job.term_count = term_count_i;
    job.product_count = product_count_i;
    for (int t = 0; t < 8; t++) begin
      job.terms[t].kind = term_kind_e'(term_kinds_i[2*t+:2]);
      job.terms[t].low  = term_lows_i[64*t+:64];
      job.terms[t].high = term_highs_i[64*t+:64];
    end
    for (int p = 0; p < 8; p++) begin
      job.products[p].use_mask = products_i[16*p+:8];
      job.products[p].negate_mask = products_i[16*p+8+:8];
    end
  end

  mcs_dir_scan u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_i            (job),
    .job_start_i      (job_start_i),
    .abort_i          (abort_i),
    .dir_cmd_valid_o  (dir_cmd_valid_o),
    .dir_cmd_o        (dir_cmd),
    .dir_cmd_ready_i  (dir_cmd_ready_i),
    .dir_data_valid_i (dir_data_valid_i),
    .dir_data_i       ('{data: dir_data_i, error: dir_error_i, last: dir_last_i}),
    .cand_cmd_valid_o (cand_cmd_valid_o),
    .cand_cmd_o       (cand_cmd),
    .cand_cmd_ready_i (cand_cmd_ready_i),
    .cand_data_valid_i(cand_data_valid_i),
    .cand_data_i      ('{data: cand_data_i, error: cand_error_i, last: cand_last_i}),
    .cand_valid_o     (cand_valid_o),
    .cand_o           (cand),
    .cand_ready_i     (cand_ready_i),
    .status_valid_o   (status_valid_o),
    .status_o         (status),
    .status_ready_i   (status_ready_i),
    .done_o           (done_o)
  );

  assign dir_cmd_addr_o = dir_cmd.addr;
  assign dir_cmd_beats_o = dir_cmd.beats;
  assign cand_cmd_addr_o = cand_cmd.addr;
  assign cand_cmd_beats_o = cand_cmd.beats;
  assign cand_index_o = cand.index;
  assign cand_status_o = cand.status;
  assign cand_base_o = cand.base_time;
  assign cand_samples_o = cand.sample_count;
  assign cand_min_o = cand.min_value;
  assign cand_max_o = cand.max_value;
  assign cand_quality_low_o = cand.quality_low;
  assign cand_quality_high_o = cand.quality_high;
  assign cand_addr_o = cand.payload_addr;
  assign cand_length_o = cand.payload_length;
  assign cand_block_crc_o = cand.block_crc;
  assign cand_state_o = cand.header_state;
  assign cand_next_valid_o = cand.next_valid;
  assign cand_next_base_o = cand.next_base;
  assign cand_next_trusted_o = cand.next_trusted;
  assign status_index_o = status.index;
  assign status_code_o = status.status;

  bit debug;
  initial debug = $test$plusargs("debug");
  always @(posedge clk_i) begin
    if (debug) begin
      $display(
        "%0t scan %0d walk %0d word %0d rem %0d build %0d/%0d+%0d cmd %0d cmds %0d beats %0d res %0d lvl %0d pend %0d/%0d rel %0d cls %0d",
        $time, u_dut.state_q, u_dut.u_walk.state_q, u_dut.u_walk.word_q,
        $countones(u_dut.u_walk.remaining_q), u_dut.u_walk.build_valid_q,
        u_dut.u_walk.build_q.start, u_dut.u_walk.build_q.entries, u_dut.u_walk.cmd_valid_q,
        u_dut.u_walk.commands_q, u_dut.u_walk.beats_q, u_dut.u_walk.reserved_q,
        u_dut.u_walk.out_level, u_dut.u_walk.u_check.pending_valid_q,
        u_dut.u_walk.u_check.pending_index_q, u_dut.u_walk.u_check.release_valid_q,
        u_dut.classified_q);
    end
  end

endmodule
