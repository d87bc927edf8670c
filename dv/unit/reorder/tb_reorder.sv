module tb_reorder
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg,
  localparam int unsigned Lanes = Cfg.lanes
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               job_start_i,
  input  logic                               abort_i,
  input  logic                               finish_i,
  input  logic [                  15:0]      job_id_i,
  input  logic                               abort_on_error_i,
  input  logic                               value_int_i,
  input  logic [  BucketCountWidth-1:0]      bucket_count_i,
  input  logic [         TimeWidth-1:0]      bucket_origin_i,
  input  logic [         TimeWidth-1:0]      bucket_width_i,
  input  logic [         AddrWidth-1:0]      aggregate_addr_i,
  input  logic                               join_job_i,
  input  logic                               join_phase_b_i,
  input  logic [         AddrWidth-1:0]      join_base_i,
  input  logic                               pattern_job_i,
  input  logic [         TimeWidth-1:0]      hold_min_i,
  input  logic [         TimeWidth-1:0]      recovery_wait_i,
  // candidates
  input  logic                               cand_valid_i,
  input  logic [   BlockIndexWidth-1:0]      cand_index_i,
  input  logic [                   7:0]      cand_status_i,
  input  logic [         TimeWidth-1:0]      cand_base_time_i,
  input  logic [         AddrWidth-1:0]      cand_payload_addr_i,
  input  logic [PayloadLengthWidth-1:0]      cand_payload_length_i,
  input  logic [                  31:0]      cand_first_window_i,
  input  logic [                  31:0]      cand_window_count_i,
  output logic                               cand_ready_o,
  // lane, integrity and payload ports
  output logic [             Lanes-1:0]      lane_valid_o,
  input  logic [             Lanes-1:0]      lane_ready_i,
  output logic [             Lanes-1:0]      integ_valid_o,
  input  logic [             Lanes-1:0]      integ_ready_i,
  output logic [             Lanes-1:0]      pay_valid_o,
  input  logic [             Lanes-1:0]      pay_ready_i,
  output logic [   BlockIndexWidth-1:0]      offer_index_o,
  output logic [          SeqWidth-1:0]      offer_seq_o,
  output logic [         TimeWidth-1:0]      offer_base_time_o,
  output logic [  BucketCountWidth-1:0]      offer_bucket_pos_o,
  output logic [   BucketEdgeWidth-1:0]      offer_bucket_edge_o,
  output logic [         AddrWidth-1:0]      pay_addr_o,
  output logic [PayloadLengthWidth-1:0]      pay_length_o,
  output logic [             Lanes-1:0]      win_valid_o,
  input  logic [             Lanes-1:0]      win_ready_i,
  output logic [         AddrWidth-1:0]      win_addr_o,
  output logic [                  31:0]      win_count_o,
  // stand-in lane pushes into the result queues
  input  logic                               rec_push_valid_i,
  input  logic [       LaneIdWidth-1:0]      rec_push_lane_i,
  input  logic [                   1:0]      rec_kind_i,
  input  logic [         TimeWidth-1:0]      rec_start_i,
  input  logic [         TimeWidth-1:0]      rec_end_i,
  input  logic [    SampleCountWidth:0]      rec_count_i,
  input  logic                               rec_at_first_i,
  input  logic                               rec_at_last_i,
  input  logic                               rec_recovery_i,
  input  logic [  BucketIndexWidth-1:0]      rec_bucket_i,
  output logic [             Lanes-1:0]      rec_push_ready_o,
  input  logic                               sum_push_valid_i,
  input  logic [       LaneIdWidth-1:0]      sum_push_lane_i,
  input  logic [                   7:0]      sum_status_i,
  input  logic [PayloadLengthWidth-1:0]      sum_offset_i,
  input  logic [    SampleCountWidth:0]      sum_count_i,
  input  logic [         TimeWidth-1:0]      sum_time_in_range_i,
  input  logic [        ValueWidth-1:0]      sum_min_i,
  input  logic [        ValueWidth-1:0]      sum_max_i,
  input  logic [         TimeWidth-1:0]      sum_first_time_i,
  input  logic [        ValueWidth-1:0]      sum_first_value_i,
  input  logic [         TimeWidth-1:0]      sum_last_time_i,
  input  logic [        ValueWidth-1:0]      sum_last_value_i,
  input  logic [                  63:0]      sum_sum_i,
  input  logic                               sum_overflow_i,
  output logic [             Lanes-1:0]      sum_push_ready_o,
  output logic [             Lanes-1:0][7:0] queue_level_o,
  output logic [             Lanes-1:0]      queue_stall_o,
  // commit stream as seen between reorder and merge
  output logic                               commit_valid_o,
  output logic                               commit_fire_o,
  output logic [                   1:0]      commit_kind_o,
  output logic [   BlockIndexWidth-1:0]      commit_index_o,
  output logic [                   1:0]      commit_rec_kind_o,
  output logic [         TimeWidth-1:0]      commit_rec_start_o,
  output logic [         TimeWidth-1:0]      commit_rec_end_o,
  output logic [    SampleCountWidth:0]      commit_rec_count_o,
  output logic                               commit_rec_at_first_o,
  output logic                               commit_rec_at_last_o,
  output logic [  BucketIndexWidth-1:0]      commit_rec_bucket_o,
  output logic [                   7:0]      commit_sum_status_o,
  output logic [    SampleCountWidth:0]      commit_sum_count_o,
  // status events and credits
  output logic                               status_valid_o,
  input  logic                               status_ready_i,
  output logic [   BlockIndexWidth-1:0]      status_index_o,
  output logic [                   7:0]      status_code_o,
  output logic [PayloadLengthWidth-1:0]      status_offset_o,
  output logic                               credit_valid_o,
  output logic [       LaneIdWidth-1:0]      credit_lane_o,
  output logic                               policy_abort_o,
  input  logic                               window_commit_done_i,
  input  logic                               window_overflow_i,
  input  logic                               window_room_i,
  output logic                               dispatch_idle_o,
  output logic                               reorder_idle_o,
  // merge and aggregator outputs
  output logic                               res_valid_o,
  input  logic                               res_ready_i,
  output logic [         TimeWidth-1:0]      res_start_o,
  output logic [         TimeWidth-1:0]      res_end_o,
  output logic [                  31:0]      res_first_block_o,
  output logic [                  31:0]      res_last_block_o,
  output logic [                  31:0]      res_count_o,
  output logic [                  15:0]      res_job_id_o,
  output logic [                  15:0]      res_flags_o,
  output logic                               res_commit_o,
  output logic                               res_rewind_o,
  output logic                               merge_done_o,
  output logic                               wr_valid_o,
  input  logic                               wr_ready_i,
  output logic [         AddrWidth-1:0]      wr_addr_o,
  output logic [         DataWidth-1:0]      wr_data_o,
  output logic [         BeatBytes-1:0]      wr_strb_o,
  output logic                               agg_done_o
);

  job_t job;
  block_t cand;
  block_t [Lanes-1:0] lane_block;
  payload_cmd_t [Lanes-1:0] pay_cmd;
  window_cmd_t [Lanes-1:0] win_cmd;
  logic order_valid;
  order_t order;
  logic order_ready;
  logic credit_valid;
  logic [LaneIdWidth-1:0] credit_lane;
  logic [Lanes-1:0][7:0] queue_level;
  logic [Lanes-1:0] queue_stall;
  record_t record_push;
  summary_t summary_push;
  logic [Lanes-1:0] queue_record_valid;
  record_t [Lanes-1:0] queue_record;
  logic [Lanes-1:0] queue_record_pop;
  logic [Lanes-1:0] queue_summary_valid;
  summary_t [Lanes-1:0] queue_summary;
  logic [Lanes-1:0] queue_summary_pop;
  logic commit_valid;
  commit_t commit;
  logic commit_ready;
  logic merge_ready;
  logic agg_ready;
  status_event_t status;
  logic merge_valid;
  result_record_t merge_result;
  logic merge_commit;
  logic merge_rewind;
  logic merge_done;
  logic item_valid;
  pattern_item_t item;
  logic item_ready;
  logic pattern_valid;
  result_record_t pattern_result;
  logic pattern_commit;
  logic pattern_rewind;
  result_record_t result;
  wr_cmd_t wr_cmd;

  // job and candidate fields
  always_comb begin
    job = '0;
    job.job_id = job_id_i;
    job.abort_on_error = abort_on_error_i;
    job.value_int = value_int_i;
    job.bucket_count = bucket_count_i;
    job.bucket_origin = bucket_origin_i;
    job.bucket_width = bucket_width_i;
    job.join_job = join_job_i;
    job.join_phase_b = join_phase_b_i;
    job.join_base = join_base_i;
    job.aggregate_addr = aggregate_addr_i;
    job.pattern_job = pattern_job_i;
    job.hold_min = hold_min_i;
    job.recovery_wait = recovery_wait_i;

    cand = '0;
    cand.index = cand_index_i;
    cand.status = status_e'(cand_status_i);
    cand.base_time = cand_base_time_i;
    cand.payload_addr = cand_payload_addr_i;
    cand.payload_length = cand_payload_length_i;
    cand.first_window = cand_first_window_i;
    cand.window_count = cand_window_count_i;
  end

  mcs_dispatch #(
    .Cfg(Cfg)
  ) u_dispatch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .job_i         (job),
    .job_start_i   (job_start_i),
    .abort_i       (abort_i),
    .cand_valid_i  (cand_valid_i),
    .cand_i        (cand),
    .cand_ready_o  (cand_ready_o),
    .lane_valid_o  (lane_valid_o),
    .lane_block_o  (lane_block),
    .lane_ready_i  (lane_ready_i),
    .integ_valid_o (integ_valid_o),
    .integ_ready_i (integ_ready_i),
    .pay_valid_o   (pay_valid_o),
    .pay_o         (pay_cmd),
    .pay_ready_i   (pay_ready_i),
    .win_valid_o   (win_valid_o),
    .win_o         (win_cmd),
    .win_ready_i   (win_ready_i),
    .order_valid_o (order_valid),
    .order_o       (order),
    .order_ready_i (order_ready),
    .credit_valid_i(credit_valid),
    .credit_lane_i (credit_lane),
    .queue_level_i (queue_level),
    .idle_o        (dispatch_idle_o)
  );

  // offered block and payload command of whichever lane is offered
  always_comb begin
    offer_index_o = '0;
    offer_seq_o = '0;
    offer_base_time_o = '0;
    offer_bucket_pos_o = '0;
    offer_bucket_edge_o = '0;
    pay_addr_o = '0;
    pay_length_o = '0;
    win_addr_o = '0;
    win_count_o = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (lane_valid_o[lane]) begin
        offer_index_o = lane_block[lane].index;
        offer_seq_o = lane_block[lane].seq;
        offer_base_time_o = lane_block[lane].base_time;
        offer_bucket_pos_o = lane_block[lane].bucket_pos;
        offer_bucket_edge_o = lane_block[lane].bucket_edge;
      end
      if (pay_valid_o[lane]) begin
        pay_addr_o   = pay_cmd[lane].addr;
        pay_length_o = pay_cmd[lane].length;
      end
      if (win_valid_o[lane]) begin
        win_addr_o  = win_cmd[lane].addr;
        win_count_o = win_cmd[lane].count;
      end
    end
  end

  // result queues
  always_comb begin
    record_push = '0;
    record_push.kind = record_kind_e'(rec_kind_i);
    record_push.start_time = rec_start_i;
    record_push.end_time = rec_end_i;
    record_push.count = rec_count_i;
    record_push.at_first = rec_at_first_i;
    record_push.at_last = rec_at_last_i;
    record_push.recovery = rec_recovery_i;
    record_push.bucket = rec_bucket_i;

    summary_push = '0;
    summary_push.status = status_e'(sum_status_i);
    summary_push.offset = sum_offset_i;
    summary_push.count = sum_count_i;
    summary_push.time_in_range = sum_time_in_range_i;
    summary_push.min_value = sum_min_i;
    summary_push.max_value = sum_max_i;
    summary_push.first_time = sum_first_time_i;
    summary_push.first_value = sum_first_value_i;
    summary_push.last_time = sum_last_time_i;
    summary_push.last_value = sum_last_value_i;
    summary_push.sum = sum_sum_i;
    summary_push.sum_overflow = sum_overflow_i;
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_queue
    mcs_result_queue #(
      .Cfg(Cfg)
    ) u_result_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (abort_i | job_start_i),
      .rec_valid_i     (rec_push_valid_i && rec_push_lane_i == LaneIdWidth'(lane)),
      .rec_i           (record_push),
      .rec_ready_o     (rec_push_ready_o[lane]),
      .sum_valid_i     (sum_push_valid_i && sum_push_lane_i == LaneIdWidth'(lane)),
      .sum_i           (summary_push),
      .sum_ready_o     (sum_push_ready_o[lane]),
      .head_rec_valid_o(queue_record_valid[lane]),
      .head_rec_o      (queue_record[lane]),
      .head_rec_pop_i  (queue_record_pop[lane]),
      .head_sum_valid_o(queue_summary_valid[lane]),
      .head_sum_o      (queue_summary[lane]),
      .head_sum_pop_i  (queue_summary_pop[lane]),
      .level_o         (queue_level[lane]),
      .stall_o         (queue_stall[lane])
    );
  end

  assign queue_level_o = queue_level;
  assign queue_stall_o = queue_stall;

  mcs_reorder #(
    .Cfg(Cfg)
  ) u_reorder (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .job_i               (job),
    .job_start_i         (job_start_i),
    .abort_i             (abort_i),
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
    .status_valid_o      (status_valid_o),
    .status_o            (status),
    .status_ready_i      (status_ready_i),
    .credit_valid_o      (credit_valid),
    .credit_lane_o       (credit_lane),
    .policy_abort_o      (policy_abort_o),
    .window_commit_done_i(window_commit_done_i),
    .window_overflow_i   (window_overflow_i),
    .window_room_i       (window_room_i),
    .idle_o              (reorder_idle_o)
  );

  assign commit_ready = merge_ready & agg_ready;

  mcs_merge #(
    .Cfg(Cfg)
  ) u_merge (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .job_i         (job),
    .job_start_i   (job_start_i),
    .finish_i      (finish_i),
    .finish_done_o (merge_done),
    .commit_valid_i(commit_valid & agg_ready),
    .commit_i      (commit),
    .commit_ready_o(merge_ready),
    .res_valid_o   (merge_valid),
    .res_o         (merge_result),
    .res_ready_i   (res_ready_i),
    .res_commit_o  (merge_commit),
    .res_rewind_o  (merge_rewind),
    .item_valid_o  (item_valid),
    .item_o        (item),
    .item_ready_i  (item_ready)
  );

  mcs_pattern #(
    .Cfg(Cfg)
  ) u_pattern (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .job_i        (job),
    .job_start_i  (job_start_i),
    .item_valid_i (item_valid),
    .item_i       (item),
    .item_ready_o (item_ready),
    .res_valid_o  (pattern_valid),
    .res_o        (pattern_result),
    .res_ready_i  (res_ready_i),
    .res_commit_o (pattern_commit),
    .res_rewind_o (pattern_rewind),
    .finish_done_i(merge_done),
    .finish_done_o(merge_done_o)
  );

  // the b phase leaves the merge directly, as it goes to the window writer in the top
  assign res_valid_o = job.join_phase_b ? merge_valid : pattern_valid;
  assign result = job.join_phase_b ? merge_result : pattern_result;
  assign res_commit_o = job.join_phase_b ? merge_commit : pattern_commit;
  assign res_rewind_o = job.join_phase_b ? merge_rewind : pattern_rewind;

  mcs_agg #(
    .Cfg(Cfg)
  ) u_agg (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .job_i         (job),
    .job_start_i   (job_start_i),
    .finish_i      (finish_i),
    .finish_done_o (agg_done_o),
    .commit_valid_i(commit_valid & merge_ready),
    .commit_i      (commit),
    .commit_ready_o(agg_ready),
    .wr_valid_o    (wr_valid_o),
    .wr_cmd_o      (wr_cmd),
    .wr_ready_i    (wr_ready_i)
  );

  // observation
  assign commit_valid_o = commit_valid;
  assign commit_fire_o = commit_valid && commit_ready;
  assign commit_kind_o = commit.kind;
  assign commit_index_o = commit.index;
  assign commit_rec_kind_o = commit.record.kind;
  assign commit_rec_start_o = commit.record.start_time;
  assign commit_rec_end_o = commit.record.end_time;
  assign commit_rec_count_o = commit.record.count;
  assign commit_rec_at_first_o = commit.record.at_first;
  assign commit_rec_at_last_o = commit.record.at_last;
  assign commit_rec_bucket_o = commit.record.bucket;
  assign commit_sum_status_o = commit.summary.status;
  assign commit_sum_count_o = commit.summary.count;

  assign status_index_o = status.index;
  assign status_code_o = status.status;
  assign status_offset_o = status.offset;
  assign credit_valid_o = credit_valid;
  assign credit_lane_o = credit_lane;

  assign res_start_o = result.start_time;
  assign res_end_o = result.end_time;
  assign res_first_block_o = result.first_block;
  assign res_last_block_o = result.last_block;
  assign res_count_o = result.count;
  assign res_job_id_o = result.job_id;
  assign res_flags_o = result.flags;

  assign wr_addr_o = wr_cmd.addr;
  assign wr_data_o = wr_cmd.data;
  assign wr_strb_o = wr_cmd.strb;

endmodule
