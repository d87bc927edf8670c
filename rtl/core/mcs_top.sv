module mcs_top
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg,
  parameter type axil_req_t = mcs_pkg::axil_req_t,
  parameter type axil_rsp_t = mcs_pkg::axil_rsp_t,
  parameter type axi_req_t = mcs_pkg::axi_req_t,
  parameter type axi_rsp_t = mcs_pkg::axi_rsp_t
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  input  axil_req_t s_axil_req_i,
  output axil_rsp_t s_axil_rsp_o,
  output axi_req_t  m_axi_req_o,
  input  axi_rsp_t  m_axi_rsp_i,
  output logic      irq_o
);

  localparam int unsigned Lanes = Cfg.lanes;

  logic rst_n;

  // job context
  reg_cfg_t reg_cfg;
  job_t job;
  logic job_start;
  logic job_active;
  logic query_done;
  job_code_e query_code;
  logic finish;
  logic merge_finish_done;
  logic pattern_finish_done;
  logic agg_finish_done;
  logic err_finish_done;
  logic host_abort;
  logic abort;
  job_stats_t stats;
  logic [BlockCountWidth-1:0] err_blocks_ok;
  logic [BlockCountWidth-1:0] err_blocks_pruned;
  logic [BlockCountWidth-1:0] err_blocks_flagged;
  logic [BlockCountWidth-1:0] err_blocks_aborted;
  logic [31:0] err_qlog_written;
  logic [BigRingPtrWidth-1:0] qlog_tail;
  logic [31:0] qlog_drops;
  logic qlog_drop_event;

  // read clients
  logic [ReadClients-1:0] rd_cmd_valid;
  rd_cmd_t [ReadClients-1:0] rd_cmd;
  logic [ReadClients-1:0] rd_cmd_ready;
  logic [ReadClients-1:0] rd_data_valid;
  rd_data_t [ReadClients-1:0] rd_data;
  logic rd_cmd_second;
  logic rd_idle;
  logic mem_timeout;
  logic [63:0] payload_bytes;
  logic [63:0] header_bytes;

  // payload path
  logic [Lanes-1:0] pay_valid;
  payload_cmd_t [Lanes-1:0] pay_cmd;
  logic [Lanes-1:0] pay_ready;
  logic [Lanes-1:0] line_free;
  logic drain_valid;
  drain_beat_t drain_beat;
  logic [Lanes-1:0] rd_mem_wait;
  logic [Lanes-1:0] integ_block_valid;
  logic [Lanes-1:0] integ_block_ready;
  logic [Lanes-1:0] lane_beat_valid;
  lane_beat_t [Lanes-1:0] lane_beat;
  logic [Lanes-1:0] verdict_valid;
  logic [Lanes-1:0] verdict_ok;

  // scanner and dispatch
  logic cand_valid;
  block_t cand;
  logic cand_ready;
  logic walk_valid;
  block_t walk_block;
  logic walk_ready;
  logic walk_window_error;
  logic walk_stopped;
  logic walk_idle;
  logic [Lanes-1:0] win_valid;
  window_cmd_t [Lanes-1:0] win_cmd;
  logic [Lanes-1:0] win_ready;
  logic [Lanes-1:0] win_line_free;
  logic [Lanes-1:0] win_mem_wait;
  logic [Lanes-1:0] win_starved;
  logic [Lanes-1:0][PayloadPosWidth-1:0] win_wait_pos;
  logic [Lanes-1:0] win_wait;
  logic scan_done;
  logic scan_status_valid;
  status_event_t scan_status;
  logic scan_status_ready;
  logic [Lanes-1:0] lane_block_valid;
  block_t [Lanes-1:0] lane_block;
  logic [Lanes-1:0] lane_block_ready;
  logic order_valid;
  order_t order;
  logic order_ready;
  logic credit_valid;
  logic [LaneIdWidth-1:0] credit_lane;
  logic dispatch_idle;

  // lane slices
  logic [Lanes-1:0] lane_busy;
  logic [Lanes-1:0] lane_block_start;
  logic [Lanes-1:0][PayloadPosWidth-1:0] lane_block_number;
  logic [Lanes-1:0] lane_starved;
  logic [Lanes-1:0] lane_timeout;
  logic [Lanes-1:0][PayloadPosWidth-1:0] lane_timeout_number;
  logic [Lanes-1:0] lane_skip_valid;
  payload_skip_t [Lanes-1:0] lane_skip;
  logic [Lanes-1:0] win_skip_valid;
  payload_skip_t [Lanes-1:0] win_skip;
  logic [Lanes-1:0] queue_record_valid;
  record_t [Lanes-1:0] queue_record;
  logic [Lanes-1:0] queue_record_pop;
  logic [Lanes-1:0] queue_summary_valid;
  summary_t [Lanes-1:0] queue_summary;
  logic [Lanes-1:0] queue_summary_pop;
  logic [Lanes-1:0][7:0] queue_level;

  // shared divider
  logic [Lanes-1:0] div_req_valid;
  logic [Lanes-1:0][TimeWidth-1:0] div_dividend;
  logic [Lanes-1:0][TimeWidth-1:0] div_divisor;
  logic [Lanes-1:0] div_req_ready;
  logic [Lanes-1:0] div_rsp_valid;
  logic [TimeWidth-1:0] div_quotient;
  logic [TimeWidth-1:0] div_remainder;

  // commit path
  logic commit_valid;
  commit_t commit;
  logic commit_ready;
  logic merge_ready;
  logic agg_ready;
  logic reorder_status_valid;
  status_event_t reorder_status;
  logic reorder_status_ready;
  logic policy_abort;
  logic reorder_idle;

  // result path
  logic item_valid;
  pattern_item_t item;
  logic item_ready;
  logic result_valid;
  result_record_t result;
  logic result_commit;
  logic result_rewind;
  logic result_ready;
  logic merge_valid;
  result_record_t merge_result;
  logic merge_commit;
  logic merge_rewind;

  // writes
  logic window_valid;
  logic window_ready;
  logic [JoinWindowIndexWidth-1:0] windows_written;
  logic join_overflow;
  logic window_commit_done;
  logic window_commit_overflow;
  logic window_room;
  logic window_idle;
  logic write_idle;
  logic [WriteClients-1:1] wr_valid;
  wr_cmd_t [WriteClients-1:1] wr_cmd;
  logic [WriteClients-1:1] wr_ready;
  logic [WriteClients-1:0] wr_ack_valid;
  logic [WriteClients-1:0] wr_ack_error;
  logic [BigRingPtrWidth-1:0] result_tail;
  logic [31:0] records_written;
  logic [31:0] records_dropped;
  logic write_error;
  logic wr_idle;

  // axi channels
  axi_ax_t axi_ar;
  logic axi_ar_valid;
  logic axi_r_ready;
  axi_ax_t axi_aw;
  logic axi_aw_valid;
  axi_w_t axi_w;
  logic axi_w_valid;
  logic axi_b_ready;

  always_comb begin
    m_axi_req_o = '0;
    m_axi_req_o.ar = axi_ar;
    m_axi_req_o.ar_valid = axi_ar_valid;
    m_axi_req_o.r_ready = axi_r_ready;
    m_axi_req_o.aw = axi_aw;
    m_axi_req_o.aw_valid = axi_aw_valid;
    m_axi_req_o.w = axi_w;
    m_axi_req_o.w_valid = axi_w_valid;
    m_axi_req_o.b_ready = axi_b_ready;
  end

  assign stats = '{
      blocks_ok: err_blocks_ok,
      blocks_pruned: err_blocks_pruned,
      blocks_flagged: err_blocks_flagged,
      blocks_aborted: err_blocks_aborted,
      records_written: records_written,
      records_dropped: records_dropped,
      qlog_written: err_qlog_written,
      payload_bytes: payload_bytes,
      header_bytes: header_bytes
    };

  // reset
  mcs_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // job front end
  mcs_front_end #(
    .Cfg       (Cfg),
    .axil_req_t(axil_req_t),
    .axil_rsp_t(axil_rsp_t)
  ) u_front_end (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .s_axil_req_i     (s_axil_req_i),
    .s_axil_rsp_o     (s_axil_rsp_o),
    .irq_o            (irq_o),
    .cfg_o            (reg_cfg),
    .rd_cmd_valid_o   (rd_cmd_valid[ReadClientDescriptor]),
    .rd_cmd_o         (rd_cmd[ReadClientDescriptor]),
    .rd_second_o      (rd_cmd_second),
    .rd_cmd_ready_i   (rd_cmd_ready[ReadClientDescriptor]),
    .rd_data_valid_i  (rd_data_valid[ReadClientDescriptor]),
    .rd_data_i        (rd_data[ReadClientDescriptor]),
    .job_start_o      (job_start),
    .job_o            (job),
    .job_active_o     (job_active),
    .host_abort_o     (host_abort),
    .query_done_i     (query_done),
    .query_code_i     (query_code),
    .finish_o         (finish),
    .finish_done_i    (pattern_finish_done & agg_finish_done & err_finish_done),
    .write_idle_i     (write_idle),
    .stats_i          (stats),
    .windows_written_i(windows_written),
    .join_overflow_i  (join_overflow),
    .cq_valid_o       (wr_valid[WriteClientCompletion]),
    .cq_cmd_o         (wr_cmd[WriteClientCompletion]),
    .cq_ready_i       (wr_ready[WriteClientCompletion]),
    .cq_ack_valid_i   (wr_ack_valid[WriteClientCompletion]),
    .cq_ack_error_i   (wr_ack_error[WriteClientCompletion]),
    .result_tail_i    (result_tail),
    .qlog_tail_i      (qlog_tail),
    .qlog_drops_i     (qlog_drops),
    .qlog_drop_event_i(qlog_drop_event),
    .mem_timeout_i    (mem_timeout)
  );

  // read dma
  mcs_rd_dma #(
    .Cfg(Cfg)
  ) u_rd_dma (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (reg_cfg),
    .job_i           (job),
    .job_start_i     (job_start),
    .abort_i         (abort),
    .ar_o            (axi_ar),
    .ar_valid_o      (axi_ar_valid),
    .ar_ready_i      (m_axi_rsp_i.ar_ready),
    .r_i             (m_axi_rsp_i.r),
    .r_valid_i       (m_axi_rsp_i.r_valid),
    .r_ready_o       (axi_r_ready),
    .cmd_valid_i     (rd_cmd_valid),
    .cmd_i           (rd_cmd),
    .cmd_second_i    (rd_cmd_second),
    .cmd_ready_o     (rd_cmd_ready),
    .data_valid_o    (rd_data_valid),
    .data_o          (rd_data),
    .pay_valid_i     (pay_valid),
    .pay_i           (pay_cmd),
    .pay_ready_o     (pay_ready),
    .win_valid_i     (win_valid),
    .win_i           (win_cmd),
    .win_ready_o     (win_ready),
    .win_line_free_i (win_line_free),
    .win_skip_valid_i(win_skip_valid),
    .win_skip_i      (win_skip),
    .win_mem_wait_o  (win_mem_wait),
    .line_free_i     (line_free),
    .skip_valid_i    (lane_skip_valid),
    .skip_i          (lane_skip),
    .mem_wait_o      (rd_mem_wait),
    .drain_valid_o   (drain_valid),
    .drain_o         (drain_beat),
    .idle_o          (rd_idle),
    .mem_timeout_o   (mem_timeout),
    .payload_bytes_o (payload_bytes),
    .header_bytes_o  (header_bytes)
  );

  // directory scanner
  mcs_dir_scan #(
    .Cfg(Cfg)
  ) u_dir_scan (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .job_i            (job),
    .job_start_i      (job_start),
    .abort_i          (abort),
    .dir_cmd_valid_o  (rd_cmd_valid[ReadClientDirectory]),
    .dir_cmd_o        (rd_cmd[ReadClientDirectory]),
    .dir_cmd_ready_i  (rd_cmd_ready[ReadClientDirectory]),
    .dir_data_valid_i (rd_data_valid[ReadClientDirectory]),
    .dir_data_i       (rd_data[ReadClientDirectory]),
    .cand_cmd_valid_o (rd_cmd_valid[ReadClientCandidate]),
    .cand_cmd_o       (rd_cmd[ReadClientCandidate]),
    .cand_cmd_ready_i (rd_cmd_ready[ReadClientCandidate]),
    .cand_data_valid_i(rd_data_valid[ReadClientCandidate]),
    .cand_data_i      (rd_data[ReadClientCandidate]),
    .cand_valid_o     (cand_valid),
    .cand_o           (cand),
    .cand_ready_i     (cand_ready),
    .status_valid_o   (scan_status_valid),
    .status_o         (scan_status),
    .status_ready_i   (scan_status_ready),
    .done_o           (scan_done)
  );

  // window walk
  mcs_join_walk #(
    .Cfg(Cfg)
  ) u_join_walk (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .job_i            (job),
    .job_start_i      (job_start),
    .abort_i          (abort),
    .cand_valid_i     (cand_valid),
    .cand_i           (cand),
    .cand_ready_o     (cand_ready),
    .cand_valid_o     (walk_valid),
    .cand_o           (walk_block),
    .cand_ready_i     (walk_ready),
    .list_cmd_valid_o (rd_cmd_valid[ReadClientWindowList]),
    .list_cmd_o       (rd_cmd[ReadClientWindowList]),
    .list_cmd_ready_i (rd_cmd_ready[ReadClientWindowList]),
    .list_data_valid_i(rd_data_valid[ReadClientWindowList]),
    .list_data_i      (rd_data[ReadClientWindowList]),
    .window_error_o   (walk_window_error),
    .stopped_o        (walk_stopped),
    .idle_o           (walk_idle)
  );

  // dispatcher
  mcs_dispatch #(
    .Cfg(Cfg)
  ) u_dispatch (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .job_i         (job),
    .job_start_i   (job_start),
    .abort_i       (abort),
    .cand_valid_i  (walk_valid),
    .cand_i        (walk_block),
    .cand_ready_o  (walk_ready),
    .lane_valid_o  (lane_block_valid),
    .lane_block_o  (lane_block),
    .lane_ready_i  (lane_block_ready),
    .integ_valid_o (integ_block_valid),
    .integ_ready_i (integ_block_ready),
    .pay_valid_o   (pay_valid),
    .pay_o         (pay_cmd),
    .pay_ready_i   (pay_ready),
    .win_valid_o   (win_valid),
    .win_o         (win_cmd),
    .win_ready_i   (win_ready),
    .order_valid_o (order_valid),
    .order_o       (order),
    .order_ready_i (order_ready),
    .credit_valid_i(credit_valid),
    .credit_lane_i (credit_lane),
    .queue_level_i (queue_level),
    .idle_o        (dispatch_idle)
  );

  // integrity checker
  mcs_integrity #(
    .Cfg(Cfg)
  ) u_integrity (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .job_start_i    (job_start),
    .abort_i        (abort),
    .drain_valid_i  (drain_valid),
    .drain_i        (drain_beat),
    .block_valid_i  (integ_block_valid),
    .block_i        (lane_block),
    .block_ready_o  (integ_block_ready),
    .beat_valid_o   (lane_beat_valid),
    .beat_o         (lane_beat),
    .verdict_valid_o(verdict_valid),
    .verdict_ok_o   (verdict_ok)
  );

  // lane slices
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    mcs_lane_slice #(
      .Cfg(Cfg)
    ) u_slice (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .job_i           (job),
      .job_start_i     (job_start),
      .abort_i         (abort),
      .timeout_i       (lane_timeout[lane]),
      .timeout_number_i(lane_timeout_number[lane]),
      .block_valid_i   (lane_block_valid[lane]),
      .block_i         (lane_block[lane]),
      .block_ready_o   (lane_block_ready[lane]),
      .beat_valid_i    (lane_beat_valid[lane]),
      .beat_i          (lane_beat[lane]),
      .line_free_o     (line_free[lane]),
      .win_beat_valid_i(drain_valid && drain_beat.window && (drain_beat.lane == LaneIdWidth'(lane))),
      .win_beat_i      (drain_beat),
      .win_line_free_o (win_line_free[lane]),
      .win_starved_o   (win_starved[lane]),
      .win_wait_pos_o  (win_wait_pos[lane]),
      .win_skip_valid_o(win_skip_valid[lane]),
      .win_skip_o      (win_skip[lane]),
      .verdict_valid_i (verdict_valid[lane]),
      .verdict_ok_i    (verdict_ok[lane]),
      .busy_o          (lane_busy[lane]),
      .block_start_o   (lane_block_start[lane]),
      .block_number_o  (lane_block_number[lane]),
      .starved_o       (lane_starved[lane]),
      .skip_valid_o    (lane_skip_valid[lane]),
      .skip_o          (lane_skip[lane]),
      .div_req_valid_o (div_req_valid[lane]),
      .div_dividend_o  (div_dividend[lane]),
      .div_divisor_o   (div_divisor[lane]),
      .div_req_ready_i (div_req_ready[lane]),
      .div_rsp_valid_i (div_rsp_valid[lane]),
      .div_quotient_i  (div_quotient),
      .div_remainder_i (div_remainder),
      .head_rec_valid_o(queue_record_valid[lane]),
      .head_rec_o      (queue_record[lane]),
      .head_rec_pop_i  (queue_record_pop[lane]),
      .head_sum_valid_o(queue_summary_valid[lane]),
      .head_sum_o      (queue_summary[lane]),
      .head_sum_pop_i  (queue_summary_pop[lane]),
      .level_o         (queue_level[lane])
    );
  end

  // shared divider
  logic divider_req_valid;
  logic [TimeWidth-1:0] divider_dividend;
  logic [TimeWidth-1:0] divider_divisor;
  logic divider_req_ready;
  logic divider_rsp_valid;
  logic [TimeWidth-1:0] divider_quotient;
  logic [TimeWidth-1:0] divider_remainder;

  mcs_div_port #(
    .Requesters(Lanes)
  ) u_div_port (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .req_valid_i    (div_req_valid),
    .dividend_i     (div_dividend),
    .divisor_i      (div_divisor),
    .req_ready_o    (div_req_ready),
    .rsp_valid_o    (div_rsp_valid),
    .quotient_o     (div_quotient),
    .remainder_o    (div_remainder),
    .div_req_valid_o(divider_req_valid),
    .div_dividend_o (divider_dividend),
    .div_divisor_o  (divider_divisor),
    .div_req_ready_i(divider_req_ready),
    .div_rsp_valid_i(divider_rsp_valid),
    .div_quotient_i (divider_quotient),
    .div_remainder_i(divider_remainder)
  );

  mcs_div64 #(
    .Requesters(1)
  ) u_div64 (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .req_valid_i(divider_req_valid),
    .dividend_i (divider_dividend),
    .divisor_i  (divider_divisor),
    .req_ready_o(divider_req_ready),
    .rsp_valid_o(divider_rsp_valid),
    .quotient_o (divider_quotient),
    .remainder_o(divider_remainder)
  );

  // reorder and merge
  mcs_reorder #(
    .Cfg(Cfg)
  ) u_reorder (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .job_i               (job),
    .job_start_i         (job_start),
    .abort_i             (abort),
    .order_valid_i       (order_valid),
    .order_i             (order),
    .order_ready_o       (order_ready),
    .rec_valid_i         (queue_record_valid),
    .rec_i               (queue_record),
    .rec_pop_o           (queue_record_pop),
    .sum_valid_i         (queue_summary_valid),
    .sum_i               (queue_summary),
    .sum_pop_o           (queue_summary_pop),
    .commit_valid_o      (commit_valid),
    .commit_o            (commit),
    .commit_ready_i      (commit_ready),
    .status_valid_o      (reorder_status_valid),
    .status_o            (reorder_status),
    .status_ready_i      (reorder_status_ready),
    .credit_valid_o      (credit_valid),
    .credit_lane_o       (credit_lane),
    .policy_abort_o      (policy_abort),
    .window_commit_done_i(window_commit_done),
    .window_overflow_i   (window_commit_overflow),
    .window_room_i       (window_room),
    .idle_o              (reorder_idle)
  );

  assign commit_ready = merge_ready & agg_ready;

  mcs_merge #(
    .Cfg(Cfg)
  ) u_merge (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .job_i         (job),
    .job_start_i   (job_start),
    .finish_i      (finish),
    .finish_done_o (merge_finish_done),
    .commit_valid_i(commit_valid & agg_ready),
    .commit_i      (commit),
    .commit_ready_o(merge_ready),
    .res_valid_o   (merge_valid),
    .res_o         (merge_result),
    .res_ready_i   (window_ready),
    .res_commit_o  (merge_commit),
    .res_rewind_o  (merge_rewind),
    .item_valid_o  (item_valid),
    .item_o        (item),
    .item_ready_i  (item_ready)
  );

  // episodes, and one register stage for every other job
  mcs_pattern #(
    .Cfg(Cfg)
  ) u_pattern (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .job_i        (job),
    .job_start_i  (job_start),
    .item_valid_i (item_valid),
    .item_i       (item),
    .item_ready_o (item_ready),
    .res_valid_o  (result_valid),
    .res_o        (result),
    .res_ready_i  (result_ready),
    .res_commit_o (result_commit),
    .res_rewind_o (result_rewind),
    .finish_done_i(merge_finish_done),
    .finish_done_o(pattern_finish_done)
  );

  // aggregator
  mcs_agg #(
    .Cfg(Cfg)
  ) u_agg (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .job_i         (job),
    .job_start_i   (job_start),
    .finish_i      (finish),
    .finish_done_o (agg_finish_done),
    .commit_valid_i(commit_valid & merge_ready),
    .commit_i      (commit),
    .commit_ready_o(agg_ready),
    .wr_valid_o    (wr_valid[WriteClientAggregate]),
    .wr_cmd_o      (wr_cmd[WriteClientAggregate]),
    .wr_ready_i    (wr_ready[WriteClientAggregate])
  );

  // a lane's window wait is counted apart, for the block it names
  assign win_wait = win_starved & win_mem_wait;

  // error manager
  mcs_err_mgr #(
    .Cfg(Cfg)
  ) u_err_mgr (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .cfg_i                (reg_cfg),
    .job_i                (job),
    .job_start_i          (job_start),
    .job_active_i         (job_active),
    .finish_i             (finish),
    .finish_done_o        (err_finish_done),
    .scan_status_valid_i  (scan_status_valid),
    .scan_status_i        (scan_status),
    .scan_status_ready_o  (scan_status_ready),
    .commit_status_valid_i(reorder_status_valid),
    .commit_status_i      (reorder_status),
    .commit_status_ready_o(reorder_status_ready),
    .host_abort_i         (host_abort),
    .policy_abort_i       (policy_abort),
    .write_error_i        (write_error),
    .mem_timeout_i        (mem_timeout),
    .abort_o              (abort),
    .scan_done_i          (scan_done),
    .dispatch_idle_i      (dispatch_idle),
    .reorder_idle_i       (reorder_idle),
    .read_idle_i          (rd_idle),
    .join_overflow_i      (join_overflow),
    .window_error_i       (walk_window_error),
    .walk_idle_i          (walk_idle),
    .walk_stopped_i       (walk_stopped),
    .lane_busy_i          (lane_busy),
    .lane_starved_i       (lane_starved),
    .lane_mem_wait_i      (rd_mem_wait),
    .lane_window_wait_i   (win_wait),
    .lane_window_number_i (win_wait_pos),
    .lane_block_start_i   (lane_block_start),
    .lane_block_number_i  (lane_block_number),
    .lane_timeout_o       (lane_timeout),
    .lane_timeout_number_o(lane_timeout_number),
    .query_done_o         (query_done),
    .query_code_o         (query_code),
    .status_valid_o       (wr_valid[WriteClientStatus]),
    .status_cmd_o         (wr_cmd[WriteClientStatus]),
    .status_ready_i       (wr_ready[WriteClientStatus]),
    .qlog_valid_o         (wr_valid[WriteClientQlog]),
    .qlog_cmd_o           (wr_cmd[WriteClientQlog]),
    .qlog_ready_i         (wr_ready[WriteClientQlog]),
    .qlog_ack_valid_i     (wr_ack_valid[WriteClientQlog]),
    .qlog_tail_o          (qlog_tail),
    .qlog_drops_o         (qlog_drops),
    .qlog_drop_event_o    (qlog_drop_event),
    .blocks_ok_o          (err_blocks_ok),
    .blocks_pruned_o      (err_blocks_pruned),
    .blocks_flagged_o     (err_blocks_flagged),
    .blocks_aborted_o     (err_blocks_aborted),
    .qlog_written_o       (err_qlog_written)
  );

  // the merge writes windows instead of result records in the b phase of a join
  assign window_valid = merge_valid && job.join_phase_b;

  mcs_window_writer #(
    .Cfg(Cfg)
  ) u_window_writer (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .job_i            (job),
    .job_start_i      (job_start),
    .res_valid_i      (window_valid),
    .res_i            (merge_result),
    .res_ready_o      (window_ready),
    .res_commit_i     (merge_commit && job.join_phase_b),
    .res_rewind_i     (merge_rewind && job.join_phase_b),
    .wr_valid_o       (wr_valid[WriteClientWindow]),
    .wr_cmd_o         (wr_cmd[WriteClientWindow]),
    .wr_ready_i       (wr_ready[WriteClientWindow]),
    .ack_valid_i      (wr_ack_valid[WriteClientWindow]),
    .windows_written_o(windows_written),
    .join_overflow_o  (join_overflow),
    .commit_done_o    (window_commit_done),
    .commit_overflow_o(window_commit_overflow),
    .room_o           (window_room),
    .idle_o           (window_idle)
  );

  assign write_idle = wr_idle && window_idle;

  // result write dma
  mcs_wr_dma #(
    .Cfg(Cfg)
  ) u_wr_dma (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .cfg_i            (reg_cfg),
    .job_i            (job),
    .job_start_i      (job_start),
    .abort_i          (abort),
    .aw_o             (axi_aw),
    .aw_valid_o       (axi_aw_valid),
    .aw_ready_i       (m_axi_rsp_i.aw_ready),
    .w_o              (axi_w),
    .w_valid_o        (axi_w_valid),
    .w_ready_i        (m_axi_rsp_i.w_ready),
    .b_i              (m_axi_rsp_i.b),
    .b_valid_i        (m_axi_rsp_i.b_valid),
    .b_ready_o        (axi_b_ready),
    .res_valid_i      (result_valid),
    .res_i            (result),
    .res_ready_o      (result_ready),
    .res_commit_i     (result_commit),
    .res_rewind_i     (result_rewind),
    .wr_valid_i       (wr_valid),
    .wr_cmd_i         (wr_cmd),
    .wr_ready_o       (wr_ready),
    .ack_valid_o      (wr_ack_valid),
    .ack_error_o      (wr_ack_error),
    .result_tail_o    (result_tail),
    .records_written_o(records_written),
    .records_dropped_o(records_dropped),
    .write_error_o    (write_error),
    .idle_o           (wr_idle)
  );

  // bus handshakes
  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_ar_valid && !m_axi_rsp_i.ar_ready |=> axi_ar_valid && $stable(
    axi_ar
  ));

  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_aw_valid && !m_axi_rsp_i.aw_ready |=> axi_aw_valid && $stable(
    axi_aw
  ));

  w_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_w_valid && !m_axi_rsp_i.w_ready |=> axi_w_valid && $stable(
    axi_w
  ));

  windows_only_in_phase_b :
  assert property (@(posedge clk_i) disable iff (!rst_n) merge_valid |-> job.join_phase_b);

  items_only_outside_phase_b :
  assert property (@(posedge clk_i) disable iff (!rst_n) item_valid |-> !job.join_phase_b);

  read_within_1k :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_ar_valid |-> (11'(axi_ar.addr[9:0]) + ((11'(axi_ar.len) + 11'd1) << 5)) <= 11'd1024);

  lanes_supported :
  assert property (@(posedge clk_i) Lanes >= 1 && Lanes <= MaxLanes);

endmodule
