module mcs_join_walk
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg
) (
  input  logic     clk_i,
  input  logic     rst_ni,
  // only the join fields of the job are used
  // verilator lint_off UNUSEDSIGNAL
  input  job_t     job_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic     job_start_i,
  input  logic     abort_i,
  input  logic     cand_valid_i,
  input  block_t   cand_i,
  output logic     cand_ready_o,
  output logic     cand_valid_o,
  output block_t   cand_o,
  input  logic     cand_ready_i,
  output logic     list_cmd_valid_o,
  output rd_cmd_t  list_cmd_o,
  input  logic     list_cmd_ready_i,
  input  logic     list_data_valid_i,
  input  rd_data_t list_data_i,
  output logic     window_error_o,
  output logic     stopped_o,
  output logic     idle_o
);

  localparam int unsigned IndexWidth = JoinWindowIndexWidth;
  localparam int unsigned BurstBeats = BurstBytes / BeatBytes;
  localparam int unsigned BufferBeats = 64;
  localparam int unsigned BufferLevelWidth = $clog2(BufferBeats + 1);
  // two 1 KiB reads fill the buffer and keep within the slots budgeted for window reads
  localparam int unsigned ListReads = (Cfg.read_slots < 2) ? Cfg.read_slots : 2;
  localparam int unsigned ListReadWidth = $clog2(ListReads + 1);
  localparam int unsigned OutstandingWidth = $clog2(ListReads * BurstBeats + 1);
  localparam int unsigned HalfWidth = AddrWidth / 2;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BurstShift = $clog2(BurstBytes);

  typedef enum logic [2:0] {
    WalkIdle,
    WalkCheck,
    WalkFirst,
    WalkCount,
    WalkEmit,
    WalkStopped
  } walk_state_e;

  walk_state_e state_q;
  logic join_q;
  logic restart;
  logic take;

  // a phase of a join job that was not aborted from the start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_q <= 1'b0;
    end else if (job_start_i) begin
      join_q <= job_i.join_job && !job_i.join_phase_b && !job_i.abort_at_start;
    end
  end

  // the join area is 32-byte aligned, so window 0 opens the first beat
  logic [IndexWidth-1:0] list_beats;

  assign list_beats = (job_i.window_total >> 1) + IndexWidth'(job_i.window_total[0]);

  // list read commands
  logic cmd_valid_q;
  rd_cmd_t cmd_q;
  logic [AddrWidth-1:0] next_addr_q;
  logic next_carry_q;
  logic [HalfWidth:0] next_low_sum;
  logic [IndexWidth-1:0] remaining_q;
  logic [BurstBeatsWidth-1:0] to_boundary;
  logic [BurstBeatsWidth-1:0] cmd_beats;
  logic [ListReadWidth-1:0] reads_q;
  logic [OutstandingWidth-1:0] beats_q;
  logic [OutstandingWidth-1:0] drop_q;
  logic [BufferLevelWidth-1:0] reserved_q;
  logic [BufferLevelWidth-1:0] buffer_level;
  logic bad_seen_q;
  logic cmd_load;
  logic cmd_take;
  logic data_stale;
  logic data_push;

  assign to_boundary = BurstBeatsWidth'(BurstBeats)
                       - BurstBeatsWidth'(next_addr_q[BurstShift-1:BeatShift]);
  assign cmd_beats = (remaining_q < IndexWidth'(to_boundary)) ? BurstBeatsWidth'(remaining_q)
                                                              : to_boundary;

  // room is held in the buffer for every beat asked for, and nothing is read past a bad beat
  assign cmd_load = join_q && !abort_i && !job_start_i && !restart && !cmd_valid_q
                    && !next_carry_q && !bad_seen_q && (remaining_q != '0)
                    && (reads_q < ListReadWidth'(ListReads))
                    && ((32'(buffer_level) + 32'(reserved_q) + 32'(cmd_beats)) <= BufferBeats);
  assign cmd_take = cmd_valid_q && list_cmd_ready_i && !abort_i;

  assign data_stale = list_data_valid_i && (drop_q != '0);
  assign data_push = list_data_valid_i && (drop_q == '0) && join_q && !abort_i && !restart;

  // the high half of the address takes the carry a cycle later, loads are two cycles apart
  assign next_low_sum = (HalfWidth + 1)'(next_addr_q[HalfWidth-1:0])
                      + (HalfWidth + 1)'({cmd_beats, BeatShift'(0)});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      next_addr_q <= '0;
      next_carry_q <= 1'b0;
      remaining_q <= '0;
      reads_q <= '0;
      beats_q <= '0;
      drop_q <= '0;
      reserved_q <= '0;
      bad_seen_q <= 1'b0;
    end else if (job_start_i) begin
      cmd_valid_q <= 1'b0;
      next_addr_q <= job_i.join_base;
      next_carry_q <= 1'b0;
      remaining_q <= list_beats;
      reads_q <= '0;
      beats_q <= '0;
      drop_q <= '0;
      reserved_q <= '0;
      bad_seen_q <= 1'b0;
    end else begin
      if (abort_i) begin
        cmd_valid_q <= 1'b0;
      end else if (cmd_load) begin
        cmd_valid_q <= 1'b1;
      end else if (cmd_take) begin
        cmd_valid_q <= 1'b0;
      end

      // a restart leaves the command on offer, its beats and those in flight are dropped
      if (restart) begin
        next_addr_q <= job_i.join_base;
        next_carry_q <= 1'b0;
        remaining_q <= list_beats;
        drop_q <= beats_q + (cmd_valid_q ? OutstandingWidth'(cmd_q.beats) : '0)
                  - OutstandingWidth'(list_data_valid_i);
        reserved_q <= '0;
        bad_seen_q <= 1'b0;
      end else begin
        if (cmd_load) begin
          next_addr_q[HalfWidth-1:0] <= next_low_sum[HalfWidth-1:0];
          next_carry_q <= next_low_sum[HalfWidth];
          remaining_q <= remaining_q - IndexWidth'(cmd_beats);
        end else if (next_carry_q) begin
          next_addr_q[AddrWidth-1:HalfWidth] <= next_addr_q[AddrWidth-1:HalfWidth] + 1'b1;
          next_carry_q <= 1'b0;
        end
        drop_q <= drop_q - OutstandingWidth'(data_stale);
        reserved_q <= reserved_q + (cmd_load ? BufferLevelWidth'(cmd_beats) : '0)
                      - BufferLevelWidth'(data_push);
        if (data_push && list_data_i.error) begin
          bad_seen_q <= 1'b1;
        end
      end

      reads_q <= reads_q + ListReadWidth'(cmd_load)
                 - ListReadWidth'(list_data_valid_i && list_data_i.last);
      beats_q <= beats_q + (cmd_take ? OutstandingWidth'(cmd_q.beats) : '0)
                 - OutstandingWidth'(list_data_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_load) begin
      cmd_q <= '{addr: next_addr_q, beats: cmd_beats};
    end
  end

  assign list_cmd_valid_o = cmd_valid_q && !abort_i;
  assign list_cmd_o = cmd_q;

  // window buffer, with the error mark of each beat kept beside it in flops
  logic buffer_flush;
  logic head_valid;
  logic [DataWidth-1:0] head_beat;
  logic head_bad;
  logic beat_pop;

  assign buffer_flush = job_start_i || restart;

  mcs_fifo #(
    .data_t(logic [DataWidth-1:0]),
    .Depth (BufferBeats)
  ) u_beats (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (buffer_flush),
    .push_valid_i(data_push),
    .push_data_i (list_data_i.data),
    // verilator lint_off PINCONNECTEMPTY
    // room was reserved when the read was issued
    .push_ready_o(),
    // verilator lint_on PINCONNECTEMPTY
    .pop_valid_o (head_valid),
    .pop_data_o  (head_beat),
    .pop_ready_i (beat_pop),
    .level_o     (buffer_level)
  );

  logic mark_valid;
  logic [BufferLevelWidth-1:0] mark_level;

  mcs_fifo #(
    .data_t(logic),
    .Depth (BufferBeats)
  ) u_marks (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (buffer_flush),
    .push_valid_i(data_push),
    .push_data_i (list_data_i.error),
    // verilator lint_off PINCONNECTEMPTY
    .push_ready_o(),
    // verilator lint_on PINCONNECTEMPTY
    .pop_valid_o (mark_valid),
    .pop_data_o  (head_bad),
    .pop_ready_i (beat_pop),
    .level_o     (mark_level)
  );

  // head window and the stream position
  window_t head_lower;
  window_t head_upper;
  logic upper_q;
  logic [IndexWidth-1:0] position_q;
  logic [IndexWidth-1:0] left_q;
  logic last_valid_q;
  logic [IndexWidth-1:0] last_index_q;
  logic [TimeWidth-1:0] last_end_q;
  logic at_end;
  logic window_pop;

  assign head_lower = window_t'(head_beat[DataWidth/2-1:0]);
  assign head_upper = window_t'(head_beat[DataWidth-1:DataWidth/2]);
  assign at_end = (left_q == '0);
  assign beat_pop = window_pop && upper_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_q <= 1'b0;
      position_q <= '0;
      left_q <= '0;
      last_valid_q <= 1'b0;
      last_index_q <= '0;
    end else if (buffer_flush) begin
      upper_q <= 1'b0;
      position_q <= '0;
      left_q <= job_i.window_total;
      last_valid_q <= 1'b0;
      last_index_q <= '0;
    end else if (window_pop) begin
      upper_q <= !upper_q;
      position_q <= position_q + 1'b1;
      left_q <= left_q - 1'b1;
      last_valid_q <= 1'b1;
      last_index_q <= position_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_pop) begin
      last_end_q <= upper_q ? head_upper.end_time : head_lower.end_time;
    end
  end

  // candidate under walk
  block_t walk_q;
  logic [IndexWidth-1:0] first_q;
  logic [IndexWidth-1:0] count_q;
  logic [TimeWidth-1:0] floor_q;
  logic error_q;
  logic straddle;
  logic head_usable;
  logic head_before_base;
  logic head_before_next;
  logic stop;
  logic out_valid_q;
  block_t out_q;
  logic out_free;
  logic out_load;

  assign out_free = !out_valid_q || cand_ready_i;
  assign out_load = (state_q == WalkEmit) && out_free;

  assign cand_ready_o = join_q ? (!abort_i && !job_start_i
                                  && ((state_q == WalkIdle) || out_load))
                               : cand_ready_i;
  assign take = join_q && cand_valid_i && cand_ready_o;

  assign straddle = last_valid_q && (last_end_q > walk_q.base_time);
  assign restart = (state_q == WalkCheck) && !abort_i && (walk_q.base_time < floor_q);

  assign head_usable = head_valid && !head_bad && !at_end && !abort_i;
  // both halves are compared side by side, so the half bit only picks a result
  assign head_before_base = upper_q ? (head_upper.end_time <= walk_q.base_time)
                                    : (head_lower.end_time <= walk_q.base_time);
  assign head_before_next = upper_q ? (head_upper.start_time < walk_q.next_base)
                                    : (head_lower.start_time < walk_q.next_base);

  assign stop = head_valid && head_bad && !at_end && !abort_i
                && ((state_q == WalkFirst) || (state_q == WalkCount));

  always_comb begin
    window_pop = 1'b0;
    if (head_usable) begin
      unique case (state_q)
        WalkFirst: window_pop = head_before_base;
        WalkCount: window_pop = head_before_next;
        default:   window_pop = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkIdle;
      floor_q <= '0;
      error_q <= 1'b0;
    end else if (job_start_i) begin
      state_q <= WalkIdle;
      floor_q <= '0;
      error_q <= 1'b0;
    end else if (abort_i && (state_q != WalkIdle) && (state_q != WalkEmit)) begin
      // every candidate held leaves as aborted
      state_q <= WalkEmit;
    end else begin
      if (stop) begin
        error_q <= 1'b1;
      end

      unique case (state_q)
        WalkIdle: begin
          if (take) begin
            state_q <= (cand_i.status != StatusNone) ? WalkEmit : WalkCheck;
          end
        end

        WalkCheck: begin
          floor_q <= walk_q.next_valid ? walk_q.next_base : walk_q.base_time;
          if (restart) begin
            state_q <= WalkFirst;
          end else if (straddle) begin
            state_q <= walk_q.next_valid ? WalkCount : WalkEmit;
          end else begin
            state_q <= WalkFirst;
          end
        end

        WalkFirst: begin
          if (at_end) begin
            state_q <= WalkEmit;
          end else if (head_valid && head_bad) begin
            state_q <= WalkStopped;
          end else if (head_valid && !head_before_base) begin
            state_q <= walk_q.next_valid ? WalkCount : WalkEmit;
          end
        end

        WalkCount: begin
          if (at_end) begin
            state_q <= WalkEmit;
          end else if (head_valid && head_bad) begin
            state_q <= WalkStopped;
          end else if (head_valid && !head_before_next) begin
            state_q <= WalkEmit;
          end
        end

        WalkEmit: begin
          if (take) begin
            state_q <= (cand_i.status != StatusNone) ? WalkEmit : WalkCheck;
          end else if (out_load) begin
            state_q <= WalkIdle;
          end
        end

        WalkStopped: begin
        end

        default: begin
          state_q <= WalkIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      walk_q <= cand_i;
    end
    // A candidate without a next bound takes every window from its first to the list's end,
    // which the walk does not pop, so that no window past its first can stop it.
    if (state_q == WalkCheck) begin
      first_q <= last_index_q;
      if (straddle && !restart) begin
        count_q <= walk_q.next_valid ? IndexWidth'(1) : left_q + 1'b1;
      end else begin
        count_q <= '0;
      end
    end else if (state_q == WalkFirst) begin
      first_q <= position_q;
      count_q <= walk_q.next_valid ? '0 : left_q;
    end else if (window_pop && (state_q != WalkFirst)) begin
      count_q <= count_q + 1'b1;
    end
  end

  // output register to the dispatcher
  block_t walk_out;

  always_comb begin
    walk_out = walk_q;
    if (walk_q.status == StatusNone) begin
      walk_out.first_window = first_q;
      walk_out.window_count = count_q;
      walk_out.status = (count_q == '0) ? StatusPruned : StatusNone;
    end
    if (abort_i) begin
      walk_out.status = StatusAborted;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (job_start_i) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (cand_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= walk_out;
    end
  end

  // the walk sits beside the path in a plain job and in the b phase
  always_comb begin
    if (join_q) begin
      cand_valid_o = out_valid_q;
      cand_o = out_q;
      if (abort_i) begin
        cand_o.status = StatusAborted;
      end
    end else begin
      cand_valid_o = cand_valid_i;
      cand_o = cand_i;
    end
  end

  assign window_error_o = error_q;
  // the error manager aborts on the stop, and the held candidate then leaves as aborted
  assign stopped_o = (state_q == WalkStopped) && !out_valid_q;
  assign idle_o = (state_q == WalkIdle) && !out_valid_q && (beats_q == '0) && !cmd_valid_q;

  // stream and bookkeeping rules
  cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i)
    list_cmd_valid_o && !list_cmd_ready_i |=> list_cmd_valid_o && $stable(
    list_cmd_o
  ));

  cand_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i || !join_q)
    cand_valid_o && !cand_ready_i |=> cand_valid_o && $stable(
    cand_o
  ));

  commands_within_1k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    list_cmd_valid_o |-> (32'(list_cmd_o.addr[BurstShift-1:0]) + 32'({list_cmd_o.beats,
    BeatShift'(0)})) <= BurstBytes && list_cmd_o.beats != '0);

  buffer_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(buffer_level) + 32'(reserved_q) <= BufferBeats);

  marks_beside_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mark_level == buffer_level && (!head_valid || mark_valid));

  no_data_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_data_valid_i |-> beats_q != '0);

  drops_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    32'(drop_q) <= 32'(beats_q) + (cmd_valid_q ? 32'(cmd_q.beats) : 0));

  no_read_outside_a_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !join_q |-> !cmd_valid_q);

  list_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    join_q |-> job_i.join_base[BeatShift-1:0] == '0);

  address_carry_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_load |-> !next_carry_q);

  stopped_after_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stopped_o |-> error_q && join_q);

  not_idle_while_holding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != WalkIdle |-> !idle_o);

  restart_reads_again :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    restart |=> !bad_seen_q && remaining_q == list_beats);

  no_pop_of_bad_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_pop |-> head_valid && !head_bad);

  // a candidate without a next bound leaves with every window from its first to the list's end
  range_to_list_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    out_load && walk_q.status == StatusNone && !walk_q.next_valid && count_q != '0 |->
      33'(first_q) + 33'(count_q) == 33'(job_i.window_total));

  range_inside_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    out_load && walk_q.status == StatusNone |->
      33'(first_q) + 33'(count_q) <= 33'(job_i.window_total));

  // candidate ownership and final statuses
  one_candidate_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> state_q == WalkIdle || out_load);

  final_status_unchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_load && !abort_i && walk_q.status != StatusNone |-> walk_out == walk_q);

  pruned_when_no_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_load && !abort_i && walk_q.status == StatusNone |->
      walk_out.status == ((count_q == '0) ? StatusPruned : StatusNone));

  aborted_on_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    join_q && abort_i && cand_valid_o |-> cand_o.status == StatusAborted);

  abort_releases_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    abort_i && state_q != WalkIdle && state_q != WalkEmit |=> state_q == WalkEmit);

  stopped_until_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    state_q == WalkStopped && !abort_i |=> state_q == WalkStopped);

  restart_from_window_0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    restart |=> state_q == WalkFirst && position_q == '0 && !last_valid_q);

endmodule
