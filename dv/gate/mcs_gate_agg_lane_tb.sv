`timescale 1ns / 1ps

module mcs_gate_agg_lane_tb;
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_agg_lane";

  `include "mcs_gate_reset.svh"

job_t job;
  span_word_t word;

  logic in_ready;
  logic sum_valid;
  logic part_valid;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  summary_t sum;
  record_t part;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job  = '0;
  assign word = '0;

  mcs_agg_lane u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .job_i       (job),
    .job_start_i (1'b0),
    .abort_i     (1'b0),
    .in_valid_i  (1'b0),
    .in_i        (word),
    .in_ready_o  (in_ready),
    .sum_valid_o (sum_valid),
    .sum_o       (sum),
    .sum_ready_i (1'b0),
    .part_valid_o(part_valid),
    .part_o      (part),
    .part_ready_i(1'b0)
  );

  task automatic check_outputs();
    check_known("in_ready_o", $isunknown(in_ready), in_reset);
    check_known("sum_valid_o", $isunknown(sum_valid), in_reset);
    check_known("part_valid_o", $isunknown(part_valid), in_reset);
  endtask

endmodule
