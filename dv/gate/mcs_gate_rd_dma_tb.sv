`timescale 1ns / 1ps

module mcs_gate_rd_dma_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_rd_dma";

  `include "mcs_gate_reset.svh"

  localparam int unsigned Lanes = DefaultCfg.lanes;

  reg_cfg_t cfg;
  job_t job;
  axi_r_t axi_r;
  rd_cmd_t [ReadClients-1:0] commands;
  payload_cmd_t [Lanes-1:0] payloads;
  payload_skip_t [Lanes-1:0] skips;
  window_cmd_t [Lanes-1:0] windows;

  logic ar_valid;
  logic r_ready;
  logic [ReadClients-1:0] command_ready;
  logic [ReadClients-1:0] data_valid;
  logic [Lanes-1:0] payload_ready;
  logic drain_valid;
  logic idle;
  logic mem_timeout;
  logic [Lanes-1:0] mem_wait;
  logic [Lanes-1:0] window_ready;
  logic [Lanes-1:0] window_mem_wait;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  axi_ax_t axi_ar;
  rd_data_t [ReadClients-1:0] data;
  drain_beat_t drain;
  logic [63:0] payload_bytes;
  logic [63:0] header_bytes;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg = '0;
  assign job = '0;
  assign axi_r = '0;
  assign commands = '0;
  assign payloads = '0;
  assign skips = '0;
  assign windows = '0;

  mcs_rd_dma u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .job_i           (job),
    .job_start_i     (1'b0),
    .abort_i         (1'b0),
    .ar_o            (axi_ar),
    .ar_valid_o      (ar_valid),
    .ar_ready_i      (1'b0),
    .r_i             (axi_r),
    .r_valid_i       (1'b0),
    .r_ready_o       (r_ready),
    .cmd_valid_i     ('0),
    .cmd_i           (commands),
    .cmd_second_i    (1'b0),
    .cmd_ready_o     (command_ready),
    .data_valid_o    (data_valid),
    .data_o          (data),
    .pay_valid_i     ('0),
    .pay_i           (payloads),
    .pay_ready_o     (payload_ready),
    .line_free_i     ('0),
    .skip_valid_i    ('0),
    .skip_i          (skips),
    .mem_wait_o      (mem_wait),
    .win_valid_i     ('0),
    .win_i           (windows),
    .win_ready_o     (window_ready),
    .win_line_free_i ('0),
    .win_skip_valid_i('0),
    .win_skip_i      (skips),
    .win_mem_wait_o  (window_mem_wait),
    .drain_valid_o   (drain_valid),
    .drain_o         (drain),
    .idle_o          (idle),
    .mem_timeout_o   (mem_timeout),
    .payload_bytes_o (payload_bytes),
    .header_bytes_o  (header_bytes)
  );

  task automatic check_outputs();
    check_known("ar_valid_o", $isunknown(ar_valid), in_reset);
    check_known("r_ready_o", $isunknown(r_ready), in_reset);
    check_known("cmd_ready_o", $isunknown(command_ready), in_reset);
    check_known("data_valid_o", $isunknown(data_valid), in_reset);
    check_known("pay_ready_o", $isunknown(payload_ready), in_reset);
    check_known("drain_valid_o", $isunknown(drain_valid), in_reset);
    check_known("idle_o", $isunknown(idle), in_reset);
    check_known("mem_timeout_o", $isunknown(mem_timeout), in_reset);
    check_known("mem_wait_o", $isunknown(mem_wait), in_reset);
    check_known("win_ready_o", $isunknown(window_ready), in_reset);
    check_known("win_mem_wait_o", $isunknown(window_mem_wait), in_reset);
  endtask

endmodule
