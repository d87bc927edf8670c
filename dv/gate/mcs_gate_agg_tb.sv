`timescale 1ns / 1ps

module mcs_gate_agg_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_agg";

  `include "mcs_gate_reset.svh"

job_t job;
  commit_t commit;

  logic finish_done;
  logic commit_ready;
  logic wr_valid;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  wr_cmd_t wr_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job    = '0;
  assign commit = '0;

  mcs_agg u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .job_i         (job),
    .job_start_i   (1'b0),
    .finish_i      (1'b0),
    .finish_done_o (finish_done),
    .commit_valid_i(1'b0),
    .commit_i      (commit),
    .commit_ready_o(commit_ready),
    .wr_valid_o    (wr_valid),
    .wr_cmd_o      (wr_cmd),
    .wr_ready_i    (1'b0)
  );

  task automatic check_outputs();
    check_known("finish_done_o", $isunknown(finish_done), in_reset);
    check_known("commit_ready_o", $isunknown(commit_ready), in_reset);
    check_known("wr_valid_o", $isunknown(wr_valid), in_reset);
  endtask

endmodule
