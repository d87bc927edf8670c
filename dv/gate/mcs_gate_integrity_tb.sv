`timescale 1ns / 1ps

module mcs_gate_integrity_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam int unsigned Lanes = DefaultCfg.lanes;

  logic clk;
  // the units also sample the reset in their assertions
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic in_reset;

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

  initial clk = 1'b0;
  always #5 clk = !clk;

  task automatic check_outputs();
    check_known("block_ready_o", $isunknown(block_ready), in_reset);
    check_known("beat_valid_o", $isunknown(beat_valid), in_reset);
    check_known("verdict_valid_o", $isunknown(verdict_valid), in_reset);
  endtask

  initial begin
    rst_n = 1'b0;
    in_reset = 1'b1;
    repeat (2) @(posedge clk);
    repeat (ResetCycles) begin
      @(negedge clk);
      check_outputs();
    end
    rst_n = 1'b1;
    in_reset = 1'b0;
    repeat (RunCycles) begin
      @(negedge clk);
      check_outputs();
    end
    report("mcs_integrity");
    $finish;
  end

endmodule
