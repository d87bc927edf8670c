module mcs_lane_slice
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg,
  localparam int unsigned QueueLevelWidth = 8
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  job_t                                job_i,
  input  logic                                job_start_i,
  input  logic                                abort_i,
  input  logic                                timeout_i,
  input  logic          [PayloadPosWidth-1:0] timeout_number_i,
  input  logic                                block_valid_i,
  input  block_t                              block_i,
  output logic                                block_ready_o,
  input  logic                                beat_valid_i,
  input  lane_beat_t                          beat_i,
  output logic                                line_free_o,
  input  logic                                win_beat_valid_i,
  input  drain_beat_t                         win_beat_i,
  output logic                                win_line_free_o,
  output logic                                win_starved_o,
  output logic          [PayloadPosWidth-1:0] win_wait_pos_o,
  output logic                                win_skip_valid_o,
  output payload_skip_t                       win_skip_o,
  input  logic                                verdict_valid_i,
  input  logic                                verdict_ok_i,
  output logic                                busy_o,
  output logic                                block_start_o,
  output logic          [PayloadPosWidth-1:0] block_number_o,
  output logic                                starved_o,
  output logic                                skip_valid_o,
  output payload_skip_t                       skip_o,
  output logic                                div_req_valid_o,
  output logic          [      TimeWidth-1:0] div_dividend_o,
  output logic          [      TimeWidth-1:0] div_divisor_o,
  input  logic                                div_req_ready_i,
  input  logic                                div_rsp_valid_i,
  input  logic          [      TimeWidth-1:0] div_quotient_i,
  input  logic          [      TimeWidth-1:0] div_remainder_i,
  output logic                                head_rec_valid_o,
  output record_t                             head_rec_o,
  input  logic                                head_rec_pop_i,
  output logic                                head_sum_valid_o,
  output summary_t                            head_sum_o,
  input  logic                                head_sum_pop_i,
  output logic          [QueueLevelWidth-1:0] level_o
);

  logic flush;
  logic join_windows;

  // blocks to the decode lane and their window ranges to the window queue
  logic lane_block_valid;
  logic lane_block_ready;
  logic range_ready;
  logic range_open;

  // job value edges, from the predicate setup stage into the lane's range check
  value_edge_t [MaxValueEdges-1:0] value_edge;
  logic [MaxValueEdges-1:0] value_edge_valid;

  // decode lane to predicate lane, each element with its last timestamp
  typedef struct packed {
    elem_t elem;
    logic [TimeWidth-1:0] last;
  } lane_elem_t;

  logic elem_valid;
  elem_t elem;
  logic [TimeWidth-1:0] elem_last;
  logic elem_ready;
  logic skid_elem_valid;
  lane_elem_t skid_elem;
  logic skid_elem_ready;
  logic win_valid;
  window_token_t win;
  logic win_ready;
  logic win_drop;
  logic win_wait;
  logic [PayloadPosWidth-1:0] win_wait_pos;
  logic [PayloadPosWidth-1:0] walker_pos;
  logic drop_skip_valid;
  payload_skip_t drop_skip;
  logic cut_skip_valid;
  payload_skip_t cut_skip;
  logic cut_skip_held_q;
  payload_skip_t cut_skip_q;
  logic pred_elem_valid;
  elem_t pred_elem;
  logic pred_elem_ready;

  // predicate lane to span stage
  logic pred_valid;
  pred_out_t pred_out;
  logic pred_ready;
  logic span_in_valid;
  pred_out_t span_in;
  logic span_in_ready;

  // span stage fork
  logic span_valid;
  span_word_t span_word;
  logic span_ready;
  logic build_fork_ready;
  logic agg_fork_ready;
  logic build_in_valid;
  span_word_t build_in;
  logic build_ready;
  logic agg_in_valid;
  span_word_t agg_in;
  logic agg_lane_ready;

  // records and partials to the arbiter
  logic build_valid;
  record_t build_record;
  logic build_record_ready;
  logic rec_valid;
  record_t rec;
  logic rec_ready;
  logic agg_part_valid;
  record_t agg_part;
  logic agg_part_ready;
  logic part_valid;
  record_t part;
  logic part_ready;

  // summaries and the partials ahead of them
  logic agg_sum_valid;
  summary_t summary_push;
  logic agg_sum_ready;
  logic summary_push_valid;
  logic summary_push_ready;
  logic part_enter;
  logic part_leave;
  logic part_older_q;
  logic part_younger_q;

  logic record_push_valid;
  record_t record_push;
  logic record_push_ready;

  assign flush = abort_i || job_start_i;

  // only the a phase of a join reads windows, and a block waits for room for its range
  assign join_windows = job_i.join_job && !job_i.join_phase_b;
  assign range_open = range_ready || !join_windows;
  assign lane_block_valid = block_valid_i && range_open;
  assign block_ready_o = lane_block_ready && range_open;

  // decode lane
  mcs_lane #(
    .Cfg(Cfg)
  ) u_lane (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .job_i             (job_i),
    .job_start_i       (job_start_i),
    .abort_i           (abort_i),
    .timeout_i         (timeout_i),
    .timeout_number_i  (timeout_number_i),
    .block_valid_i     (lane_block_valid),
    .block_i           (block_i),
    .block_ready_o     (lane_block_ready),
    .beat_valid_i      (beat_valid_i),
    .beat_i            (beat_i),
    .line_free_o       (line_free_o),
    .verdict_valid_i   (verdict_valid_i),
    .verdict_ok_i      (verdict_ok_i),
    .value_edge_i      (value_edge),
    .value_edge_valid_i(value_edge_valid),
    .elem_valid_o      (elem_valid),
    .elem_o            (elem),
    .elem_last_o       (elem_last),
    .elem_ready_i      (elem_ready),
    .busy_o            (busy_o),
    .block_start_o     (block_start_o),
    .block_number_o    (block_number_o),
    .starved_o         (starved_o),
    .skip_valid_o      (skip_valid_o),
    .skip_o            (skip_o)
  );

  mcs_skid #(
    .data_t(lane_elem_t)
  ) u_elem_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush),
    .in_valid_i (elem_valid),
    .in_i       ('{elem: elem, last: elem_last}),
    .in_ready_o (elem_ready),
    .out_valid_o(skid_elem_valid),
    .out_o      (skid_elem),
    .out_ready_i(skid_elem_ready)
  );

  // window queue and splitter
  mcs_window_queue #(
    .Lines     (Cfg.window_fifo_lines),
    .BlockDepth(2 * Cfg.lane_blocks)
  ) u_window_queue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush),
    .block_valid_i(block_valid_i && block_ready_o && join_windows),
    .block_odd_i  (block_i.first_window[0]),
    .block_count_i(block_i.window_count),
    .block_base_i (block_i.base_time),
    .block_ready_o(range_ready),
    .beat_valid_i (win_beat_valid_i),
    .beat_i       (win_beat_i),
    .line_free_o  (win_line_free_o),
    .win_valid_o  (win_valid),
    .win_o        (win),
    .win_ready_i  (win_ready),
    .win_drop_i   (win_drop),
    .skip_valid_o (drop_skip_valid),
    .skip_o       (drop_skip),
    .wait_pos_o   (win_wait_pos)
  );

  mcs_window_split u_window_split (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (flush),
    .join_i            (join_windows),
    .value_edge_i      (value_edge),
    .value_edge_valid_i(value_edge_valid),
    .elem_valid_i      (skid_elem_valid),
    .elem_i            (skid_elem.elem),
    .elem_last_i       (skid_elem.last),
    .elem_ready_o      (skid_elem_ready),
    .win_valid_i       (win_valid),
    .win_i             (win),
    .win_ready_o       (win_ready),
    .win_drop_o        (win_drop),
    .win_wait_o        (win_wait),
    .win_wait_pos_o    (walker_pos),
    .timeout_i         (timeout_i),
    .timeout_number_i  (timeout_number_i),
    .cut_skip_valid_o  (cut_skip_valid),
    .cut_skip_o        (cut_skip),
    .elem_valid_o      (pred_elem_valid),
    .elem_o            (pred_elem),
    .elem_ready_i      (pred_elem_ready)
  );

  // A window wait counts for the block the splitter works on, which may be older than the
  // lane's decoding block. The watchdog sorts it out by number.
  assign win_starved_o  = win_wait;
  assign win_wait_pos_o = walker_pos;

  // The skip of a timed-out block's window read waits while a drop's skip goes out. Timeouts
  // of one lane are at least two cycles apart, so one held skip is enough.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_skip_held_q <= 1'b0;
      cut_skip_q <= '0;
    end else if (flush) begin
      cut_skip_held_q <= 1'b0;
    end else begin
      cut_skip_held_q <= (cut_skip_valid || cut_skip_held_q) && drop_skip_valid;
      if (cut_skip_valid) begin
        cut_skip_q <= cut_skip;
      end
    end
  end

  assign win_skip_valid_o = drop_skip_valid || cut_skip_valid || cut_skip_held_q;
  assign win_skip_o = drop_skip_valid ? drop_skip : (cut_skip_held_q ? cut_skip_q : cut_skip);

  // predicate lane
  mcs_pred_lane #(
    .Cfg(Cfg)
  ) u_pred_lane (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .job_i             (job_i),
    .job_start_i       (job_start_i),
    .abort_i           (abort_i),
    .elem_valid_i      (pred_elem_valid),
    .elem_i            (pred_elem),
    .elem_ready_o      (pred_elem_ready),
    .value_edge_o      (value_edge),
    .value_edge_valid_o(value_edge_valid),
    .div_req_valid_o   (div_req_valid_o),
    .div_dividend_o    (div_dividend_o),
    .div_divisor_o     (div_divisor_o),
    .div_req_ready_i   (div_req_ready_i),
    .div_rsp_valid_i   (div_rsp_valid_i),
    .div_quotient_i    (div_quotient_i),
    .div_remainder_i   (div_remainder_i),
    .out_valid_o       (pred_valid),
    .out_o             (pred_out),
    .out_ready_i       (pred_ready)
  );

  mcs_skid #(
    .data_t(pred_out_t)
  ) u_pred_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush),
    .in_valid_i (pred_valid),
    .in_i       (pred_out),
    .in_ready_o (pred_ready),
    .out_valid_o(span_in_valid),
    .out_o      (span_in),
    .out_ready_i(span_in_ready)
  );

  // span stage
  mcs_piece_span u_piece_span (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .job_start_i(job_start_i),
    .abort_i    (abort_i),
    .in_valid_i (span_in_valid),
    .in_i       (span_in),
    .in_ready_o (span_in_ready),
    .out_valid_o(span_valid),
    .out_o      (span_word),
    .out_ready_i(span_ready)
  );

  // Each branch offers the word only while the other branch's skid has room. Both readies are
  // flops, so neither valid waits on a unit in the same cycle, and a skid's ready falls only
  // after it catches a word, so a branch offer is held until taken.
  assign span_ready = build_fork_ready && agg_fork_ready;

  mcs_skid #(
    .data_t(span_word_t)
  ) u_build_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush),
    .in_valid_i (span_valid && agg_fork_ready),
    .in_i       (span_word),
    .in_ready_o (build_fork_ready),
    .out_valid_o(build_in_valid),
    .out_o      (build_in),
    .out_ready_i(build_ready)
  );

  mcs_skid #(
    .data_t(span_word_t)
  ) u_agg_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush),
    .in_valid_i (span_valid && build_fork_ready),
    .in_i       (span_word),
    .in_ready_o (agg_fork_ready),
    .out_valid_o(agg_in_valid),
    .out_o      (agg_in),
    .out_ready_i(agg_lane_ready)
  );

  // interval builder
  mcs_result_build #(
    .Cfg(Cfg)
  ) u_result_build (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_i       (job_i),
    .job_start_i (job_start_i),
    .abort_i     (abort_i),
    .block_take_i(block_valid_i && block_ready_o),
    .block_i     (block_i),
    .in_valid_i  (build_in_valid),
    .in_i        (build_in),
    .in_ready_o  (build_ready),
    .rec_valid_o (build_valid),
    .rec_o       (build_record),
    .rec_ready_i (build_record_ready)
  );

  mcs_skid #(
    .data_t(record_t)
  ) u_record_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush),
    .in_valid_i (build_valid),
    .in_i       (build_record),
    .in_ready_o (build_record_ready),
    .out_valid_o(rec_valid),
    .out_o      (rec),
    .out_ready_i(rec_ready)
  );

  // aggregate lane
  mcs_agg_lane #(
    .Cfg(Cfg)
  ) u_agg_lane (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_i       (job_i),
    .job_start_i (job_start_i),
    .abort_i     (abort_i),
    .in_valid_i  (agg_in_valid),
    .in_i        (agg_in),
    .in_ready_o  (agg_lane_ready),
    .sum_valid_o (agg_sum_valid),
    .sum_o       (summary_push),
    .sum_ready_i (agg_sum_ready),
    .part_valid_o(agg_part_valid),
    .part_o      (agg_part),
    .part_ready_i(agg_part_ready)
  );

  mcs_skid #(
    .data_t(record_t)
  ) u_part_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush),
    .in_valid_i (agg_part_valid),
    .in_i       (agg_part),
    .in_ready_o (agg_part_ready),
    .out_valid_o(part_valid),
    .out_o      (part),
    .out_ready_i(part_ready)
  );

  // The arbiter orders partials by the summary, which the aggregate lane loads once its last
  // partial has left. That partial may still sit in the skid spare, so the summary is held back
  // until it has gone to the arbiter. A partial caught in the spare while a summary waits
  // belongs to the next block and is marked apart.
  assign part_enter = agg_part_valid && agg_part_ready;
  assign part_leave = part_valid && part_ready;
  assign summary_push_valid = agg_sum_valid && !part_older_q;
  assign agg_sum_ready = summary_push_ready && !part_older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_older_q   <= 1'b0;
      part_younger_q <= 1'b0;
    end else if (flush) begin
      part_older_q   <= 1'b0;
      part_younger_q <= 1'b0;
    end else if (summary_push_valid && summary_push_ready) begin
      part_older_q   <= part_younger_q || part_enter;
      part_younger_q <= 1'b0;
    end else begin
      part_older_q   <= (part_older_q || (part_enter && !agg_sum_valid)) && !part_leave;
      part_younger_q <= part_younger_q || (part_enter && agg_sum_valid && !part_leave);
    end
  end

  // partial arbiter and result queue
  mcs_part_arbiter u_part_arbiter (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush),
    .rec_valid_i (rec_valid),
    .rec_i       (rec),
    .rec_ready_o (rec_ready),
    .part_valid_i(part_valid),
    .part_i      (part),
    .part_ready_o(part_ready),
    .sum_valid_i (summary_push_valid),
    .sum_ready_i (summary_push_ready),
    .push_valid_o(record_push_valid),
    .push_o      (record_push),
    .push_ready_i(record_push_ready)
  );

  mcs_result_queue #(
    .Cfg(Cfg)
  ) u_result_queue (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .flush_i         (flush),
    .rec_valid_i     (record_push_valid),
    .rec_i           (record_push),
    .rec_ready_o     (record_push_ready),
    .sum_valid_i     (summary_push_valid),
    .sum_i           (summary_push),
    .sum_ready_o     (summary_push_ready),
    .head_rec_valid_o(head_rec_valid_o),
    .head_rec_o      (head_rec_o),
    .head_rec_pop_i  (head_rec_pop_i),
    .head_sum_valid_o(head_sum_valid_o),
    .head_sum_o      (head_sum_o),
    .head_sum_pop_i  (head_sum_pop_i),
    .level_o         (level_o),
    // verilator lint_off PINCONNECTEMPTY
    // the watchdog no longer looks at result queue stalls
    .stall_o         ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // fork
  fork_offer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    span_valid && !span_ready |=> span_valid && $stable(
    span_word
  ));

  fork_branches_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    span_valid && span_ready |-> build_fork_ready && agg_fork_ready);

  // records to the queue
  record_push_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    record_push_valid && !record_push_ready |=> record_push_valid);

  // summary ordering
  summary_push_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    summary_push_valid && !summary_push_ready |=> summary_push_valid && $stable(
    summary_push
  ));

  // the splitter and the window queue agree on the block that waits
  wait_names_walker_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !join_windows)
    win_wait |-> win_wait_pos == walker_pos);

  held_skip_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_skip_held_q |-> !cut_skip_valid);

  // window reads are numbered as the lane's blocks, so every block of the a phase has windows
  a_phase_blocks_have_windows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_valid_i && block_ready_o && join_windows |-> block_i.window_count != '0);

  spare_partial_marked_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(part_older_q && part_younger_q));

  marked_partial_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    part_older_q || part_younger_q |-> part_valid);

  younger_only_behind_summary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) part_younger_q |-> agg_sum_valid);

  older_partial_leaves_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    part_leave |-> part_older_q || (part_enter && !agg_sum_valid));

endmodule
