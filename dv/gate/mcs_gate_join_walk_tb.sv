`timescale 1ns / 1ps

module mcs_gate_join_walk_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_join_walk";

  `include "mcs_gate_reset.svh"

job_t job;
  block_t cand_in;
  rd_data_t data;

  logic cand_ready;
  logic cand_valid;
  logic cmd_valid;
  logic window_error;
  logic stopped;
  logic idle;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  block_t cand_out;
  rd_cmd_t cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job = '0;
  assign cand_in = '0;
  assign data = '0;

  mcs_join_walk u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .job_i            (job),
    .job_start_i      (1'b0),
    .abort_i          (1'b0),
    .cand_valid_i     (1'b0),
    .cand_i           (cand_in),
    .cand_ready_o     (cand_ready),
    .cand_valid_o     (cand_valid),
    .cand_o           (cand_out),
    .cand_ready_i     (1'b0),
    .list_cmd_valid_o (cmd_valid),
    .list_cmd_o       (cmd),
    .list_cmd_ready_i (1'b0),
    .list_data_valid_i(1'b0),
    .list_data_i      (data),
    .window_error_o   (window_error),
    .stopped_o        (stopped),
    .idle_o           (idle)
  );

  task automatic check_outputs();
    check_known("cand_ready_o", $isunknown(cand_ready), in_reset);
    check_known("cand_valid_o", $isunknown(cand_valid), in_reset);
    check_known("list_cmd_valid_o", $isunknown(cmd_valid), in_reset);
    check_known("window_error_o", $isunknown(window_error), in_reset);
    check_known("stopped_o", $isunknown(stopped), in_reset);
    check_known("idle_o", $isunknown(idle), in_reset);
  endtask

endmodule
