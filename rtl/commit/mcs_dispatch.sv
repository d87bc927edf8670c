module mcs_dispatch
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg,
  localparam int unsigned Lanes = Cfg.lanes,
  localparam int unsigned QueueLevelWidth = 8
) (
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  // only the bucket and join fields of the job are used
  // verilator lint_off UNUSEDSIGNAL
  input  job_t                                                job_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                                job_start_i,
  input  logic                                                abort_i,
  input  logic                                                cand_valid_i,
  input  block_t                                              cand_i,
  output logic                                                cand_ready_o,
  output logic         [      Lanes-1:0]                      lane_valid_o,
  output block_t       [      Lanes-1:0]                      lane_block_o,
  input  logic         [      Lanes-1:0]                      lane_ready_i,
  output logic         [      Lanes-1:0]                      integ_valid_o,
  input  logic         [      Lanes-1:0]                      integ_ready_i,
  output logic         [      Lanes-1:0]                      pay_valid_o,
  output payload_cmd_t [      Lanes-1:0]                      pay_o,
  input  logic         [      Lanes-1:0]                      pay_ready_i,
  output logic         [      Lanes-1:0]                      win_valid_o,
  output window_cmd_t  [      Lanes-1:0]                      win_o,
  input  logic         [      Lanes-1:0]                      win_ready_i,
  output logic                                                order_valid_o,
  output order_t                                              order_o,
  input  logic                                                order_ready_i,
  input  logic                                                credit_valid_i,
  input  logic         [LaneIdWidth-1:0]                      credit_lane_i,
  input  logic         [      Lanes-1:0][QueueLevelWidth-1:0] queue_level_i,
  output logic                                                idle_o
);

  // one credit per block a lane can hold, returned when the block commits
  localparam int unsigned CreditWidth = $clog2(Cfg.lane_blocks + 1);
  localparam logic [CreditWidth-1:0] LaneCredits = CreditWidth'(Cfg.lane_blocks);
  // a payload length per credit, in a ring whose index wraps by itself
  localparam int unsigned LengthIndexWidth = (Cfg.lane_blocks > 1) ? $clog2(Cfg.lane_blocks) : 1;
  localparam int unsigned LengthSlots = 2 ** LengthIndexWidth;
  // the payload bytes of every block a lane holds, each at most MaxPayloadBytes
  localparam int unsigned MaxPayloadBytes = 65536;
  localparam int unsigned BytesWidth = $clog2(Cfg.lane_blocks * MaxPayloadBytes + 1);
  localparam int unsigned KeyWidth = BytesWidth + QueueLevelWidth;
  localparam int unsigned EdgeWidth = BucketEdgeWidth;
  localparam logic [EdgeWidth-1:0] TimeEnd = {1'b1, {TimeWidth{1'b0}}};
  // short segments, because a step also selects among three bounds in the same cycle
  localparam int unsigned WalkSegment = 16;
  localparam int unsigned OrderLevelWidth = $clog2(Cfg.blocks_in_flight + 1);
  // Candidates of a join wait here, so that the scanner's header reads run ahead while every
  // lane is full. Blocks that the window walk prunes then leave at once when credits return.
  localparam int unsigned JoinQueueDepth = 8;

  typedef logic [LaneIdWidth-1:0] lane_id_t;

  // a queued candidate without the fields that launch sets, which keeps the queue in flops
  typedef struct packed {
    logic [BlockIndexWidth-1:0] index;
    status_e status;
    logic [TimeWidth-1:0] base_time;
    logic [SampleCountWidth-1:0] sample_count;
    logic [ValueWidth-1:0] min_value;
    logic [ValueWidth-1:0] max_value;
    logic [QualityWidth-1:0] quality_low;
    logic [QualityWidth-1:0] quality_high;
    logic [AddrWidth-1:0] payload_addr;
    logic [PayloadLengthWidth-1:0] payload_length;
    logic [CrcWidth-1:0] block_crc;
    logic [CrcWidth-1:0] header_state;
    logic next_valid;
    logic next_trusted;
    logic [TimeWidth-1:0] next_base;
    logic [JoinWindowIndexWidth-1:0] first_window;
    logic [JoinWindowIndexWidth-1:0] window_count;
  } queued_t;

  // candidate stage
  logic hold_valid_q;
  block_t hold_q;
  logic hold_final;
  logic cand_take;
  logic hold_load;
  block_t hold_next;
  logic launch;
  logic direct;
  logic order_push;
  logic order_push_ready;
  order_t order_entry;
  logic [SeqWidth-1:0] seq_q;

  // lane choice
  logic [CreditWidth-1:0] credit_q[Lanes];
  logic [BytesWidth-1:0] bytes_q[Lanes];
  logic [PayloadLengthWidth-1:0] length_q[Lanes][LengthSlots];
  logic [LengthIndexWidth-1:0] length_write_q[Lanes];
  logic [LengthIndexWidth-1:0] length_read_q[Lanes];
  logic [Lanes-1:0] eligible;
  logic [Lanes-1:0] winner;
  logic [KeyWidth-1:0] key[Lanes];
  lane_id_t choice_q;
  logic choice_valid_q;
  logic added_valid_q;
  lane_id_t added_lane_q;
  logic [PayloadLengthWidth-1:0] added_length_q;
  logic returned_valid_q;
  lane_id_t returned_lane_q;
  lane_id_t winner_id;

  // offer stage
  typedef struct packed {
    logic lane;
    logic integ;
    logic pay;
    logic win;
  } offer_pending_t;

  offer_pending_t pending_q;
  lane_id_t offer_lane_q;
  block_t offer_q;
  window_cmd_t offer_win_q;
  logic offer_busy;
  logic lane_take;
  logic integ_take;
  logic pay_take;
  logic win_take;

  // a phase of a join job, whose blocks also fetch their windows
  logic join_q;
  logic queue_on_q;
  logic queue_valid;
  queued_t queue_entry;
  queued_t queue_head;
  block_t queue_block;
  logic [$clog2(JoinQueueDepth + 1)-1:0] queue_level;
  logic queue_ready;
  logic hold_free;
  logic [AddrWidth-1:0] join_base_q;
  logic [AddrWidth-1:0] window_addr;

  logic [OrderLevelWidth-1:0] order_level;

  // bucket cursor
  logic buckets_on_q;
  logic [BucketCountWidth-1:0] bucket_count_q;
  logic [TimeWidth-1:0] width_q;
  logic [EdgeWidth-1:0] width_negated_q;
  logic [BucketCountWidth-1:0] position_q;
  logic [EdgeWidth-1:0] low_q;
  logic [EdgeWidth-1:0] high_q;
  logic settled_q;
  logic walk_block;
  logic [EdgeWidth-1:0] base_wide;
  logic step_forward;
  logic step_back;
  logic [EdgeWidth-1:0] high_ahead;
  logic [EdgeWidth-1:0] low_behind;
  logic [EdgeWidth-1:0] high_forward;
  logic [EdgeWidth-1:0] low_back;
  logic [EdgeWidth-1:0] width_negated;

  assign hold_final = (hold_q.status != StatusNone) || abort_i;

  assign offer_busy = pending_q.lane || pending_q.integ || pending_q.pay || pending_q.win;

  assign launch = hold_valid_q && !hold_final && settled_q && choice_valid_q && !offer_busy &&
                  order_push_ready;
  assign direct = hold_valid_q && hold_final && order_push_ready;
  assign order_push = launch || direct;

  // under abort the join walk still hands over the candidates it holds, as aborted
  assign hold_free = !hold_valid_q || order_push;
  assign cand_ready_o = (!abort_i || join_q) && !job_start_i
                        && (queue_on_q ? queue_ready : hold_free);
  assign cand_take = cand_valid_i && cand_ready_o;

  // A candidate taken into the queue always gets its entry in the order queue, aborted or not,
  // so the queue keeps draining under abort.
  always_comb begin
    queue_entry = '{
        index: cand_i.index,
        status: cand_i.status,
        base_time: cand_i.base_time,
        sample_count: cand_i.sample_count,
        min_value: cand_i.min_value,
        max_value: cand_i.max_value,
        quality_low: cand_i.quality_low,
        quality_high: cand_i.quality_high,
        payload_addr: cand_i.payload_addr,
        payload_length: cand_i.payload_length,
        block_crc: cand_i.block_crc,
        header_state: cand_i.header_state,
        next_valid: cand_i.next_valid,
        next_trusted: cand_i.next_trusted,
        next_base: cand_i.next_base,
        first_window: cand_i.first_window,
        window_count: cand_i.window_count
    };

    queue_block = '0;
    queue_block.index = queue_head.index;
    queue_block.status = queue_head.status;
    queue_block.base_time = queue_head.base_time;
    queue_block.sample_count = queue_head.sample_count;
    queue_block.min_value = queue_head.min_value;
    queue_block.max_value = queue_head.max_value;
    queue_block.quality_low = queue_head.quality_low;
    queue_block.quality_high = queue_head.quality_high;
    queue_block.payload_addr = queue_head.payload_addr;
    queue_block.payload_length = queue_head.payload_length;
    queue_block.block_crc = queue_head.block_crc;
    queue_block.header_state = queue_head.header_state;
    queue_block.next_valid = queue_head.next_valid;
    queue_block.next_trusted = queue_head.next_trusted;
    queue_block.next_base = queue_head.next_base;
    queue_block.first_window = queue_head.first_window;
    queue_block.window_count = queue_head.window_count;
  end

  mcs_fifo #(
    .data_t(queued_t),
    .Depth (JoinQueueDepth)
  ) u_join_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (job_start_i),
    .push_valid_i(cand_take && queue_on_q),
    .push_data_i (queue_entry),
    .push_ready_o(queue_ready),
    .pop_valid_o (queue_valid),
    .pop_data_o  (queue_head),
    .pop_ready_i (hold_load && queue_on_q),
    .level_o     (queue_level)
  );

  assign hold_load = !job_start_i && hold_free && (queue_on_q ? queue_valid : cand_take);
  assign hold_next = queue_on_q ? queue_block : cand_i;

  always_comb begin
    order_entry = '0;
    order_entry.seq = seq_q;
    order_entry.lane = launch ? choice_q : '0;
    order_entry.index = hold_q.index;
    order_entry.status = hold_q.status;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      seq_q <= '0;
    end else if (job_start_i) begin
      hold_valid_q <= 1'b0;
      seq_q <= '0;
    end else begin
      if (hold_load) begin
        hold_valid_q <= 1'b1;
      end else if (order_push) begin
        hold_valid_q <= 1'b0;
      end

      if (order_push) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_load) begin
      hold_q <= hold_next;
    end
  end

  // bucket walk, one position per cycle in either direction
  assign walk_block = hold_valid_q && (hold_q.status == StatusNone) && buckets_on_q;
  assign base_wide = EdgeWidth'(hold_q.base_time);
  assign step_forward = walk_block && (base_wide >= high_q) && (position_q <= bucket_count_q);
  assign step_back = walk_block && (base_wide < low_q) && (position_q != '0);

  mcs_carry_select #(
    .Width  (EdgeWidth),
    .Segment(WalkSegment)
  ) u_high_add (
    .a_i  (high_q),
    .b_i  (EdgeWidth'(width_q)),
    .sum_o(high_ahead)
  );

  mcs_carry_select #(
    .Width  (EdgeWidth),
    .Segment(WalkSegment)
  ) u_low_sub (
    .a_i  (low_q),
    .b_i  (width_negated_q),
    .sum_o(low_behind)
  );

  mcs_carry_select #(
    .Width  (EdgeWidth),
    .Segment(WalkSegment)
  ) u_width_negate (
    .a_i  (~EdgeWidth'(width_q)),
    .b_i  (EdgeWidth'(1)),
    .sum_o(width_negated)
  );

  // a forward step starts below 2^64, so the sum fits and bit 64 flags the hold
  assign high_forward = (position_q == bucket_count_q || high_ahead[TimeWidth]) ? TimeEnd :
                        high_ahead;
  assign low_back = (position_q == BucketCountWidth'(1)) ? '0 : low_behind;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buckets_on_q <= 1'b0;
      bucket_count_q <= '0;
      width_q <= '0;
      width_negated_q <= '0;
      position_q <= '0;
      low_q <= '0;
      high_q <= '0;
      settled_q <= 1'b0;
    end else if (job_start_i) begin
      buckets_on_q <= (job_i.bucket_count != '0);
      bucket_count_q <= job_i.bucket_count;
      width_q <= job_i.bucket_width;
      position_q <= '0;
      low_q <= '0;
      high_q <= EdgeWidth'(job_i.bucket_origin);
      settled_q <= 1'b0;
    end else begin
      // negated a cycle after the job starts, before any block can step back
      width_negated_q <= width_negated;

      if (step_forward) begin
        position_q <= position_q + 1'b1;
        low_q <= high_q;
        high_q <= high_forward;
      end else if (step_back) begin
        position_q <= position_q - 1'b1;
        low_q <= low_back;
        high_q <= low_q;
      end

      // launch waits a cycle for the compare, which keeps it off the launch path
      settled_q <= hold_valid_q && !hold_load && !order_push && !step_forward && !step_back;
    end
  end

  // lane choice, registered
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      eligible[lane] = (credit_q[lane] != '0);
      key[lane] = {bytes_q[lane], queue_level_i[lane]};
    end

    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      winner[lane] = eligible[lane];
      for (int unsigned other = 0; other < Lanes; other++) begin
        if (other != lane && eligible[other]) begin
          if (key[other] < key[lane] || (key[other] == key[lane] && other < lane)) begin
            winner[lane] = 1'b0;
          end
        end
      end
    end

    winner_id = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (winner[lane]) begin
        winner_id = lane_id_t'(lane);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choice_q <= '0;
      choice_valid_q <= 1'b0;
      added_valid_q <= 1'b0;
      added_lane_q <= '0;
      returned_valid_q <= 1'b0;
      returned_lane_q <= '0;
    end else if (job_start_i) begin
      choice_q <= '0;
      choice_valid_q <= 1'b0;
      added_valid_q <= 1'b0;
      returned_valid_q <= 1'b0;
    end else begin
      // credits are applied a cycle after they arrive to keep the input off the byte adders
      returned_valid_q <= credit_valid_i;
      returned_lane_q <= credit_lane_i;
      choice_q <= winner_id;
      // a launch changes the credits at once and the byte count a cycle later, so the
      // two choices computed meanwhile are stale
      choice_valid_q <= (|eligible) && !launch && !added_valid_q;
      added_valid_q <= launch;
      added_lane_q <= choice_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch) begin
      added_length_q <= hold_q.payload_length;
    end
  end

  // credits and outstanding payload bytes
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_credit
    logic give;
    logic add;
    logic take_back;
    logic [BytesWidth-1:0] with_add;
    logic [BytesWidth-1:0] with_take;

    assign give = launch && (choice_q == lane_id_t'(lane));
    assign add = added_valid_q && (added_lane_q == lane_id_t'(lane));
    assign take_back = returned_valid_q && (returned_lane_q == lane_id_t'(lane));

    // both results are formed from registers so the late credit input only selects
    assign with_add = bytes_q[lane] + (add ? BytesWidth'(added_length_q) : '0);
    assign with_take = with_add - BytesWidth'(length_q[lane][length_read_q[lane]]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[lane] <= LaneCredits;
        bytes_q[lane]  <= '0;
      end else if (job_start_i) begin
        credit_q[lane] <= LaneCredits;
        bytes_q[lane]  <= '0;
      end else begin
        credit_q[lane] <= credit_q[lane] - CreditWidth'(give) + CreditWidth'(take_back);
        bytes_q[lane]  <= take_back ? with_take : with_add;
      end
    end

    // payload lengths of the blocks a lane holds, oldest at the read pointer
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        length_write_q[lane] <= '0;
        length_read_q[lane]  <= '0;
      end else if (job_start_i) begin
        length_write_q[lane] <= '0;
        length_read_q[lane]  <= '0;
      end else begin
        if (give) begin
          length_write_q[lane] <= length_write_q[lane] + 1'b1;
        end
        if (take_back) begin
          length_read_q[lane] <= length_read_q[lane] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (give) begin
        length_q[lane][length_write_q[lane]] <= hold_q.payload_length;
      end
    end
  end

  // offer stage
  assign lane_take  = pending_q.lane && lane_ready_i[offer_lane_q];
  assign integ_take = pending_q.integ && integ_ready_i[offer_lane_q];
  assign pay_take   = pending_q.pay && pay_ready_i[offer_lane_q];
  assign win_take   = pending_q.win && win_ready_i[offer_lane_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_q <= 1'b0;
      queue_on_q <= 1'b0;
    end else if (job_start_i) begin
      join_q <= job_i.join_job && !job_i.join_phase_b && !job_i.abort_at_start;
      queue_on_q <= job_i.join_job;
    end
  end

  // window address from registers only, in the same kind of adder as the bucket bounds
  always_ff @(posedge clk_i) begin
    if (job_start_i) begin
      join_base_q <= job_i.join_base;
    end
  end

  mcs_carry_select #(
    .Width  (AddrWidth),
    .Segment(WalkSegment)
  ) u_window_addr (
    .a_i  (join_base_q),
    .b_i  (AddrWidth'({hold_q.first_window, 4'd0})),
    .sum_o(window_addr)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      offer_lane_q <= '0;
    end else if (job_start_i || abort_i) begin
      // units behind the ports discard their input under abort
      pending_q <= '0;
    end else if (launch) begin
      pending_q <= '{
        lane: 1'b1,
        integ: 1'b1,
        pay: 1'b1,
        win: join_q && (hold_q.window_count != '0)
      };
      offer_lane_q <= choice_q;
    end else begin
      if (lane_take) begin
        pending_q.lane <= 1'b0;
      end
      if (integ_take) begin
        pending_q.integ <= 1'b0;
      end
      if (pay_take) begin
        pending_q.pay <= 1'b0;
      end
      if (win_take) begin
        pending_q.win <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch) begin
      offer_win_q <= '{addr: window_addr, count: hold_q.window_count};
      offer_q <= hold_q;
      offer_q.seq <= seq_q;
      if (buckets_on_q) begin
        offer_q.bucket_pos  <= position_q;
        offer_q.bucket_edge <= high_q;
      end else begin
        offer_q.bucket_pos  <= BucketCountWidth'(1);
        offer_q.bucket_edge <= TimeEnd;
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_valid_o[lane] = pending_q.lane && (offer_lane_q == lane_id_t'(lane));
      integ_valid_o[lane] = pending_q.integ && (offer_lane_q == lane_id_t'(lane));
      pay_valid_o[lane] = pending_q.pay && (offer_lane_q == lane_id_t'(lane));
      win_valid_o[lane] = pending_q.win && (offer_lane_q == lane_id_t'(lane));
      win_o[lane] = offer_win_q;
      lane_block_o[lane] = offer_q;
      pay_o[lane].addr = offer_q.payload_addr;
      pay_o[lane].length = offer_q.payload_length;
    end
  end

  // dispatch-order queue
  mcs_fifo #(
    .data_t(order_t),
    .Depth (Cfg.blocks_in_flight)
  ) u_order_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (job_start_i),
    .push_valid_i(order_push),
    .push_data_i (order_entry),
    .push_ready_o(order_push_ready),
    .pop_valid_o (order_valid_o),
    .pop_data_o  (order_o),
    .pop_ready_i (order_ready_i),
    .level_o     (order_level)
  );

  assign idle_o = !hold_valid_q && !offer_busy && (queue_level == '0);

  // assertions
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_check
    // a lane is chosen only with a credit left
    credit_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch && choice_q == lane_id_t'(lane) |-> credit_q[lane] != '0);

    bytes_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(bytes_q[lane]) <= Cfg.lane_blocks * MaxPayloadBytes);

    lane_offer_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i)
      lane_valid_o[lane] && !lane_ready_i[lane] |=> lane_valid_o[lane]);

    integ_offer_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i)
      integ_valid_o[lane] && !integ_ready_i[lane] |=> integ_valid_o[lane]);

    pay_offer_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i)
      pay_valid_o[lane] && !pay_ready_i[lane] |=> pay_valid_o[lane]);

    win_offer_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i)
      win_valid_o[lane] && !win_ready_i[lane] |=> win_valid_o[lane] && $stable(
      win_o[lane]
    ));
  end

  credit_return_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    returned_valid_q |-> credit_q[returned_lane_q] != LaneCredits);

  credit_lane_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_valid_i |-> 32'(credit_lane_i) < Lanes);

  no_launch_over_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch |-> !offer_busy);

  launch_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch |-> credit_q[choice_q] != '0);

  in_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(order_level) <= Cfg.blocks_in_flight);

  no_candidate_under_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i && !join_q |-> !cand_ready_o);

  queue_only_in_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !queue_on_q |-> queue_level == '0);

  // window commands only in the a phase, for a block with windows, beside its payload command
  window_command_in_a_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_q.win |-> join_q && offer_q.status == StatusNone && offer_q.window_count != '0);

  window_command_with_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    launch |=> pending_q.win == (join_q && offer_q.window_count != '0));

  // bucket cursor
  position_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(position_q) <= 32'(bucket_count_q) + 1);

  bounds_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) low_q <= high_q && high_q <= TimeEnd);

  low_below_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) low_q < TimeEnd);

  end_position_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    buckets_on_q && 32'(position_q) == 32'(bucket_count_q) + 1 |-> high_q == TimeEnd);

  origin_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    position_q == '0 |-> low_q == '0);

  one_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(step_forward && step_back));

  no_walk_without_buckets :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !buckets_on_q |-> position_q == '0 && !step_forward && !step_back);

  launch_in_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    launch && buckets_on_q |->
      (base_wide >= low_q || position_q == '0) &&
      (base_wide < high_q || 32'(position_q) == 32'(bucket_count_q) + 1));

  offer_position_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_q.lane |->
      32'(offer_q.bucket_pos) <= 32'(bucket_count_q) + 1 && offer_q.bucket_edge <= TimeEnd &&
      (32'(offer_q.bucket_pos) <= 32'(bucket_count_q) || offer_q.bucket_edge == TimeEnd));

endmodule
