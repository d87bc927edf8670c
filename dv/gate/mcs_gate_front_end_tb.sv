`timescale 1ns / 1ps

module mcs_gate_front_end_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_front_end";

  `include "mcs_gate_reset.svh"

axil_req_t axil_req;
  rd_data_t rd_data;
  job_code_e query_code;
  job_stats_t stats;

  logic irq;
  logic rd_cmd_valid;
  logic job_start;
  logic job_active;
  logic host_abort;
  logic finish;
  logic cq_valid;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  axil_rsp_t axil_rsp;
  reg_cfg_t cfg;
  rd_cmd_t rd_cmd;
  job_t job;
  wr_cmd_t cq_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign axil_req = '0;
  assign rd_data = '0;
  assign query_code = job_code_e'(0);
  assign stats = '0;

  mcs_front_end u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .s_axil_req_i     (axil_req),
    .s_axil_rsp_o     (axil_rsp),
    .irq_o            (irq),
    .cfg_o            (cfg),
    .rd_cmd_valid_o   (rd_cmd_valid),
    .rd_cmd_o         (rd_cmd),
    .rd_cmd_ready_i   (1'b0),
    .rd_data_valid_i  (1'b0),
    .rd_data_i        (rd_data),
    .job_start_o      (job_start),
    .job_o            (job),
    .job_active_o     (job_active),
    .host_abort_o     (host_abort),
    .query_done_i     (1'b0),
    .query_code_i     (query_code),
    .finish_o         (finish),
    .finish_done_i    (1'b0),
    .write_idle_i     (1'b1),
    .stats_i          (stats),
    .windows_written_i('0),
    .join_overflow_i  (1'b0),
    .cq_valid_o       (cq_valid),
    .cq_cmd_o         (cq_cmd),
    .cq_ready_i       (1'b0),
    .cq_ack_valid_i   (1'b0),
    .cq_ack_error_i   (1'b0),
    .result_tail_i    ('0),
    .qlog_tail_i      ('0),
    .qlog_drops_i     ('0),
    .qlog_drop_event_i(1'b0),
    .mem_timeout_i    (1'b0)
  );

  task automatic check_outputs();
    check_known("s_axil_rsp_o.aw_ready", $isunknown(axil_rsp.aw_ready), in_reset);
    check_known("s_axil_rsp_o.w_ready", $isunknown(axil_rsp.w_ready), in_reset);
    check_known("s_axil_rsp_o.b_valid", $isunknown(axil_rsp.b_valid), in_reset);
    check_known("s_axil_rsp_o.ar_ready", $isunknown(axil_rsp.ar_ready), in_reset);
    check_known("s_axil_rsp_o.r_valid", $isunknown(axil_rsp.r_valid), in_reset);
    check_known("irq_o", $isunknown(irq), in_reset);
    check_known("rd_cmd_valid_o", $isunknown(rd_cmd_valid), in_reset);
    check_known("job_start_o", $isunknown(job_start), in_reset);
    check_known("job_active_o", $isunknown(job_active), in_reset);
    check_known("host_abort_o", $isunknown(host_abort), in_reset);
    check_known("finish_o", $isunknown(finish), in_reset);
    check_known("cq_valid_o", $isunknown(cq_valid), in_reset);
  endtask

endmodule
