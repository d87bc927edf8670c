`timescale 1ns / 1ps

module mcs_gate_div64_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_div64";

  `include "mcs_gate_reset.svh"

  localparam int unsigned Requesters = DefaultCfg.lanes;

  logic [Requesters-1:0][TimeWidth-1:0] operands;

  logic [Requesters-1:0] req_ready;
  logic [Requesters-1:0] rsp_valid;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TimeWidth-1:0] quotient;
  logic [TimeWidth-1:0] remainder;
  /* verilator lint_on UNUSEDSIGNAL */

  assign operands = '0;

  mcs_div64 u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .req_valid_i('0),
    .dividend_i (operands),
    .divisor_i  (operands),
    .req_ready_o(req_ready),
    .rsp_valid_o(rsp_valid),
    .quotient_o (quotient),
    .remainder_o(remainder)
  );

  task automatic check_outputs();
    check_known("req_ready_o", $isunknown(req_ready), in_reset);
    check_known("rsp_valid_o", $isunknown(rsp_valid), in_reset);
  endtask

endmodule
