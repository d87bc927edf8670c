`timescale 1ns / 1ps

module mcs_gate_window_split_tb;
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_window_split";

  `include "mcs_gate_reset.svh"

value_edge_t [MaxValueEdges-1:0] value_edges;
  elem_t elem;
  window_token_t win;

  logic elem_ready;
  logic win_ready;
  logic win_drop;
  logic elem_valid;
  logic win_wait;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  elem_t out;
  /* verilator lint_on UNUSEDSIGNAL */

  assign value_edges = '0;
  assign elem        = '0;
  assign win         = '0;

  // the a phase of a join, so the registered path is the one checked
  mcs_window_split u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .flush_i           (1'b0),
    .join_i            (1'b1),
    .value_edge_i      (value_edges),
    .value_edge_valid_i('0),
    .elem_valid_i      (1'b0),
    .elem_i            (elem),
    .elem_last_i       ('0),
    .elem_ready_o      (elem_ready),
    .win_valid_i       (1'b0),
    .win_i             (win),
    .win_ready_o       (win_ready),
    .win_drop_o        (win_drop),
    .win_wait_o        (win_wait),
    .win_wait_pos_o    (),
    .timeout_i         (1'b0),
    .timeout_number_i  ('0),
    .cut_skip_valid_o  (),
    .cut_skip_o        (),
    .elem_valid_o      (elem_valid),
    .elem_o            (out),
    .elem_ready_i      (1'b0)
  );

  task automatic check_outputs();
    check_known("elem_ready_o", $isunknown(elem_ready), in_reset);
    check_known("win_ready_o", $isunknown(win_ready), in_reset);
    check_known("win_drop_o", $isunknown(win_drop), in_reset);
    check_known("elem_valid_o", $isunknown(elem_valid), in_reset);
    check_known("win_wait_o", $isunknown(win_wait), in_reset);
  endtask

endmodule
