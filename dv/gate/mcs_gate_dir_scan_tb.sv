`timescale 1ns / 1ps

module mcs_gate_dir_scan_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_dir_scan";

  `include "mcs_gate_reset.svh"

job_t job;
  rd_data_t data;

  logic dir_cmd_valid;
  logic cand_cmd_valid;
  logic cand_valid;
  logic status_valid;
  logic done;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  rd_cmd_t dir_cmd;
  rd_cmd_t cand_cmd;
  block_t cand;
  status_event_t status;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job  = '0;
  assign data = '0;

  mcs_dir_scan u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .job_i            (job),
    .job_start_i      (1'b0),
    .abort_i          (1'b0),
    .dir_cmd_valid_o  (dir_cmd_valid),
    .dir_cmd_o        (dir_cmd),
    .dir_cmd_ready_i  (1'b0),
    .dir_data_valid_i (1'b0),
    .dir_data_i       (data),
    .cand_cmd_valid_o (cand_cmd_valid),
    .cand_cmd_o       (cand_cmd),
    .cand_cmd_ready_i (1'b0),
    .cand_data_valid_i(1'b0),
    .cand_data_i      (data),
    .cand_valid_o     (cand_valid),
    .cand_o           (cand),
    .cand_ready_i     (1'b0),
    .status_valid_o   (status_valid),
    .status_o         (status),
    .status_ready_i   (1'b0),
    .done_o           (done)
  );

  task automatic check_outputs();
    check_known("dir_cmd_valid_o", $isunknown(dir_cmd_valid), in_reset);
    check_known("cand_cmd_valid_o", $isunknown(cand_cmd_valid), in_reset);
    check_known("cand_valid_o", $isunknown(cand_valid), in_reset);
    check_known("status_valid_o", $isunknown(status_valid), in_reset);
    check_known("done_o", $isunknown(done), in_reset);
  endtask

endmodule
