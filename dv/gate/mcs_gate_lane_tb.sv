`timescale 1ns / 1ps

module mcs_gate_lane_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_lane";

  `include "mcs_gate_reset.svh"

job_t job;
  block_t block;
  lane_beat_t beat;
  value_edge_t [MaxValueEdges-1:0] value_edges;

  logic block_ready;
  logic line_free;
  logic elem_valid;
  logic busy;
  logic block_start;
  logic starved;
  logic skip_valid;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  elem_t elem;
  logic [TimeWidth-1:0] elem_last;
  logic [PayloadPosWidth-1:0] block_number;
  payload_skip_t skip;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job         = '0;
  assign block       = '0;
  assign beat        = '0;
  assign value_edges = '0;

  mcs_lane u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .job_i             (job),
    .job_start_i       (1'b0),
    .value_edge_i      (value_edges),
    .value_edge_valid_i('0),
    .abort_i           (1'b0),
    .timeout_i         (1'b0),
    .timeout_number_i  ('0),
    .block_valid_i     (1'b0),
    .block_i           (block),
    .block_ready_o     (block_ready),
    .beat_valid_i      (1'b0),
    .beat_i            (beat),
    .line_free_o       (line_free),
    .verdict_valid_i   (1'b0),
    .verdict_ok_i      (1'b0),
    .elem_valid_o      (elem_valid),
    .elem_o            (elem),
    .elem_last_o       (elem_last),
    .elem_ready_i      (1'b0),
    .busy_o            (busy),
    .block_start_o     (block_start),
    .block_number_o    (block_number),
    .starved_o         (starved),
    .skip_valid_o      (skip_valid),
    .skip_o            (skip)
  );

  task automatic check_outputs();
    check_known("block_ready_o", $isunknown(block_ready), in_reset);
    check_known("line_free_o", $isunknown(line_free), in_reset);
    check_known("elem_valid_o", $isunknown(elem_valid), in_reset);
    check_known("busy_o", $isunknown(busy), in_reset);
    check_known("block_start_o", $isunknown(block_start), in_reset);
    check_known("starved_o", $isunknown(starved), in_reset);
    check_known("skip_valid_o", $isunknown(skip_valid), in_reset);
  endtask

endmodule
