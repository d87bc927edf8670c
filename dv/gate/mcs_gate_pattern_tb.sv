`timescale 1ns / 1ps

module mcs_gate_pattern_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_pattern";

  `include "mcs_gate_reset.svh"

job_t job;
  pattern_item_t item;

  logic item_ready;
  logic res_valid;
  logic res_commit;
  logic res_rewind;
  logic finish_done;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  result_record_t res;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job  = '0;
  assign item = '0;

  mcs_pattern u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .job_i        (job),
    .job_start_i  (1'b0),
    .item_valid_i (1'b0),
    .item_i       (item),
    .item_ready_o (item_ready),
    .res_valid_o  (res_valid),
    .res_o        (res),
    .res_ready_i  (1'b0),
    .res_commit_o (res_commit),
    .res_rewind_o (res_rewind),
    .finish_done_i(1'b0),
    .finish_done_o(finish_done)
  );

  task automatic check_outputs();
    check_known("item_ready_o", $isunknown(item_ready), in_reset);
    check_known("res_valid_o", $isunknown(res_valid), in_reset);
    check_known("res_commit_o", $isunknown(res_commit), in_reset);
    check_known("res_rewind_o", $isunknown(res_rewind), in_reset);
    check_known("finish_done_o", $isunknown(finish_done), in_reset);
  endtask

endmodule
