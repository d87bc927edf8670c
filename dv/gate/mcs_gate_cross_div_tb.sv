`timescale 1ns / 1ps

module mcs_gate_cross_div_tb;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_cross_div";

  `include "mcs_gate_reset.svh"

  logic rsp_valid;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] quotient;
  logic [31:0] remainder;
  logic [31:0] divisor;
  logic tag;
  /* verilator lint_on UNUSEDSIGNAL */

  mcs_cross_div u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .flush_i    (1'b0),
    .req_valid_i(1'b0),
    .dividend_i ('0),
    .divisor_i  ('0),
    .tag_i      (1'b0),
    .rsp_valid_o(rsp_valid),
    .quotient_o (quotient),
    .remainder_o(remainder),
    .divisor_o  (divisor),
    .tag_o      (tag)
  );

  task automatic check_outputs();
    check_known("rsp_valid_o", $isunknown(rsp_valid), in_reset);
  endtask

endmodule
