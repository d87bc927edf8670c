`timescale 1ns / 1ps

module mcs_gate_ramp_split_tb;
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_ramp_split";

  `include "mcs_gate_reset.svh"

value_edge_t [MaxValueEdges-1:0] value_edges;
  elem_t elem;

  logic elem_ready;
  logic word_valid;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  split_word_t word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign value_edges = '0;
  assign elem        = '0;

  mcs_ramp_split u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .flush_i           (1'b0),
    .value_edge_i      (value_edges),
    .value_edge_valid_i('0),
    .elem_valid_i      (1'b0),
    .elem_i            (elem),
    .elem_ready_o      (elem_ready),
    .word_valid_o      (word_valid),
    .word_o            (word),
    .word_ready_i      (1'b0)
  );

  task automatic check_outputs();
    check_known("elem_ready_o", $isunknown(elem_ready), in_reset);
    check_known("word_valid_o", $isunknown(word_valid), in_reset);
  endtask

endmodule
