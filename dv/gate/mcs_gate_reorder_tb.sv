`timescale 1ns / 1ps

module mcs_gate_reorder_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_reorder";

  `include "mcs_gate_reset.svh"

  localparam int unsigned Lanes = DefaultCfg.lanes;

  job_t job;
  order_t order;
  record_t [Lanes-1:0] records;
  summary_t [Lanes-1:0] summaries;

  logic order_ready;
  logic [Lanes-1:0] rec_pop;
  logic [Lanes-1:0] sum_pop;
  logic commit_valid;
  logic status_valid;
  logic credit_valid;
  logic policy_abort;
  logic idle;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  commit_t commit;
  status_event_t status;
  logic [LaneIdWidth-1:0] credit_lane;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job       = '0;
  assign order     = '0;
  assign records   = '0;
  assign summaries = '0;

  mcs_reorder u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .job_i               (job),
    .job_start_i         (1'b0),
    .abort_i             (1'b0),
    .order_valid_i       (1'b0),
    .order_i             (order),
    .order_ready_o       (order_ready),
    .rec_valid_i         ('0),
    .rec_i               (records),
    .rec_pop_o           (rec_pop),
    .sum_valid_i         ('0),
    .sum_i               (summaries),
    .sum_pop_o           (sum_pop),
    .commit_valid_o      (commit_valid),
    .commit_o            (commit),
    .commit_ready_i      (1'b0),
    .status_valid_o      (status_valid),
    .status_o            (status),
    .status_ready_i      (1'b0),
    .credit_valid_o      (credit_valid),
    .credit_lane_o       (credit_lane),
    .policy_abort_o      (policy_abort),
    .window_commit_done_i(1'b0),
    .window_overflow_i   (1'b0),
    .window_room_i       (1'b0),
    .idle_o              (idle)
  );

  task automatic check_outputs();
    check_known("order_ready_o", $isunknown(order_ready), in_reset);
    check_known("rec_pop_o", $isunknown(rec_pop), in_reset);
    check_known("sum_pop_o", $isunknown(sum_pop), in_reset);
    check_known("commit_valid_o", $isunknown(commit_valid), in_reset);
    check_known("status_valid_o", $isunknown(status_valid), in_reset);
    check_known("credit_valid_o", $isunknown(credit_valid), in_reset);
    check_known("policy_abort_o", $isunknown(policy_abort), in_reset);
    check_known("idle_o", $isunknown(idle), in_reset);
  endtask

endmodule
