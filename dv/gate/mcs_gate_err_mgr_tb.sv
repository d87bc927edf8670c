`timescale 1ns / 1ps

module mcs_gate_err_mgr_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_err_mgr";

  `include "mcs_gate_reset.svh"

  localparam int unsigned Lanes = DefaultCfg.lanes;

  reg_cfg_t cfg;
  job_t job;
  status_event_t scan_status;
  status_event_t commit_status;
  logic [Lanes-1:0] lane_inputs;
  logic [Lanes-1:0][PayloadPosWidth-1:0] lane_numbers;

  logic finish_done;
  logic scan_status_ready;
  logic commit_status_ready;
  logic abort;
  logic [Lanes-1:0] lane_timeout;
  logic query_done;
  logic [$bits(job_code_e)-1:0] query_code;
  logic status_valid;
  logic qlog_valid;
  logic qlog_drop_event;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  wr_cmd_t status_cmd;
  wr_cmd_t qlog_cmd;
  logic [Lanes-1:0][PayloadPosWidth-1:0] lane_timeout_number;
  logic [BigRingPtrWidth-1:0] qlog_tail;
  logic [31:0] qlog_drops;
  logic [BlockCountWidth-1:0] blocks_ok;
  logic [BlockCountWidth-1:0] blocks_pruned;
  logic [BlockCountWidth-1:0] blocks_flagged;
  logic [BlockCountWidth-1:0] blocks_aborted;
  logic [31:0] qlog_written;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg = '0;
  assign job = '0;
  assign scan_status = '0;
  assign commit_status = '0;
  assign lane_inputs = '0;
  assign lane_numbers = '0;

  mcs_err_mgr u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .cfg_i                (cfg),
    .job_i                (job),
    .job_start_i          (1'b0),
    .job_active_i         (1'b0),
    .finish_i             (1'b0),
    .finish_done_o        (finish_done),
    .scan_status_valid_i  (1'b0),
    .scan_status_i        (scan_status),
    .scan_status_ready_o  (scan_status_ready),
    .commit_status_valid_i(1'b0),
    .commit_status_i      (commit_status),
    .commit_status_ready_o(commit_status_ready),
    .host_abort_i         (1'b0),
    .policy_abort_i       (1'b0),
    .write_error_i        (1'b0),
    .join_overflow_i      (1'b0),
    .window_error_i       (1'b0),
    .mem_timeout_i        (1'b0),
    .abort_o              (abort),
    .scan_done_i          (1'b0),
    .dispatch_idle_i      (1'b1),
    .reorder_idle_i       (1'b1),
    .read_idle_i          (1'b1),
    .walk_idle_i          (1'b1),
    .walk_stopped_i       (1'b0),
    .lane_busy_i          (lane_inputs),
    .lane_starved_i       (lane_inputs),
    .lane_mem_wait_i      (lane_inputs),
    .lane_window_wait_i   (lane_inputs),
    .lane_window_number_i (lane_numbers),
    .lane_block_start_i   (lane_inputs),
    .lane_block_number_i  (lane_numbers),
    .lane_timeout_o       (lane_timeout),
    .lane_timeout_number_o(lane_timeout_number),
    .query_done_o         (query_done),
    .query_code_o         (query_code),
    .status_valid_o       (status_valid),
    .status_cmd_o         (status_cmd),
    .status_ready_i       (1'b0),
    .qlog_valid_o         (qlog_valid),
    .qlog_cmd_o           (qlog_cmd),
    .qlog_ready_i         (1'b0),
    .qlog_ack_valid_i     (1'b0),
    .qlog_tail_o          (qlog_tail),
    .qlog_drops_o         (qlog_drops),
    .qlog_drop_event_o    (qlog_drop_event),
    .blocks_ok_o          (blocks_ok),
    .blocks_pruned_o      (blocks_pruned),
    .blocks_flagged_o     (blocks_flagged),
    .blocks_aborted_o     (blocks_aborted),
    .qlog_written_o       (qlog_written)
  );

  task automatic check_outputs();
    check_known("finish_done_o", $isunknown(finish_done), in_reset);
    check_known("scan_status_ready_o", $isunknown(scan_status_ready), in_reset);
    check_known("commit_status_ready_o", $isunknown(commit_status_ready), in_reset);
    check_known("abort_o", $isunknown(abort), in_reset);
    check_known("lane_timeout_o", $isunknown(lane_timeout), in_reset);
    check_known("query_done_o", $isunknown(query_done), in_reset);
    check_known("query_code_o", $isunknown(query_code), in_reset);
    check_known("status_valid_o", $isunknown(status_valid), in_reset);
    check_known("qlog_valid_o", $isunknown(qlog_valid), in_reset);
    check_known("qlog_drop_event_o", $isunknown(qlog_drop_event), in_reset);
  endtask

endmodule
