module mcs_lane
  import mcs_pkg::*;
  import mcs_lane_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg
) (
  input  logic                                clk_i,
  // the reset also disables the multi-cycle assertions at the end of the module
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  job_t                                job_i,
  input  value_edge_t   [  MaxValueEdges-1:0] value_edge_i,
  input  logic          [  MaxValueEdges-1:0] value_edge_valid_i,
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
  input  logic                                verdict_valid_i,
  input  logic                                verdict_ok_i,
  output logic                                elem_valid_o,
  output elem_t                               elem_o,
  output logic          [      TimeWidth-1:0] elem_last_o,
  input  logic                                elem_ready_i,
  output logic                                busy_o,
  output logic                                block_start_o,
  output logic          [PayloadPosWidth-1:0] block_number_o,
  output logic                                starved_o,
  output logic                                skip_valid_o,
  output payload_skip_t                       skip_o
);

  // room for every group in the decode pipeline plus three, the oldest in a head register
  localparam int unsigned ElemDepth = 13;
  localparam int unsigned ElemLevelWidth = $clog2(ElemDepth + 1);
  localparam int unsigned ElemQueueDepth = ElemDepth - 1;
  localparam int unsigned ElemQueueLevelWidth = $clog2(ElemQueueDepth + 1);
  localparam int unsigned BlockDepth = Cfg.lane_blocks;
  localparam int unsigned VerdictDepth = BlockDepth + 1;
  localparam int unsigned VerdictLevelWidth = $clog2(VerdictDepth + 1);

  // all elements of a block carry the same bucket fields, so these wait in a queue of
  // their own, one entry per block, and the element queue stays small enough for flops
  localparam int unsigned BucketDepth = Cfg.lane_blocks;

  typedef struct packed {
    logic [BucketCountWidth-1:0] pos;
    logic [BucketEdgeWidth-1:0]  bucket_edge;
  } bucket_t;

  typedef struct packed {
    status_e status;
    logic [OffsetWidth-1:0] offset;
  } end_info_t;

  // only end elements carry status and offset, and never a slope, so they share a field and
  // the queue's 16 padded entries stay within the 4,096 bits that synthesis keeps in flops
  typedef struct packed {
    elem_kind_e kind;
    logic [SampleCountWidth-1:0] count;
    logic [ValueWidth-1:0] value0;
    logic [ValueWidth-1:0] value1;
    logic [ValueWidth-1:0] slope_or_end;
    logic crossing;
    logic [TimeWidth-1:0] time_start;
    logic [TimeWidth-1:0] step;
    logic [QualityWidth-1:0] quality;
  } elem_body_t;

  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseDecode,
    PhaseFinish
  } phase_e;

  logic abort_q;
  logic restart_q;
  logic flush_q;
  logic flush;
  logic value_int_q;
  phase_e phase_q;
  logic start;
  logic halt;

  logic block_push_ready;
  logic block_valid;
  block_t block;
  logic block_pop;
  logic [$clog2(BlockDepth+1)-1:0] block_level;

  logic verdict_push_ready;
  logic verdict_valid;
  logic verdict_ok;
  logic verdict_pop;
  logic [VerdictLevelWidth-1:0] verdict_level;

  logic window_empty;
  logic window_last_held;
  logic window_pop;
  logic parse_pop;
  logic discard_pop;
  logic [1:0] window_valid;
  logic [1:0] window_lasts;
  logic window_last;
  logic [1:0] window_read_error;
  logic [1:0] window_filler;
  logic [WindowBytes-1:0][7:0] window_data;
  position_t [WindowBytes-1:0] window_position;

  logic credit;
  logic group_valid;
  group_t group;
  logic [OffsetWidth-1:0] consumed;
  logic parse_issue;
  logic parse_group_valid;
  group_t parse_group;
  logic [OffsetWidth-1:0] line_base;
  logic xor_enter;
  logic [LiteralCountWidth-1:0] xor_count;
  logic xor_pop;
  logic xor_resume;
  logic [WindowIndexWidth:0] xor_resume_pointer;
  logic xor_group_valid;
  group_t xor_group;
  logic xor_active;
  logic xor_waiting;
  logic [OffsetWidth-1:0] xor_offset;
  logic [OffsetWidth-1:0] next_offset;

  logic decode_elem_valid;
  elem_t decode_elem;
  logic [TimeWidth-1:0] decode_last;
  logic outcome_valid;
  status_e outcome_status;
  logic [OffsetWidth-1:0] outcome_offset;
  logic [3:0] in_flight;

  logic elem_push;
  elem_t elem_push_data;
  logic elem_push_ready;
  logic [ElemLevelWidth-1:0] elem_level;
  elem_body_t push_body;
  logic elem_queue_push;
  logic elem_queue_valid;
  elem_body_t elem_queue_head;
  logic [ElemQueueLevelWidth-1:0] elem_queue_level;
  logic elem_head_free;
  logic elem_head_from_queue;
  logic elem_head_from_push;
  logic elem_head_valid_q;
  elem_body_t elem_head_q;
  end_info_t elem_end_info;
  logic elem_take;
  logic [TimeWidth-1:0] push_last;
  logic last_push_ready;
  logic last_queue_valid;
  logic [TimeWidth-1:0] last_queue_head;
  logic [ElemQueueLevelWidth-1:0] last_queue_level;
  logic [TimeWidth-1:0] elem_last_q;

  logic bucket_push_ready;
  logic bucket_valid;
  bucket_t bucket_head;

  status_e end_status_q;
  logic [OffsetWidth-1:0] end_offset_q;
  logic timed_out_q;
  logic end_sent_q;
  logic lines_done_q;
  logic verdict_done_q;
  logic end_push;
  elem_t end_elem;
  logic release_block;
  logic timeout_hit;
  logic keep_fault;
  logic [PayloadPosWidth-1:0] next_number_q;
  logic [PayloadPosWidth-1:0] number_q;
  logic skip_valid_q;
  logic [PayloadPosWidth-1:0] skip_pos_q;

  logic unused_fields;

  // abort and job start reach every queue in the lane, so they act one cycle late from a flop.
  // The cycle after job start refuses blocks rather than dropping them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q   <= 1'b0;
      restart_q <= 1'b0;
      flush_q   <= 1'b0;
    end else begin
      abort_q   <= abort_i && !job_start_i;
      restart_q <= job_start_i;
      flush_q   <= abort_i || job_start_i;
    end
  end

  assign flush = flush_q;

  // job copy, loaded while the lane is idle so that synthesis keeps one per lane
  // no reset, since every job start leaves the lane idle and the copy reloads there before a block
  // or beat is read
  always_ff @(posedge clk_i) begin
    if (phase_q == PhaseIdle) begin
      value_int_q <= job_i.value_int;
    end
  end

  // blocks, the one decoding at the head and those behind it
  mcs_fifo #(
    .data_t(block_t),
    .Depth (BlockDepth)
  ) u_block_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush),
    .push_valid_i(block_valid_i && !flush),
    .push_data_i (block_i),
    .push_ready_o(block_push_ready),
    .pop_valid_o (block_valid),
    .pop_data_o  (block),
    .pop_ready_i (block_pop),
    .level_o     (block_level)
  );

  // blocks offered during an abort are taken and dropped
  assign block_ready_o = abort_q || (block_push_ready && !flush);

  // a verdict can arrive before its block is taken, so one entry more than the blocks held
  mcs_fifo #(
    .data_t(logic),
    .Depth (VerdictDepth)
  ) u_verdict_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush),
    .push_valid_i(verdict_valid_i && !flush),
    .push_data_i (verdict_ok_i),
    .push_ready_o(verdict_push_ready),
    .pop_valid_o (verdict_valid),
    .pop_data_o  (verdict_ok),
    .pop_ready_i (verdict_pop),
    .level_o     (verdict_level)
  );

  // byte window
  mcs_lane_window #(
    .FifoLines(Cfg.lane_fifo_lines)
  ) u_window (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush),
    .value_int_i (value_int_q),
    .beat_valid_i(beat_valid_i),
    .beat_i      (beat_i),
    .line_free_o (line_free_o),
    .pop_i       (window_pop),
    .drop_i      (discard_pop),
    .valid_o     (window_valid),
    .last_o      (window_lasts),
    .read_error_o(window_read_error),
    .filler_o    (window_filler),
    .data_o      (window_data),
    .position_o  (window_position),
    .empty_o     (window_empty),
    .last_held_o (window_last_held)
  );

  assign window_last = window_lasts[0];
  assign window_pop = parse_pop || xor_pop || discard_pop;

  // parse and decode
  assign credit = 32'(elem_level) + 32'(in_flight) < ElemDepth;

  mcs_lane_parse u_parse (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .start_i            (start),
    .length_i           (block.payload_length),
    .halt_i             (halt),
    .credit_i           (credit),
    .window_valid_i     (window_valid),
    .window_head_last_i (window_last),
    .window_read_error_i(window_read_error),
    .window_data_i      (window_data),
    .window_position_i  (window_position),
    .bit_pop_i          (xor_pop),
    .resume_i           (xor_resume),
    .resume_pointer_i   (xor_resume_pointer),
    .pop_o              (parse_pop),
    .group_valid_o      (parse_group_valid),
    .group_o            (parse_group),
    .consumed_o         (consumed),
    .line_base_o        (line_base),
    .xor_start_o        (xor_enter),
    .xor_count_o        (xor_count),
    .issue_o            (parse_issue)
  );

  // bit-stream mode for the codes of an xor group
  mcs_lane_xor u_xor (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .start_i            (start),
    .length_i           (block.payload_length),
    .halt_i             (halt),
    .credit_i           (credit),
    .enter_i            (xor_enter),
    .count_i            (xor_count),
    .enter_offset_i     (consumed),
    .line_base_i        (line_base),
    .window_valid_i     (window_valid),
    .window_last_i      (window_lasts),
    .window_read_error_i(window_read_error),
    .window_data_i      (window_data),
    .pop_o              (xor_pop),
    .resume_o           (xor_resume),
    .resume_pointer_o   (xor_resume_pointer),
    .group_valid_o      (xor_group_valid),
    .group_o            (xor_group),
    .active_o           (xor_active),
    .waiting_o          (xor_waiting),
    .element_offset_o   (xor_offset)
  );

  assign group_valid = parse_group_valid || xor_group_valid;
  assign group = xor_group_valid ? xor_group : parse_group;
  assign next_offset = xor_active ? xor_offset : consumed;

  mcs_lane_decode u_decode (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (start),
    .halt_i            (halt),
    .block_i           (block),
    .value_int_i       (value_int_q),
    .group_valid_i     (group_valid),
    .group_i           (group),
    .value_edge_i      (value_edge_i),
    .value_edge_valid_i(value_edge_valid_i),
    .elem_valid_o      (decode_elem_valid),
    .elem_o            (decode_elem),
    .elem_last_o       (decode_last),
    .outcome_valid_o   (outcome_valid),
    .outcome_status_o  (outcome_status),
    .outcome_offset_o  (outcome_offset),
    .in_flight_o       (in_flight)
  );

  // block sequencing
  assign start = (phase_q == PhaseIdle) && block_valid && bucket_push_ready && !flush;
  assign timeout_hit = timeout_i && (timeout_number_i == number_q) && !flush && !timed_out_q &&
                       ((phase_q == PhaseDecode) || ((phase_q == PhaseFinish) && !end_sent_q));
  assign halt = (phase_q != PhaseDecode) || flush || timeout_hit;

  // a fault found before the timeout keeps its code and offset
  assign keep_fault = (phase_q == PhaseDecode) ? (outcome_valid && outcome_status != StatusOk)
                                               : (end_status_q != StatusOk);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseIdle;
      end_status_q <= StatusNone;
      end_offset_q <= '0;
      timed_out_q <= 1'b0;
      end_sent_q <= 1'b0;
      lines_done_q <= 1'b0;
      verdict_done_q <= 1'b0;
    end else if (flush) begin
      phase_q <= PhaseIdle;
      timed_out_q <= 1'b0;
      end_sent_q <= 1'b0;
      lines_done_q <= 1'b0;
      verdict_done_q <= 1'b0;
    end else begin
      unique case (phase_q)
        PhaseIdle: begin
          if (start) begin
            phase_q <= PhaseDecode;
            timed_out_q <= 1'b0;
            end_sent_q <= 1'b0;
            lines_done_q <= 1'b0;
            verdict_done_q <= 1'b0;
          end
        end
        PhaseDecode: begin
          if (timeout_hit) begin
            phase_q <= PhaseFinish;
            timed_out_q <= 1'b1;
            end_status_q <= keep_fault ? outcome_status : StatusWatchdog;
            end_offset_q <= keep_fault ? outcome_offset : next_offset;
          end else if (outcome_valid) begin
            phase_q <= PhaseFinish;
            end_status_q <= outcome_status;
            end_offset_q <= outcome_offset;
          end
        end
        PhaseFinish: begin
          if (timeout_hit) begin
            timed_out_q <= 1'b1;
            if (!keep_fault) begin
              end_status_q <= StatusWatchdog;
              end_offset_q <= next_offset;
            end
          end
          if (end_push) begin
            end_sent_q <= 1'b1;
          end
          if (discard_pop && window_last) begin
            lines_done_q <= 1'b1;
          end
          if (verdict_pop) begin
            verdict_done_q <= 1'b1;
          end
          if (release_block) begin
            phase_q <= PhaseIdle;
          end
        end
        default: begin
          phase_q <= PhaseIdle;
        end
      endcase
    end
  end

  // block numbers, counted as blocks start, which is the order they were taken in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_number_q <= '0;
      number_q <= '0;
    end else if (restart_q) begin
      next_number_q <= '0;
      number_q <= '0;
    end else if (start) begin
      next_number_q <= next_number_q + 1'b1;
      number_q <= next_number_q;
    end
  end

  // payload skip of a timed-out block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_valid_q <= 1'b0;
      skip_pos_q   <= '0;
    end else begin
      skip_valid_q <= timeout_hit;
      if (timeout_hit) begin
        skip_pos_q <= number_q;
      end
    end
  end

  assign skip_valid_o = skip_valid_q;
  assign skip_o = '{pos: skip_pos_q};

  // drop the rest of the block's lines, then settle its verdict and end element
  assign discard_pop = (phase_q == PhaseFinish) && !flush && !lines_done_q && window_valid[0];
  assign end_push = (phase_q == PhaseFinish) && !flush && !end_sent_q && !timeout_hit &&
                    elem_push_ready && (timed_out_q || verdict_valid);
  assign verdict_pop = (phase_q == PhaseFinish) && !flush && !verdict_done_q && verdict_valid &&
                       (timed_out_q || end_push);
  assign release_block = end_sent_q && lines_done_q && verdict_done_q;
  assign block_pop = (phase_q == PhaseFinish) && release_block && !flush;

  always_comb begin
    end_elem = '0;
    end_elem.kind = ElemEnd;
    end_elem.status = end_status_q;
    end_elem.offset = end_offset_q;
    if (!timed_out_q && end_status_q == StatusOk && !verdict_ok) begin
      end_elem.status = StatusCrcMismatch;
      end_elem.offset = block.payload_length;
    end
  end

  // element queue
  assign elem_push = (decode_elem_valid && phase_q == PhaseDecode && !flush) || end_push;
  assign elem_push_data = end_push ? end_elem : decode_elem;
  assign push_last = end_push ? '0 : decode_last;

  always_comb begin
    push_body.kind = elem_push_data.kind;
    push_body.count = elem_push_data.count;
    push_body.value0 = elem_push_data.value0;
    push_body.value1 = elem_push_data.value1;
    push_body.slope_or_end = (elem_push_data.kind == ElemEnd) ?
        ValueWidth'({elem_push_data.status, elem_push_data.offset}) : elem_push_data.slope;
    push_body.crossing = elem_push_data.crossing;
    push_body.time_start = elem_push_data.time_start;
    push_body.step = elem_push_data.step;
    push_body.quality = elem_push_data.quality;
  end

  // The oldest element waits in a register, so the slice downstream sees flops and not the
  // queue's read multiplexer. A push into an empty queue fills a free head directly, which
  // keeps the queue's one cycle from push to output.
  assign elem_take = elem_valid_o && elem_ready_i;
  assign elem_head_free = !elem_head_valid_q || elem_take;
  assign elem_head_from_queue = elem_head_free && elem_queue_valid;
  assign elem_head_from_push = elem_head_free && !elem_queue_valid && elem_push;
  assign elem_queue_push = elem_push && !elem_head_from_push;

  mcs_fifo #(
    .data_t(elem_body_t),
    .Depth (ElemQueueDepth)
  ) u_elem_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush),
    .push_valid_i(elem_queue_push),
    .push_data_i (push_body),
    .push_ready_o(elem_push_ready),
    .pop_valid_o (elem_queue_valid),
    .pop_data_o  (elem_queue_head),
    .pop_ready_i (elem_head_from_queue),
    .level_o     (elem_queue_level)
  );

  // Last timestamps wait in a queue of their own beside the element queue and under the same
  // controls. Added to the element queue they would move it past the size kept in flops.
  mcs_fifo #(
    .data_t(logic [TimeWidth-1:0]),
    .Depth (ElemQueueDepth)
  ) u_last_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush),
    .push_valid_i(elem_queue_push),
    .push_data_i (push_last),
    .push_ready_o(last_push_ready),
    .pop_valid_o (last_queue_valid),
    .pop_data_o  (last_queue_head),
    .pop_ready_i (elem_head_from_queue),
    .level_o     (last_queue_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_head_valid_q <= 1'b0;
    end else if (flush) begin
      elem_head_valid_q <= 1'b0;
    end else if (elem_head_free) begin
      elem_head_valid_q <= elem_queue_valid || elem_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (elem_head_from_queue) begin
      elem_head_q <= elem_queue_head;
      elem_last_q <= last_queue_head;
    end else if (elem_head_from_push) begin
      elem_head_q <= push_body;
      elem_last_q <= push_last;
    end
  end

  assign elem_level = ElemLevelWidth'(elem_queue_level) + ElemLevelWidth'(elem_head_valid_q);

  // bucket fields of every block with queued elements, oldest first
  mcs_fifo #(
    .data_t(bucket_t),
    .Depth (BucketDepth)
  ) u_bucket_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush),
    .push_valid_i(start),
    .push_data_i ('{pos: block.bucket_pos, bucket_edge: block.bucket_edge}),
    .push_ready_o(bucket_push_ready),
    .pop_valid_o (bucket_valid),
    .pop_data_o  (bucket_head),
    .pop_ready_i (elem_take && elem_o.kind == ElemEnd),
    // verilator lint_off PINCONNECTEMPTY
    // the ready already tells when every entry is taken
    .level_o     ()
    // verilator lint_on PINCONNECTEMPTY
  );

  assign elem_end_info = end_info_t'(elem_head_q.slope_or_end[$bits(end_info_t)-1:0]);

  always_comb begin
    elem_o.kind = elem_head_q.kind;
    elem_o.count = elem_head_q.count;
    elem_o.value0 = elem_head_q.value0;
    elem_o.value1 = elem_head_q.value1;
    elem_o.crossing = elem_head_q.crossing;
    elem_o.time_start = elem_head_q.time_start;
    elem_o.step = elem_head_q.step;
    elem_o.quality = elem_head_q.quality;
    elem_o.bucket_pos = bucket_head.pos;
    elem_o.bucket_edge = bucket_head.bucket_edge;
    elem_o.in_window = '1;
    if (elem_head_q.kind == ElemEnd) begin
      elem_o.slope  = '0;
      elem_o.status = elem_end_info.status;
      elem_o.offset = elem_end_info.offset;
    end else begin
      elem_o.slope  = elem_head_q.slope_or_end;
      elem_o.status = StatusNone;
      elem_o.offset = '0;
    end
  end
  assign elem_valid_o = elem_head_valid_q && !flush;
  assign elem_last_o = elem_last_q;
  assign busy_o = block_valid && !flush;
  assign block_start_o = start;
  assign block_number_o = next_number_q;

  // the decoding block needs a beat that has not reached the lane, which in bit-stream
  // mode is once the bit decoder has taken every byte the window holds
  assign starved_o = (phase_q != PhaseIdle) && !flush && !lines_done_q && !window_last_held &&
                     window_empty && !window_valid[1] &&
                     ((phase_q == PhaseDecode && (!xor_active || xor_waiting)) ||
                      !window_valid[0]);

  assign unused_fields = ^{job_i, block.index, block.status, block.seq, block.payload_addr,
                           block.block_crc, block.header_state, elem_push_data.bucket_pos,
                           elem_push_data.bucket_edge, elem_push_data.in_window};

  // handshakes and queue invariants
  elem_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_o && !elem_ready_i && !flush |=> flush || (elem_valid_o && $stable(
    elem_o
  ) && $stable(
    elem_last_o
  )));

  // the queue rebuilds the status and offset of every element that is not an end
  sample_elem_plain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_push && elem_push_data.kind != ElemEnd |-> elem_push_data.status == StatusNone &&
    elem_push_data.offset == '0);

  end_elem_plain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_push && elem_push_data.kind == ElemEnd |-> elem_push_data.slope == '0 &&
    !elem_push_data.crossing);

  elem_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) elem_push |-> elem_push_ready);

  last_queue_beside_elem_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    last_queue_valid == elem_queue_valid && last_queue_level == elem_queue_level &&
    last_push_ready == elem_push_ready);

  elem_queue_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) elem_queue_valid |-> elem_head_valid_q);

  elem_level_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) elem_level <= ElemLevelWidth'(ElemDepth));

  one_group_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(parse_group_valid && xor_group_valid));

  bit_pops_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xor_pop |-> !parse_pop && !discard_pop);

  one_elem_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(decode_elem_valid && end_push));

  verdict_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    verdict_valid_i && !flush |-> verdict_push_ready);

  block_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_valid_i && !block_ready_o |=> block_valid_i && $stable(
    block_i
  ));

  verdicts_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    verdict_level <= VerdictLevelWidth'(block_level) + VerdictLevelWidth'(1));

  value_int_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i || restart_q)
    phase_q != PhaseIdle || !window_empty |-> value_int_q == job_i.value_int);

  // the range check reads the value edges unregistered, so they must hold while a block decodes
  value_edges_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    phase_q != PhaseIdle ##1 phase_q != PhaseIdle |-> $stable(
    value_edge_i
  ) && $stable(
    value_edge_valid_i
  ));

  decode_needs_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_q != PhaseIdle |-> block_valid);

  elem_has_bucket :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_o |-> bucket_valid && (elem_o.bucket_pos == bucket_head.pos) &&
    (elem_o.bucket_edge == bucket_head.bucket_edge));

  timeout_is_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_hit |-> busy_o && !timed_out_q);

  // fillers only follow a skip, and the lane has ended that block before it sends the skip
  no_filler_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    parse_issue |-> !window_filler[0] && (window_last || !window_filler[1]));

  no_filler_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xor_group_valid |-> !$past(
    window_filler[0]
  ));

`ifndef SYNTHESIS
  logic [WideWidth-1:0] last_exact;

  // last timestamp from the element's own fields, wide enough that nothing wraps
  assign last_exact = WideWidth'(elem_o.time_start) +
                      WideWidth'(elem_o.count - 1'b1) * WideWidth'(elem_o.step);

  // the time order check faults an element before its last sample can pass 2^64 - 1
  last_fits_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_o && elem_o.kind != ElemEnd |-> elem_o.count != '0 &&
    last_exact[WideWidth-1:TimeWidth] == '0);

  last_exact_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elem_valid_o |-> elem_last_o == ((elem_o.kind == ElemEnd) ? '0 : last_exact[TimeWidth-1:0]));
`endif

endmodule
