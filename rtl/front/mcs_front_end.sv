module mcs_front_end
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg,
  parameter type axil_req_t = mcs_pkg::axil_req_t,
  parameter type axil_rsp_t = mcs_pkg::axil_rsp_t
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  axil_req_t                             s_axil_req_i,
  output axil_rsp_t                             s_axil_rsp_o,
  output logic                                  irq_o,
  output reg_cfg_t                              cfg_o,
  output logic                                  rd_cmd_valid_o,
  output rd_cmd_t                               rd_cmd_o,
  output logic                                  rd_second_o,
  input  logic                                  rd_cmd_ready_i,
  input  logic                                  rd_data_valid_i,
  input  rd_data_t                              rd_data_i,
  output logic                                  job_start_o,
  output job_t                                  job_o,
  output logic                                  job_active_o,
  output logic                                  host_abort_o,
  input  logic                                  query_done_i,
  input  job_code_e                             query_code_i,
  output logic                                  finish_o,
  input  logic                                  finish_done_i,
  input  logic                                  write_idle_i,
  input  job_stats_t                            stats_i,
  input  logic       [JoinWindowIndexWidth-1:0] windows_written_i,
  input  logic                                  join_overflow_i,
  output logic                                  cq_valid_o,
  output wr_cmd_t                               cq_cmd_o,
  input  logic                                  cq_ready_i,
  input  logic                                  cq_ack_valid_i,
  input  logic                                  cq_ack_error_i,
  input  logic       [     BigRingPtrWidth-1:0] result_tail_i,
  input  logic       [     BigRingPtrWidth-1:0] qlog_tail_i,
  input  logic       [                    31:0] qlog_drops_i,
  input  logic                                  qlog_drop_event_i,
  input  logic                                  mem_timeout_i
);

  reg_cfg_t cfg;
  logic [RingPtrWidth-1:0] sq_tail;
  logic [RingPtrWidth-1:0] cq_head;
  logic [IrqBits-1:0] irq_enable;
  logic [IrqBits-1:0] irq_clear;
  logic [IrqBits-1:0] irq_status;
  logic abort_write;
  logic [RingIndexWidth-1:0] abort_index;

  logic busy;
  logic [RingPtrWidth-1:0] sq_head;
  logic [RingPtrWidth-1:0] cq_tail;
  logic [31:0] jobs_done;
  logic mem_timeout;
  logic cq_write_error;
  logic completion;
  logic fatal;

  logic fetch_start;
  logic fetch_second;
  logic fetch_extension;
  logic [AddrWidth-1:0] fetch_base;
  logic [RingIndexWidth-1:0] fetch_index;
  logic fetch_data_done;
  logic fetch_done;
  job_code_e fetch_code;
  job_t fetch_job;
  logic [15:0] fetch_job_id;
  logic [31:0] fetch_block_count;
  logic fetch_join;
  logic fetch_pattern;
  logic [AddrWidth-1:0] fetch_second_addr;
  logic [AddrWidth-1:0] fetch_join_base;
  logic [AddrWidth-1:0] fetch_join_size;
  logic [TimeWidth-1:0] fetch_asof_limit;

  logic cq_start;
  logic [15:0] cq_job_id;
  job_code_e cq_code;
  logic [RingIndexWidth-1:0] cq_sq_index;
  logic [31:0] cq_block_count;
  job_stats_t cq_stats;
  logic cq_join;
  logic [JoinWindowIndexWidth-1:0] cq_windows;
  logic [BlockCountWidth-1:0] cq_second_flagged;
  logic cq_done;
  logic cq_error;

  // registers
  mcs_regs #(
    .axil_req_t(axil_req_t),
    .axil_rsp_t(axil_rsp_t)
  ) u_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axil_req_i    (s_axil_req_i),
    .s_axil_rsp_o    (s_axil_rsp_o),
    .cfg_o           (cfg),
    .sq_tail_o       (sq_tail),
    .cq_head_o       (cq_head),
    .irq_enable_o    (irq_enable),
    .irq_clear_o     (irq_clear),
    .abort_write_o   (abort_write),
    .abort_index_o   (abort_index),
    .busy_i          (busy),
    .mem_timeout_i   (mem_timeout),
    .cq_write_error_i(cq_write_error),
    .sq_head_i       (sq_head),
    .cq_tail_i       (cq_tail),
    .jobs_done_i     (jobs_done),
    .irq_status_i    (irq_status),
    .result_tail_i   (result_tail_i),
    .qlog_tail_i     (qlog_tail_i),
    .qlog_drops_i    (qlog_drops_i)
  );

  assign cfg_o = cfg;

  // job sequencing
  mcs_job_ctrl u_job_ctrl (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .enable_i           (cfg.enable),
    .sq_base_i          (cfg.sq_base),
    .sq_tail_i          (sq_tail),
    .cq_head_i          (cq_head),
    .abort_write_i      (abort_write),
    .abort_index_i      (abort_index),
    .mem_timeout_i      (mem_timeout_i),
    .fetch_start_o      (fetch_start),
    .fetch_second_o     (fetch_second),
    .fetch_extension_o  (fetch_extension),
    .fetch_base_o       (fetch_base),
    .fetch_index_o      (fetch_index),
    .fetch_data_done_i  (fetch_data_done),
    .fetch_done_i       (fetch_done),
    .fetch_code_i       (fetch_code),
    .fetch_job_i        (fetch_job),
    .fetch_job_id_i     (fetch_job_id),
    .fetch_block_count_i(fetch_block_count),
    .fetch_join_i       (fetch_join),
    .fetch_pattern_i    (fetch_pattern),
    .fetch_second_addr_i(fetch_second_addr),
    .fetch_join_base_i  (fetch_join_base),
    .fetch_join_size_i  (fetch_join_size),
    .fetch_asof_limit_i (fetch_asof_limit),
    .job_start_o        (job_start_o),
    .job_o              (job_o),
    .job_active_o       (job_active_o),
    .host_abort_o       (host_abort_o),
    .query_done_i       (query_done_i),
    .query_code_i       (query_code_i),
    .finish_o           (finish_o),
    .finish_done_i      (finish_done_i),
    .write_idle_i       (write_idle_i),
    .stats_i            (stats_i),
    .windows_written_i  (windows_written_i),
    .join_overflow_i    (join_overflow_i),
    .cq_start_o         (cq_start),
    .cq_tail_o          (cq_tail),
    .cq_job_id_o        (cq_job_id),
    .cq_code_o          (cq_code),
    .cq_sq_index_o      (cq_sq_index),
    .cq_block_count_o   (cq_block_count),
    .cq_stats_o         (cq_stats),
    .cq_join_o          (cq_join),
    .cq_windows_o       (cq_windows),
    .cq_second_flagged_o(cq_second_flagged),
    .cq_done_i          (cq_done),
    .cq_error_i         (cq_error),
    .busy_o             (busy),
    .sq_head_o          (sq_head),
    .jobs_done_o        (jobs_done),
    .mem_timeout_o      (mem_timeout),
    .cq_write_error_o   (cq_write_error),
    .completion_o       (completion),
    .fatal_o            (fatal)
  );

  // descriptor fetch and validation
  mcs_sq_fetch u_sq_fetch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (fetch_start),
    .second_i       (fetch_second),
    .extension_i    (fetch_extension),
    .base_i         (fetch_base),
    .index_i        (fetch_index),
    .result_size_i  (cfg.result_size),
    .rd_cmd_valid_o (rd_cmd_valid_o),
    .rd_cmd_o       (rd_cmd_o),
    .rd_second_o    (rd_second_o),
    .rd_cmd_ready_i (rd_cmd_ready_i),
    .rd_data_valid_i(rd_data_valid_i),
    .rd_data_i      (rd_data_i),
    .data_done_o    (fetch_data_done),
    .done_o         (fetch_done),
    .code_o         (fetch_code),
    .job_o          (fetch_job),
    .job_id_o       (fetch_job_id),
    .block_count_o  (fetch_block_count),
    .join_o         (fetch_join),
    .pattern_o      (fetch_pattern),
    .second_addr_o  (fetch_second_addr),
    .join_base_o    (fetch_join_base),
    .join_size_o    (fetch_join_size),
    .asof_limit_o   (fetch_asof_limit)
  );

  // completion entry
  mcs_cq_write u_cq_write (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start_i         (cq_start),
    .cq_base_i       (cfg.cq_base),
    .cq_tail_i       (cq_tail),
    .job_id_i        (cq_job_id),
    .code_i          (cq_code),
    .sq_index_i      (cq_sq_index),
    .block_count_i   (cq_block_count),
    .stats_i         (cq_stats),
    .join_i          (cq_join),
    .windows_i       (cq_windows),
    .second_flagged_i(cq_second_flagged),
    .cq_valid_o      (cq_valid_o),
    .cq_cmd_o        (cq_cmd_o),
    .cq_ready_i      (cq_ready_i),
    .cq_ack_valid_i  (cq_ack_valid_i),
    .cq_ack_error_i  (cq_ack_error_i),
    .done_o          (cq_done),
    .error_o         (cq_error)
  );

  // interrupt
  mcs_irq u_irq (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .coalesce_count_i  (cfg.coalesce_count),
    .coalesce_timeout_i(cfg.coalesce_timeout),
    .irq_enable_i      (irq_enable),
    .irq_clear_i       (irq_clear),
    .completion_i      (completion),
    .fatal_i           (fatal),
    .qlog_drop_i       (qlog_drop_event_i),
    .irq_status_o      (irq_status),
    .irq_o             (irq_o)
  );

  // job interface checks
  job_start_is_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start_o |=> !job_start_o);

  abort_only_while_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_abort_o |-> job_active_o);

  completion_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_valid_o && !cq_ready_i |=> cq_valid_o);

`ifndef SYNTHESIS
  initial
    assert (Cfg.ring_entries == RingEntries)
    else $fatal(1, "ring pointers are sized for %0d entries", RingEntries);
`endif

endmodule
