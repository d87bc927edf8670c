`timescale 1ns / 1ps

module mcs_gate_result_queue_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_result_queue";

  `include "mcs_gate_reset.svh"

  localparam int unsigned QueueLevelWidth = 8;

  record_t rec;
  summary_t sum;

  logic rec_ready;
  logic sum_ready;
  logic head_rec_valid;
  logic head_sum_valid;
  logic [QueueLevelWidth-1:0] level;
  logic stall;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  record_t head_rec;
  summary_t head_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rec = '0;
  assign sum = '0;

  mcs_result_queue u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .flush_i         (1'b0),
    .rec_valid_i     (1'b0),
    .rec_i           (rec),
    .rec_ready_o     (rec_ready),
    .sum_valid_i     (1'b0),
    .sum_i           (sum),
    .sum_ready_o     (sum_ready),
    .head_rec_valid_o(head_rec_valid),
    .head_rec_o      (head_rec),
    .head_rec_pop_i  (1'b0),
    .head_sum_valid_o(head_sum_valid),
    .head_sum_o      (head_sum),
    .head_sum_pop_i  (1'b0),
    .level_o         (level),
    .stall_o         (stall)
  );

  task automatic check_outputs();
    check_known("rec_ready_o", $isunknown(rec_ready), in_reset);
    check_known("sum_ready_o", $isunknown(sum_ready), in_reset);
    check_known("head_rec_valid_o", $isunknown(head_rec_valid), in_reset);
    check_known("head_sum_valid_o", $isunknown(head_sum_valid), in_reset);
    check_known("level_o", $isunknown(level), in_reset);
    check_known("stall_o", $isunknown(stall), in_reset);
  endtask

endmodule
