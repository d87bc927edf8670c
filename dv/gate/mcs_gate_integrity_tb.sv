`timescale 1ns / 1ps

module mcs_gate_integrity_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_integrity";

  `include "mcs_gate_reset.svh"

  localparam int unsigned Lanes = DefaultCfg.lanes;

  drain_beat_t drain;
  block_t [Lanes-1:0] blocks;

  logic [Lanes-1:0] block_ready;
  logic [Lanes-1:0] beat_valid;
  logic [Lanes-1:0] verdict_valid;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  lane_beat_t [Lanes-1:0] beats;
  logic [Lanes-1:0] verdict_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  assign drain  = '0;
  assign blocks = '0;

  mcs_integrity u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .job_start_i    (1'b0),
    .abort_i        (1'b0),
    .drain_valid_i  (1'b0),
    .drain_i        (drain),
    .block_valid_i  ('0),
    .block_i        (blocks),
    .block_ready_o  (block_ready),
    .beat_valid_o   (beat_valid),
    .beat_o         (beats),
    .verdict_valid_o(verdict_valid),
    .verdict_ok_o   (verdict_ok)
  );

  task automatic check_outputs();
    check_known("block_ready_o", $isunknown(block_ready), in_reset);
    check_known("beat_valid_o", $isunknown(beat_valid), in_reset);
    check_known("verdict_valid_o", $isunknown(verdict_valid), in_reset);
  endtask

endmodule
