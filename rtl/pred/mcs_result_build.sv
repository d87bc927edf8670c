module mcs_result_build
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  // only the join phase and the as-of limit are read
  // verilator lint_off UNUSEDSIGNAL
  input  job_t       job_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic       job_start_i,
  input  logic       abort_i,
  input  logic       block_take_i,
  // only the next block's base and its flags are read
  // verilator lint_off UNUSEDSIGNAL
  input  block_t     block_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic       in_valid_i,
  input  span_word_t in_i,
  output logic       in_ready_o,
  output logic       rec_valid_o,
  output record_t    rec_o,
  input  logic       rec_ready_i
);

  localparam int unsigned Pieces = 2;
  localparam int unsigned IntervalCountWidth = SampleCountWidth + 1;
  localparam int unsigned NextDepth = Cfg.lane_blocks;
  localparam logic [1:0] HoldReady = 2'd2;

  typedef struct packed {
    logic valid;
    logic match;
    logic recovery;
    logic [TimeWidth-1:0] start;
    logic [TimeWidth-1:0] stop;
    logic [SampleCountWidth-1:0] count;
  } span_t;

  typedef struct packed {
    logic trusted;
    logic [TimeWidth-1:0] cap;
  } next_t;

  logic flush;
  logic take;
  logic f_ready;
  logic f_done;
  logic rec_free;
  logic rec_load;

  // stage f: interval state
  logic f_valid_q;
  logic f_block_end_q;
  span_t [Pieces-1:0] f_piece_q;

  logic open_q;
  logic open_recovery_q;
  logic [TimeWidth-1:0] open_start_q;
  logic [TimeWidth-1:0] open_stop_q;
  logic [IntervalCountWidth-1:0] open_count_q;
  logic open_at_first_q;
  logic started_q;

  logic walk_open;
  logic walk_recovery;
  logic [TimeWidth-1:0] walk_start;
  logic [TimeWidth-1:0] walk_stop;
  logic [IntervalCountWidth-1:0] walk_count;
  logic walk_at_first;
  logic walk_started;
  logic walk_closed;
  logic [1:0] walk_closes;
  record_t [Pieces-1:0] walk_record;
  logic second_q;

  logic rec_valid_q;
  record_t rec_q;
  record_t rec_next;

  // as-of hold of the open interval, b phase only
  logic phase_b_q;
  logic [TimeWidth-1:0] limit_q;
  logic next_push;
  next_t next_entry;
  logic next_ready;
  logic next_valid;
  next_t next_head;
  logic next_pop;
  logic open_moves;
  logic [TimeWidth:0] limit_sum;
  logic [TimeWidth-1:0] hold_sum_q;
  logic [TimeWidth-1:0] hold_end_q;
  logic [1:0] hold_age_q;
  logic hold_ready;
  logic [TimeWidth-1:0] last_end;

  // handshakes
  assign flush = abort_i || job_start_i;
  assign rec_free = !rec_valid_q || rec_ready_i;
  assign f_ready = !f_valid_q || f_done;
  assign in_ready_o = f_ready;
  assign take = in_valid_i && in_ready_o && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_valid_q <= 1'b0;
    end else if (flush) begin
      f_valid_q <= 1'b0;
    end else if (f_ready) begin
      f_valid_q <= take;
    end
  end

  // piece end times
  always_ff @(posedge clk_i) begin
    if (f_ready) begin
      f_block_end_q <= in_i.word.block_end;
      for (int unsigned i = 0; i < Pieces; i++) begin
        f_piece_q[i].valid <= in_i.word.piece[i].valid;
        f_piece_q[i].match <= in_i.word.piece[i].match;
        f_piece_q[i].recovery <= in_i.word.piece[i].recovery;
        f_piece_q[i].start <= in_i.word.piece[i].time_start;
        f_piece_q[i].count <= in_i.word.piece[i].count;
      end
      f_piece_q[0].stop <= in_i.stop0;
      f_piece_q[1].stop <= in_i.stop1;
    end
  end

  // join pieces in time order, a piece of another class closing the open interval
  always_comb begin
    walk_open = open_q;
    walk_recovery = open_recovery_q;
    walk_start = open_start_q;
    walk_stop = open_stop_q;
    walk_count = open_count_q;
    walk_at_first = open_at_first_q;
    walk_started = started_q;
    walk_closed = 1'b0;
    walk_closes = '0;
    walk_record = '0;
    for (int unsigned i = 0; i < Pieces; i++) begin
      if (f_piece_q[i].valid) begin
        if (walk_open && (!(f_piece_q[i].match || f_piece_q[i].recovery) ||
                          (f_piece_q[i].recovery != walk_recovery))) begin
          walk_record[walk_closes[0]].kind = RecordInterval;
          walk_record[walk_closes[0]].start_time = walk_start;
          walk_record[walk_closes[0]].end_time = walk_stop;
          walk_record[walk_closes[0]].count = walk_count;
          walk_record[walk_closes[0]].at_first = walk_at_first;
          walk_record[walk_closes[0]].at_last = 1'b0;
          walk_record[walk_closes[0]].recovery = walk_recovery;
          walk_closed = 1'b1;
          walk_closes = walk_closes + 1'b1;
          walk_open = 1'b0;
        end
        if (f_piece_q[i].match || f_piece_q[i].recovery) begin
          if (!walk_open) begin
            walk_open = 1'b1;
            walk_recovery = f_piece_q[i].recovery;
            walk_start = f_piece_q[i].start;
            walk_count = '0;
            walk_at_first = !walk_started;
          end
          walk_count = walk_count + IntervalCountWidth'(f_piece_q[i].count);
          walk_stop  = f_piece_q[i].stop;
        end
        walk_started = 1'b1;
      end
    end
  end

  // A word that closes two intervals sends the first record, holds its input and sends the
  // second in the next cycle. A block end closes the open interval first, then sends its own
  // record.
  always_comb begin
    f_done   = 1'b0;
    rec_load = 1'b0;
    rec_next = '0;
    if (f_valid_q) begin
      if (!f_block_end_q) begin
        if (walk_closes == 2'd2 && !second_q) begin
          rec_load = rec_free;
          rec_next = walk_record[0];
        end else begin
          f_done   = !walk_closed || rec_free;
          rec_load = walk_closed && rec_free;
          rec_next = second_q ? walk_record[1] : walk_record[0];
        end
      end else if (open_q) begin
        rec_load = rec_free && hold_ready;
        rec_next.kind = RecordInterval;
        rec_next.start_time = open_start_q;
        rec_next.end_time = last_end;
        rec_next.count = open_count_q;
        rec_next.at_first = open_at_first_q;
        rec_next.at_last = 1'b1;
        rec_next.recovery = open_recovery_q;
      end else begin
        f_done = rec_free;
        rec_load = rec_free;
        rec_next.kind = RecordBlockEnd;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else if (flush || f_done) begin
      second_q <= 1'b0;
    end else if (rec_load && !f_block_end_q) begin
      second_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      open_recovery_q <= 1'b0;
      open_at_first_q <= 1'b0;
      started_q <= 1'b0;
      open_count_q <= '0;
    end else if (flush) begin
      open_q <= 1'b0;
      open_recovery_q <= 1'b0;
      open_at_first_q <= 1'b0;
      started_q <= 1'b0;
      open_count_q <= '0;
    end else if (f_valid_q) begin
      if (!f_block_end_q) begin
        if (f_done) begin
          open_q <= walk_open;
          open_recovery_q <= walk_recovery;
          open_at_first_q <= walk_at_first;
          started_q <= walk_started;
          open_count_q <= walk_count;
        end
      end else if (rec_load) begin
        open_q <= 1'b0;
        if (f_done) begin
          started_q <= 1'b0;
        end
      end
    end
  end

  assign open_moves = f_valid_q && !f_block_end_q && f_done;

  always_ff @(posedge clk_i) begin
    if (open_moves) begin
      open_start_q <= walk_start;
      open_stop_q  <= walk_stop;
    end
  end

  // job copies, loaded while the stage is empty so that synthesis keeps one per lane
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_b_q <= 1'b0;
    end else if (!f_valid_q) begin
      phase_b_q <= job_i.join_phase_b;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!f_valid_q) begin
      limit_q <= job_i.asof_limit;
    end
  end

  // bounds of every block the lane holds, oldest first
  assign next_push = block_take_i && phase_b_q && !flush;
  assign next_entry = '{
      trusted: block_i.next_trusted,
      cap: block_i.next_valid ? block_i.next_base : '1
    };
  assign next_pop = phase_b_q && rec_load && (rec_next.kind == RecordBlockEnd);

  mcs_fifo #(
    .data_t(next_t),
    .Depth (NextDepth)
  ) u_next_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush),
    .push_valid_i(next_push),
    .push_data_i (next_entry),
    .push_ready_o(next_ready),
    .pop_valid_o (next_valid),
    .pop_data_o  (next_head),
    .pop_ready_i (next_pop),
    // verilator lint_off PINCONNECTEMPTY
    // the dispatcher's credits bound the blocks a lane holds
    .level_o     ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // The hold end of the open interval follows its end over two registers, the saturated sum
  // and then the lower of that and the next base. The age counts the cycles since the end
  // moved, and a block end in the b phase waits until both registers are current. The head
  // of the bounds moves only at a block end, before the next block's interval opens.
  assign limit_sum = {1'b0, open_stop_q} + {1'b0, limit_q};

  always_ff @(posedge clk_i) begin
    hold_sum_q <= limit_sum[TimeWidth] ? '1 : limit_sum[TimeWidth-1:0];
    hold_end_q <= (hold_sum_q < next_head.cap) ? hold_sum_q : next_head.cap;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_age_q <= '0;
    end else if (flush || open_moves) begin
      hold_age_q <= '0;
    end else if (hold_age_q != HoldReady) begin
      hold_age_q <= hold_age_q + 1'b1;
    end
  end

  assign hold_ready = !phase_b_q || (hold_age_q == HoldReady);
  assign last_end   = (phase_b_q && next_head.trusted) ? hold_end_q : open_stop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else if (flush) begin
      rec_valid_q <= 1'b0;
    end else if (rec_free) begin
      rec_valid_q <= rec_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_load) begin
      rec_q <= rec_next;
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;

  rec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
    rec_o
  ));

  one_close_per_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_valid_q && !job_i.pattern_job |-> walk_closes <= 2'd1);

  second_close_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    second_q |-> f_valid_q && !f_block_end_q && walk_closes == 2'd2);

  first_close_holds_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_valid_q && !f_block_end_q && walk_closes == 2'd2 && !second_q |-> !in_ready_o);

  // classes
  for (genvar i = 0; i < Pieces; i++) begin : g_class
    piece_class_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_i.word.piece[i].valid |->
          !(in_i.word.piece[i].match && in_i.word.piece[i].recovery));

    no_recovery_outside_patterns :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
      in_valid_i && in_i.word.piece[i].valid && !job_i.pattern_job |-> !in_i.word.piece[i].recovery);
  end

  no_recovery_record_outside_patterns :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    rec_valid_o && rec_o.kind == RecordInterval && !job_i.pattern_job |-> !rec_o.recovery);

  // class of the last piece that had one, kept apart from the walk
  logic check_class_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_class_q <= 1'b0;
    end else if (f_valid_q && f_done && !f_block_end_q) begin
      for (int unsigned i = 0; i < Pieces; i++) begin
        if (f_piece_q[i].valid && (f_piece_q[i].match || f_piece_q[i].recovery)) begin
          check_class_q <= f_piece_q[i].recovery;
        end
      end
    end
  end

  first_close_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    f_valid_q && !f_block_end_q && walk_closed |->
        walk_record[0].recovery == (open_q ? check_class_q : f_piece_q[0].recovery));

  end_close_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    rec_load && f_block_end_q && rec_next.kind == RecordInterval |-> rec_next.recovery == check_class_q);

  second_close_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_valid_q && walk_closes == 2'd2 |-> walk_record[1].recovery == f_piece_q[0].recovery &&
        walk_record[0].recovery != walk_record[1].recovery);

  // a linear piece may take the second slot, so its end must cover all of its samples
  piece_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_i.word.block_end |->
    (!in_i.word.piece[0].valid || in_i.stop0 == in_i.word.piece[0].time_start +
        TimeWidth'(in_i.word.piece[0].count) * in_i.word.piece[0].step) &&
    (!in_i.word.piece[1].valid || in_i.stop1 == in_i.word.piece[1].time_start +
        TimeWidth'(in_i.word.piece[1].count) * in_i.word.piece[1].step));

  interval_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && rec_o.kind == RecordInterval |-> rec_o.count != '0);

  // as-of hold
  next_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_push |-> next_ready);

  block_end_has_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    phase_b_q && f_valid_q && f_block_end_q |-> next_valid);

  job_copies_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    f_valid_q || open_q || next_valid || block_take_i |->
    phase_b_q == job_i.join_phase_b && limit_q == job_i.asof_limit);

  hold_only_in_phase_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !phase_b_q |-> !next_valid);

`ifndef SYNTHESIS
  logic [TimeWidth:0] check_limit_sum;

  assign check_limit_sum = {1'b0, open_stop_q} + {1'b0, job_i.asof_limit};

  hold_from_job_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    rec_load && f_block_end_q && open_q && phase_b_q |->
    hold_sum_q == (check_limit_sum[TimeWidth] ? '1 : check_limit_sum[TimeWidth-1:0]));
`endif

  reset_state_clear :
  assert property (@(posedge clk_i) $rose(
    rst_ni
  ) |-> !open_q && !open_recovery_q && !open_at_first_q && !started_q && open_count_q == '0);

endmodule
