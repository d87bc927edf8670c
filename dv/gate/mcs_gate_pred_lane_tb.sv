`timescale 1ns / 1ps

module mcs_gate_pred_lane_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_pred_lane";

  `include "mcs_gate_reset.svh"

job_t job;
  elem_t elem;

  logic elem_ready;
  logic [MaxValueEdges-1:0] value_edge_valid;
  logic div_req_valid;
  logic out_valid;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TimeWidth-1:0] div_dividend;
  logic [TimeWidth-1:0] div_divisor;
  value_edge_t [MaxValueEdges-1:0] value_edges;
  pred_out_t out;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job  = '0;
  assign elem = '0;

  mcs_pred_lane u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .job_i             (job),
    .job_start_i       (1'b0),
    .abort_i           (1'b0),
    .elem_valid_i      (1'b0),
    .elem_i            (elem),
    .elem_ready_o      (elem_ready),
    .value_edge_o      (value_edges),
    .value_edge_valid_o(value_edge_valid),
    .div_req_valid_o   (div_req_valid),
    .div_dividend_o    (div_dividend),
    .div_divisor_o     (div_divisor),
    .div_req_ready_i   (1'b0),
    .div_rsp_valid_i   (1'b0),
    .div_quotient_i    ('0),
    .div_remainder_i   ('0),
    .out_valid_o       (out_valid),
    .out_o             (out),
    .out_ready_i       (1'b0)
  );

  task automatic check_outputs();
    check_known("elem_ready_o", $isunknown(elem_ready), in_reset);
    check_known("value_edge_valid_o", $isunknown(value_edge_valid), in_reset);
    check_known("div_req_valid_o", $isunknown(div_req_valid), in_reset);
    check_known("out_valid_o", $isunknown(out_valid), in_reset);
  endtask

endmodule
