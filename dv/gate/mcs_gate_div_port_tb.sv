`timescale 1ns / 1ps

module mcs_gate_div_port_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_div_port";

  `include "mcs_gate_reset.svh"

  localparam int unsigned Requesters = DefaultCfg.lanes;

  logic [Requesters-1:0][TimeWidth-1:0] operands;

  logic [Requesters-1:0] req_ready;
  logic [Requesters-1:0] rsp_valid;
  logic div_req_valid;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TimeWidth-1:0] quotient;
  logic [TimeWidth-1:0] remainder;
  logic [TimeWidth-1:0] div_dividend;
  logic [TimeWidth-1:0] div_divisor;
  /* verilator lint_on UNUSEDSIGNAL */

  assign operands = '0;

  mcs_div_port u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .req_valid_i    ('0),
    .dividend_i     (operands),
    .divisor_i      (operands),
    .req_ready_o    (req_ready),
    .rsp_valid_o    (rsp_valid),
    .quotient_o     (quotient),
    .remainder_o    (remainder),
    .div_req_valid_o(div_req_valid),
    .div_dividend_o (div_dividend),
    .div_divisor_o  (div_divisor),
    .div_req_ready_i(1'b0),
    .div_rsp_valid_i(1'b0),
    .div_quotient_i ('0),
    .div_remainder_i('0)
  );

  task automatic check_outputs();
    check_known("req_ready_o", $isunknown(req_ready), in_reset);
    check_known("rsp_valid_o", $isunknown(rsp_valid), in_reset);
    check_known("div_req_valid_o", $isunknown(div_req_valid), in_reset);
  endtask

endmodule
