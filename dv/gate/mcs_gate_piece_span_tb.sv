`timescale 1ns / 1ps

module mcs_gate_piece_span_tb;
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_piece_span";

  `include "mcs_gate_reset.svh"

pred_out_t word;

  logic in_ready;
  logic out_valid;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  span_word_t out;
  /* verilator lint_on UNUSEDSIGNAL */

  assign word = '0;

  mcs_piece_span u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .job_start_i(1'b0),
    .abort_i    (1'b0),
    .in_valid_i (1'b0),
    .in_i       (word),
    .in_ready_o (in_ready),
    .out_valid_o(out_valid),
    .out_o      (out),
    .out_ready_i(1'b0)
  );

  task automatic check_outputs();
    check_known("in_ready_o", $isunknown(in_ready), in_reset);
    check_known("out_valid_o", $isunknown(out_valid), in_reset);
  endtask

endmodule
