`timescale 1ns / 1ps

module mcs_gate_dispatch_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_dispatch";

  `include "mcs_gate_reset.svh"

  localparam int unsigned Lanes = DefaultCfg.lanes;
  localparam int unsigned QueueLevelWidth = 8;

  job_t job;
  block_t cand;
  logic [Lanes-1:0][QueueLevelWidth-1:0] queue_level;

  logic cand_ready;
  logic [Lanes-1:0] lane_valid;
  logic [Lanes-1:0] integ_valid;
  logic [Lanes-1:0] pay_valid;
  logic [Lanes-1:0] win_valid;
  logic order_valid;
  logic idle;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  block_t [Lanes-1:0] lane_block;
  payload_cmd_t [Lanes-1:0] pay;
  window_cmd_t [Lanes-1:0] win;
  order_t order;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job         = '0;
  assign cand        = '0;
  assign queue_level = '0;

  mcs_dispatch u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .job_i         (job),
    .job_start_i   (1'b0),
    .abort_i       (1'b0),
    .cand_valid_i  (1'b0),
    .cand_i        (cand),
    .cand_ready_o  (cand_ready),
    .lane_valid_o  (lane_valid),
    .lane_block_o  (lane_block),
    .lane_ready_i  ('0),
    .integ_valid_o (integ_valid),
    .integ_ready_i ('0),
    .pay_valid_o   (pay_valid),
    .pay_o         (pay),
    .pay_ready_i   ('0),
    .win_valid_o   (win_valid),
    .win_o         (win),
    .win_ready_i   ('0),
    .order_valid_o (order_valid),
    .order_o       (order),
    .order_ready_i (1'b0),
    .credit_valid_i(1'b0),
    .credit_lane_i ('0),
    .queue_level_i (queue_level),
    .idle_o        (idle)
  );

  task automatic check_outputs();
    check_known("cand_ready_o", $isunknown(cand_ready), in_reset);
    check_known("lane_valid_o", $isunknown(lane_valid), in_reset);
    check_known("integ_valid_o", $isunknown(integ_valid), in_reset);
    check_known("pay_valid_o", $isunknown(pay_valid), in_reset);
    check_known("win_valid_o", $isunknown(win_valid), in_reset);
    check_known("order_valid_o", $isunknown(order_valid), in_reset);
    check_known("idle_o", $isunknown(idle), in_reset);
  endtask

endmodule
