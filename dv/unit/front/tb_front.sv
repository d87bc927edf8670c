module tb_front
  import mcs_pkg::*;
#(
  parameter int unsigned Lanes = 2
) (
  input  logic                                            clk_i,
  input  logic                                            rst_ni,
  // register bus
  input  logic                                            aw_valid_i,
  input  logic [        LiteAddrWidth-1:0]                aw_addr_i,
  output logic                                            aw_ready_o,
  input  logic                                            w_valid_i,
  input  logic [        LiteDataWidth-1:0]                w_data_i,
  output logic                                            w_ready_o,
  output logic                                            b_valid_o,
  output logic [                      1:0]                b_resp_o,
  input  logic                                            b_ready_i,
  input  logic                                            ar_valid_i,
  input  logic [        LiteAddrWidth-1:0]                ar_addr_i,
  output logic                                            ar_ready_o,
  output logic                                            r_valid_o,
  output logic [        LiteDataWidth-1:0]                r_data_o,
  output logic [                      1:0]                r_resp_o,
  input  logic                                            r_ready_i,
  output logic                                            irq_o,
  // descriptor reads
  output logic                                            rd_cmd_valid_o,
  output logic [            AddrWidth-1:0]                rd_cmd_addr_o,
  output logic [      BurstBeatsWidth-1:0]                rd_cmd_beats_o,
  output logic                                            rd_second_o,
  input  logic                                            rd_cmd_ready_i,
  input  logic                                            rd_data_valid_i,
  input  logic [            DataWidth-1:0]                rd_data_i,
  input  logic                                            rd_data_error_i,
  input  logic                                            rd_data_last_i,
  // job interface
  output logic                                            job_start_o,
  output logic                                            job_active_o,
  output logic                                            host_abort_o,
  output logic                                            finish_o,
  output logic                                            abort_o,
  output logic                                            query_done_o,
  output logic [                      7:0]                query_code_o,
  output logic [                     15:0]                job_id_o,
  output logic [       RingIndexWidth-1:0]                job_sq_index_o,
  output logic [                      2:0]                job_flags_o,
  output logic [                     31:0]                job_tag_o,
  output logic [            AddrWidth-1:0]                job_window_base_o,
  output logic [            AddrWidth-1:0]                job_window_size_o,
  output logic [            AddrWidth-1:0]                job_directory_o,
  output logic [      BlockCountWidth-1:0]                job_block_count_o,
  output logic [     BucketCountWidth-1:0]                job_bucket_count_o,
  output logic [            TimeWidth-1:0]                job_bucket_origin_o,
  output logic [            TimeWidth-1:0]                job_bucket_width_o,
  output logic [            AddrWidth-1:0]                job_status_addr_o,
  output logic [            AddrWidth-1:0]                job_aggregate_addr_o,
  output logic [                      3:0]                job_term_count_o,
  output logic [                      3:0]                job_product_count_o,
  output logic [             MaxTerms-1:0][          1:0] job_term_kind_o,
  output logic [             MaxTerms-1:0][TimeWidth-1:0] job_term_low_o,
  output logic [             MaxTerms-1:0][TimeWidth-1:0] job_term_high_o,
  output logic [          MaxProducts-1:0][ MaxTerms-1:0] job_use_mask_o,
  output logic [          MaxProducts-1:0][ MaxTerms-1:0] job_negate_mask_o,
  output logic                                            job_join_o,
  output logic                                            job_phase_b_o,
  output logic                                            job_abort_at_start_o,
  output logic [            AddrWidth-1:0]                job_join_base_o,
  output logic [            AddrWidth-1:0]                job_join_size_o,
  output logic [            TimeWidth-1:0]                job_asof_limit_o,
  output logic [ JoinWindowIndexWidth-1:0]                job_window_total_o,
  output logic                                            job_pattern_o,
  output logic [            AddrWidth-1:0]                job_pattern_addr_o,
  output logic [            TimeWidth-1:0]                job_hold_min_o,
  output logic [            TimeWidth-1:0]                job_recovery_wait_o,
  output logic [          MaxProducts-1:0]                job_recovery_mask_o,
  output logic [            AddrWidth-1:0]                cfg_qlog_base_o,
  output logic [                     31:0]                cfg_watchdog_o,
  // other units
  input  logic                                            scan_done_i,
  input  logic                                            dispatch_idle_i,
  input  logic                                            reorder_idle_i,
  input  logic                                            read_idle_i,
  input  logic                                            walk_idle_i,
  input  logic                                            walk_stopped_i,
  input  logic                                            window_error_i,
  input  logic                                            join_overflow_i,
  input  logic [ JoinWindowIndexWidth-1:0]                windows_written_i,
  input  logic                                            write_idle_i,
  input  logic                                            units_finish_done_i,
  input  logic                                            policy_abort_i,
  input  logic                                            write_error_i,
  input  logic                                            mem_timeout_i,
  input  logic [                     31:0]                records_written_i,
  input  logic [                     31:0]                records_dropped_i,
  input  logic [                     63:0]                payload_bytes_i,
  input  logic [                     63:0]                header_bytes_i,
  input  logic [      BigRingPtrWidth-1:0]                result_tail_i,
  // status events
  input  logic                                            scan_valid_i,
  input  logic [      BlockIndexWidth-1:0]                scan_index_i,
  input  logic [                      7:0]                scan_status_i,
  input  logic [   PayloadLengthWidth-1:0]                scan_offset_i,
  output logic                                            scan_ready_o,
  input  logic                                            commit_valid_i,
  input  logic [      BlockIndexWidth-1:0]                commit_index_i,
  input  logic [                      7:0]                commit_status_i,
  input  logic [   PayloadLengthWidth-1:0]                commit_offset_i,
  output logic                                            commit_ready_o,
  // writes
  output logic                                            status_valid_o,
  output logic [            AddrWidth-1:0]                status_addr_o,
  output logic [            DataWidth-1:0]                status_data_o,
  output logic [            BeatBytes-1:0]                status_strb_o,
  input  logic                                            status_ready_i,
  output logic                                            qlog_valid_o,
  output logic [            AddrWidth-1:0]                qlog_addr_o,
  output logic [            DataWidth-1:0]                qlog_data_o,
  output logic [            BeatBytes-1:0]                qlog_strb_o,
  input  logic                                            qlog_ready_i,
  input  logic                                            qlog_ack_valid_i,
  output logic                                            qlog_drop_event_o,
  output logic                                            cq_valid_o,
  output logic [            AddrWidth-1:0]                cq_addr_o,
  output logic [            DataWidth-1:0]                cq_data_o,
  output logic [            BeatBytes-1:0]                cq_strb_o,
  input  logic                                            cq_ready_i,
  input  logic                                            cq_ack_valid_i,
  input  logic                                            cq_ack_error_i,
  // lanes
  input  logic [                Lanes-1:0]                lane_busy_i,
  input  logic [                Lanes-1:0]                lane_starved_i,
  input  logic [                Lanes-1:0]                lane_mem_wait_i,
  input  logic [                Lanes-1:0]                lane_block_start_i,
  input  logic [PayloadPosWidth*Lanes-1:0]                lane_block_number_i,
  output logic [                Lanes-1:0]                lane_timeout_o,
  output logic [PayloadPosWidth*Lanes-1:0]                lane_timeout_number_o
);

  localparam mcs_cfg_t TbCfg = '{
    lanes: Lanes,
    read_slots: DefaultCfg.read_slots,
    ring_entries: DefaultCfg.ring_entries,
    lane_fifo_lines: DefaultCfg.lane_fifo_lines,
    result_queue_depth: DefaultCfg.result_queue_depth,
    blocks_in_flight: DefaultCfg.blocks_in_flight,
    write_outstanding: DefaultCfg.write_outstanding,
    terms: DefaultCfg.terms,
    products: DefaultCfg.products,
    max_buckets: DefaultCfg.max_buckets,
    lane_blocks: DefaultCfg.lane_blocks,
    window_fifo_lines: DefaultCfg.window_fifo_lines
  };

  axil_req_t axil_req;
  axil_rsp_t axil_rsp;
  reg_cfg_t reg_cfg;
  rd_cmd_t rd_cmd;
  rd_data_t rd_data;
  job_t job;
  job_code_e query_code;
  job_stats_t stats;
  logic err_finish_done;
  logic [BlockCountWidth-1:0] blocks_ok;
  logic [BlockCountWidth-1:0] blocks_pruned;
  logic [BlockCountWidth-1:0] blocks_flagged;
  logic [BlockCountWidth-1:0] blocks_aborted;
  logic [31:0] qlog_written;
  logic [BigRingPtrWidth-1:0] qlog_tail;
  logic [31:0] qlog_drops;
  status_event_t scan_event;
  status_event_t commit_event;
  wr_cmd_t status_cmd;
  wr_cmd_t qlog_cmd;
  wr_cmd_t cq_cmd;

  always_comb begin
    axil_req = '0;
    axil_req.aw_addr = aw_addr_i;
    axil_req.aw_valid = aw_valid_i;
    axil_req.w_data = w_data_i;
    axil_req.w_strb = '1;
    axil_req.w_valid = w_valid_i;
    axil_req.b_ready = b_ready_i;
    axil_req.ar_addr = ar_addr_i;
    axil_req.ar_valid = ar_valid_i;
    axil_req.r_ready = r_ready_i;
  end

  assign aw_ready_o = axil_rsp.aw_ready;
  assign w_ready_o = axil_rsp.w_ready;
  assign b_valid_o = axil_rsp.b_valid;
  assign b_resp_o = axil_rsp.b_resp;
  assign ar_ready_o = axil_rsp.ar_ready;
  assign r_valid_o = axil_rsp.r_valid;
  assign r_data_o = axil_rsp.r_data;
  assign r_resp_o = axil_rsp.r_resp;

  assign rd_cmd_addr_o = rd_cmd.addr;
  assign rd_cmd_beats_o = rd_cmd.beats;
  assign rd_data = '{data: rd_data_i, error: rd_data_error_i, last: rd_data_last_i};

  assign scan_event = '{
      index: scan_index_i,
      status: status_e'(scan_status_i),
      offset: scan_offset_i
    };
  assign commit_event = '{
      index: commit_index_i,
      status: status_e'(commit_status_i),
      offset: commit_offset_i
    };

  assign stats = '{
      blocks_ok: blocks_ok,
      blocks_pruned: blocks_pruned,
      blocks_flagged: blocks_flagged,
      blocks_aborted: blocks_aborted,
      records_written: records_written_i,
      records_dropped: records_dropped_i,
      qlog_written: qlog_written,
      payload_bytes: payload_bytes_i,
      header_bytes: header_bytes_i
    };

  mcs_front_end #(
    .Cfg(TbCfg)
  ) u_front_end (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .s_axil_req_i     (axil_req),
    .s_axil_rsp_o     (axil_rsp),
    .irq_o            (irq_o),
    .cfg_o            (reg_cfg),
    .rd_cmd_valid_o   (rd_cmd_valid_o),
    .rd_cmd_o         (rd_cmd),
    .rd_second_o      (rd_second_o),
    .rd_cmd_ready_i   (rd_cmd_ready_i),
    .rd_data_valid_i  (rd_data_valid_i),
    .rd_data_i        (rd_data),
    .job_start_o      (job_start_o),
    .job_o            (job),
    .job_active_o     (job_active_o),
    .host_abort_o     (host_abort_o),
    .query_done_i     (query_done_o),
    .query_code_i     (query_code),
    .finish_o         (finish_o),
    .finish_done_i    (units_finish_done_i & err_finish_done),
    .write_idle_i     (write_idle_i),
    .stats_i          (stats),
    .windows_written_i(windows_written_i),
    .join_overflow_i  (join_overflow_i),
    .cq_valid_o       (cq_valid_o),
    .cq_cmd_o         (cq_cmd),
    .cq_ready_i       (cq_ready_i),
    .cq_ack_valid_i   (cq_ack_valid_i),
    .cq_ack_error_i   (cq_ack_error_i),
    .result_tail_i    (result_tail_i),
    .qlog_tail_i      (qlog_tail),
    .qlog_drops_i     (qlog_drops),
    .qlog_drop_event_i(qlog_drop_event_o),
    .mem_timeout_i    (mem_timeout_i)
  );

  mcs_err_mgr #(
    .Cfg(TbCfg)
  ) u_err_mgr (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .cfg_i                (reg_cfg),
    .job_i                (job),
    .job_start_i          (job_start_o),
    .job_active_i         (job_active_o),
    .finish_i             (finish_o),
    .finish_done_o        (err_finish_done),
    .scan_status_valid_i  (scan_valid_i),
    .scan_status_i        (scan_event),
    .scan_status_ready_o  (scan_ready_o),
    .commit_status_valid_i(commit_valid_i),
    .commit_status_i      (commit_event),
    .commit_status_ready_o(commit_ready_o),
    .host_abort_i         (host_abort_o),
    .policy_abort_i       (policy_abort_i),
    .write_error_i        (write_error_i),
    .join_overflow_i      (join_overflow_i),
    .window_error_i       (window_error_i),
    .mem_timeout_i        (mem_timeout_i),
    .abort_o              (abort_o),
    .scan_done_i          (scan_done_i),
    .dispatch_idle_i      (dispatch_idle_i),
    .reorder_idle_i       (reorder_idle_i),
    .read_idle_i          (read_idle_i),
    .walk_idle_i          (walk_idle_i),
    .walk_stopped_i       (walk_stopped_i),
    .lane_busy_i          (lane_busy_i),
    .lane_starved_i       (lane_starved_i),
    .lane_mem_wait_i      (lane_mem_wait_i),
    .lane_window_wait_i   ('0),
    .lane_window_number_i ('0),
    .lane_block_start_i   (lane_block_start_i),
    .lane_block_number_i  (lane_block_number_i),
    .lane_timeout_o       (lane_timeout_o),
    .lane_timeout_number_o(lane_timeout_number_o),
    .query_done_o         (query_done_o),
    .query_code_o         (query_code),
    .status_valid_o       (status_valid_o),
    .status_cmd_o         (status_cmd),
    .status_ready_i       (status_ready_i),
    .qlog_valid_o         (qlog_valid_o),
    .qlog_cmd_o           (qlog_cmd),
    .qlog_ready_i         (qlog_ready_i),
    .qlog_ack_valid_i     (qlog_ack_valid_i),
    .qlog_tail_o          (qlog_tail),
    .qlog_drops_o         (qlog_drops),
    .qlog_drop_event_o    (qlog_drop_event_o),
    .blocks_ok_o          (blocks_ok),
    .blocks_pruned_o      (blocks_pruned),
    .blocks_flagged_o     (blocks_flagged),
    .blocks_aborted_o     (blocks_aborted),
    .qlog_written_o       (qlog_written)
  );

  assign query_code_o = query_code;

  assign job_id_o = job.job_id;
  assign job_sq_index_o = job.sq_index;
  assign job_flags_o = {job.abort_on_error, job.nan_ordered, job.value_int};
  assign job_tag_o = job.tag;
  assign job_window_base_o = job.window_base;
  assign job_window_size_o = job.window_size;
  assign job_directory_o = job.directory_addr;
  assign job_block_count_o = job.block_count;
  assign job_bucket_count_o = job.bucket_count;
  assign job_bucket_origin_o = job.bucket_origin;
  assign job_bucket_width_o = job.bucket_width;
  assign job_status_addr_o = job.status_addr;
  assign job_aggregate_addr_o = job.aggregate_addr;
  assign job_term_count_o = job.term_count;
  assign job_product_count_o = job.product_count;
  assign job_join_o = job.join_job;
  assign job_phase_b_o = job.join_phase_b;
  assign job_abort_at_start_o = job.abort_at_start;
  assign job_join_base_o = job.join_base;
  assign job_join_size_o = job.join_size;
  assign job_asof_limit_o = job.asof_limit;
  assign job_window_total_o = job.window_total;
  assign job_pattern_o = job.pattern_job;
  assign job_pattern_addr_o = job.pattern_addr;
  assign job_hold_min_o = job.hold_min;
  assign job_recovery_wait_o = job.recovery_wait;
  assign job_recovery_mask_o = job.recovery_mask;

  for (genvar t = 0; t < MaxTerms; t++) begin : g_term
    assign job_term_kind_o[t] = job.terms[t].kind;
    assign job_term_low_o[t]  = job.terms[t].low;
    assign job_term_high_o[t] = job.terms[t].high;
  end

  for (genvar p = 0; p < MaxProducts; p++) begin : g_product
    assign job_use_mask_o[p] = job.products[p].use_mask;
    assign job_negate_mask_o[p] = job.products[p].negate_mask;
  end

  assign cfg_qlog_base_o = reg_cfg.qlog_base;
  assign cfg_watchdog_o = reg_cfg.watchdog_limit;

  assign status_addr_o = status_cmd.addr;
  assign status_data_o = status_cmd.data;
  assign status_strb_o = status_cmd.strb;
  assign qlog_addr_o = qlog_cmd.addr;
  assign qlog_data_o = qlog_cmd.data;
  assign qlog_strb_o = qlog_cmd.strb;
  assign cq_addr_o = cq_cmd.addr;
  assign cq_data_o = cq_cmd.data;
  assign cq_strb_o = cq_cmd.strb;

endmodule
