`timescale 1ns / 1ps

module mcs_gate_merge_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_merge";

  `include "mcs_gate_reset.svh"

job_t job;
  commit_t commit;

  logic finish_done;
  logic commit_ready;
  logic res_valid;
  logic res_commit;
  logic res_rewind;
  logic item_valid;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  result_record_t res;
  pattern_item_t item;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job    = '0;
  assign commit = '0;

  mcs_merge u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .job_i         (job),
    .job_start_i   (1'b0),
    .finish_i      (1'b0),
    .finish_done_o (finish_done),
    .commit_valid_i(1'b0),
    .commit_i      (commit),
    .commit_ready_o(commit_ready),
    .res_valid_o   (res_valid),
    .res_o         (res),
    .res_ready_i   (1'b0),
    .res_commit_o  (res_commit),
    .res_rewind_o  (res_rewind),
    .item_valid_o  (item_valid),
    .item_o        (item),
    .item_ready_i  (1'b0)
  );

  task automatic check_outputs();
    check_known("finish_done_o", $isunknown(finish_done), in_reset);
    check_known("commit_ready_o", $isunknown(commit_ready), in_reset);
    check_known("res_valid_o", $isunknown(res_valid), in_reset);
    check_known("res_commit_o", $isunknown(res_commit), in_reset);
    check_known("res_rewind_o", $isunknown(res_rewind), in_reset);
    check_known("item_valid_o", $isunknown(item_valid), in_reset);
  endtask

endmodule
