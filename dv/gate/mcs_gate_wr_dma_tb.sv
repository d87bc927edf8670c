`timescale 1ns / 1ps

module mcs_gate_wr_dma_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_wr_dma";

  `include "mcs_gate_reset.svh"

reg_cfg_t cfg;
  job_t job;
  axi_b_t axi_b;
  result_record_t result;
  wr_cmd_t [WriteClients-1:1] write_cmds;

  logic aw_valid;
  logic w_valid;
  logic b_ready;
  logic result_ready;
  logic [WriteClients-1:1] write_ready;
  logic [WriteClients-1:0] ack_valid;
  logic write_error;
  logic idle;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  axi_ax_t axi_aw;
  axi_w_t axi_w;
  logic [WriteClients-1:0] ack_error;
  logic [BigRingPtrWidth-1:0] result_tail;
  logic [31:0] records_written;
  logic [31:0] records_dropped;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg = '0;
  assign job = '0;
  assign axi_b = '0;
  assign result = '0;
  assign write_cmds = '0;

  mcs_wr_dma u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .job_i            (job),
    .job_start_i      (1'b0),
    .abort_i          (1'b0),
    .aw_o             (axi_aw),
    .aw_valid_o       (aw_valid),
    .aw_ready_i       (1'b0),
    .w_o              (axi_w),
    .w_valid_o        (w_valid),
    .w_ready_i        (1'b0),
    .b_i              (axi_b),
    .b_valid_i        (1'b0),
    .b_ready_o        (b_ready),
    .res_valid_i      (1'b0),
    .res_i            (result),
    .res_ready_o      (result_ready),
    .res_commit_i     (1'b0),
    .res_rewind_i     (1'b0),
    .wr_valid_i       ('0),
    .wr_cmd_i         (write_cmds),
    .wr_ready_o       (write_ready),
    .ack_valid_o      (ack_valid),
    .ack_error_o      (ack_error),
    .result_tail_o    (result_tail),
    .records_written_o(records_written),
    .records_dropped_o(records_dropped),
    .write_error_o    (write_error),
    .idle_o           (idle)
  );

  task automatic check_outputs();
    check_known("aw_valid_o", $isunknown(aw_valid), in_reset);
    check_known("w_valid_o", $isunknown(w_valid), in_reset);
    check_known("b_ready_o", $isunknown(b_ready), in_reset);
    check_known("res_ready_o", $isunknown(result_ready), in_reset);
    check_known("wr_ready_o", $isunknown(write_ready), in_reset);
    check_known("ack_valid_o", $isunknown(ack_valid), in_reset);
    check_known("write_error_o", $isunknown(write_error), in_reset);
    check_known("idle_o", $isunknown(idle), in_reset);
  endtask

endmodule
