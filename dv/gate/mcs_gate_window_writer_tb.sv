`timescale 1ns / 1ps

module mcs_gate_window_writer_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_window_writer";

  `include "mcs_gate_reset.svh"

job_t job;
  result_record_t res;

  logic res_ready;
  logic wr_valid;
  logic [JoinWindowIndexWidth-1:0] windows_written;
  logic join_overflow;
  logic commit_done;
  logic commit_overflow;
  logic room;
  logic idle;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  wr_cmd_t wr_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job = '0;
  assign res = '0;

  mcs_window_writer u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .job_i            (job),
    .job_start_i      (1'b0),
    .res_valid_i      (1'b0),
    .res_i            (res),
    .res_ready_o      (res_ready),
    .res_commit_i     (1'b0),
    .res_rewind_i     (1'b0),
    .wr_valid_o       (wr_valid),
    .wr_cmd_o         (wr_cmd),
    .wr_ready_i       (1'b0),
    .ack_valid_i      (1'b0),
    .windows_written_o(windows_written),
    .join_overflow_o  (join_overflow),
    .commit_done_o    (commit_done),
    .commit_overflow_o(commit_overflow),
    .room_o           (room),
    .idle_o           (idle)
  );

  task automatic check_outputs();
    check_known("res_ready_o", $isunknown(res_ready), in_reset);
    check_known("wr_valid_o", $isunknown(wr_valid), in_reset);
    check_known("windows_written_o", $isunknown(windows_written), in_reset);
    check_known("join_overflow_o", $isunknown(join_overflow), in_reset);
    check_known("commit_done_o", $isunknown(commit_done), in_reset);
    check_known("commit_overflow_o", $isunknown(commit_overflow), in_reset);
    check_known("room_o", $isunknown(room), in_reset);
    check_known("idle_o", $isunknown(idle), in_reset);
  endtask

endmodule
