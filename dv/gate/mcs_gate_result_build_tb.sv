`timescale 1ns / 1ps

module mcs_gate_result_build_tb;
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_result_build";

  `include "mcs_gate_reset.svh"

job_t job;
  block_t block;
  span_word_t word;

  logic in_ready;
  logic rec_valid;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  record_t rec;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job   = '0;
  assign block = '0;
  assign word  = '0;

  mcs_result_build u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .job_i       (job),
    .job_start_i (1'b0),
    .abort_i     (1'b0),
    .block_take_i(1'b0),
    .block_i     (block),
    .in_valid_i  (1'b0),
    .in_i        (word),
    .in_ready_o  (in_ready),
    .rec_valid_o (rec_valid),
    .rec_o       (rec),
    .rec_ready_i (1'b0)
  );

  task automatic check_outputs();
    check_known("in_ready_o", $isunknown(in_ready), in_reset);
    check_known("rec_valid_o", $isunknown(rec_valid), in_reset);
  endtask

endmodule
