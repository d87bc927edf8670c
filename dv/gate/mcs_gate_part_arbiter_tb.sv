`timescale 1ns / 1ps

module mcs_gate_part_arbiter_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_part_arbiter";

  `include "mcs_gate_reset.svh"

record_t rec;
  record_t part;

  logic rec_ready;
  logic part_ready;
  logic push_valid;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  record_t push;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rec  = '0;
  assign part = '0;

  mcs_part_arbiter u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .flush_i     (1'b0),
    .rec_valid_i (1'b0),
    .rec_i       (rec),
    .rec_ready_o (rec_ready),
    .part_valid_i(1'b0),
    .part_i      (part),
    .part_ready_o(part_ready),
    .sum_valid_i (1'b0),
    .sum_ready_i (1'b0),
    .push_valid_o(push_valid),
    .push_o      (push),
    .push_ready_i(1'b0)
  );

  task automatic check_outputs();
    check_known("rec_ready_o", $isunknown(rec_ready), in_reset);
    check_known("part_ready_o", $isunknown(part_ready), in_reset);
    check_known("push_valid_o", $isunknown(push_valid), in_reset);
  endtask

endmodule
