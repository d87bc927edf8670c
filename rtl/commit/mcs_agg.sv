module mcs_agg
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg
) (
  input  logic    clk_i,
  input  logic    rst_ni,
  // only the value type, the bucket count, the aggregate area and the join phase are used
  // verilator lint_off UNUSEDSIGNAL
  input  job_t    job_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic    job_start_i,
  input  logic    finish_i,
  output logic    finish_done_o,
  input  logic    commit_valid_i,
  // interval records pass the aggregator
  // verilator lint_off UNUSEDSIGNAL
  input  commit_t commit_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic    commit_ready_o,
  output logic    wr_valid_o,
  output wr_cmd_t wr_cmd_o,
  input  logic    wr_ready_i
);

  localparam int unsigned CountWidth = 64;
  localparam int unsigned SumWidth = 64;
  // a wide accumulator keeps the job sum exact, so the overflow flag reflects the final sum
  localparam int unsigned AccWidth = SumWidth + BlockIndexWidth + 1;
  localparam logic [AddrWidth-1:0] BeatStep = AddrWidth'(BeatBytes);

  typedef enum logic [2:0] {
    AggCollect,
    AggStart,
    AggWriteLow,
    AggWriteHigh,
    AggWriteBuckets,
    AggDone
  } agg_state_e;

  agg_state_e state_q;

  // commit stream
  logic accept;
  logic bucket_offered;
  logic bucket_push;
  logic block_end;
  logic block_ok;
  bucket_partial_t partial;

  // partial ring and bucket table
  logic ring_full;
  logic ring_drained;
  logic part_valid;
  bucket_partial_t part;
  logic table_idle;
  logic bucket_valid;
  logic [DataWidth-1:0] bucket_beat;
  logic bucket_ready;

  // order of a block's partials
  logic block_partial_q;
  logic [BucketIndexWidth-1:0] block_bucket_q;

  // folded summary stage
  logic fold_valid_q;
  summary_t captured;
  // status and offset were checked before the capture
  // verilator lint_off UNUSEDSIGNAL
  summary_t fold_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [ValueWidth-1:0] fold_min_key;
  logic [ValueWidth-1:0] fold_max_key;
  logic [ValueWidth-1:0] min_key;
  logic [ValueWidth-1:0] max_key;

  // job aggregates
  logic [CountWidth-1:0] count_q;
  logic [TimeWidth-1:0] time_in_range_q;
  logic [ValueWidth-1:0] min_value_q;
  logic [ValueWidth-1:0] max_value_q;
  logic [TimeWidth-1:0] first_time_q;
  logic [ValueWidth-1:0] first_value_q;
  logic [TimeWidth-1:0] last_time_q;
  logic [ValueWidth-1:0] last_value_q;
  logic signed [AccWidth-1:0] sum_q;
  logic block_overflow_q;
  logic any_match_q;
  logic sum_overflow;
  logic [CountWidth-1:0] count_next;
  logic [TimeWidth-1:0] time_in_range_next;
  logic [AccWidth-1:0] sum_next;

  // write-out
  logic finish_pending_q;
  logic [AddrWidth-1:0] addr_q;
  logic [AddrWidth-1:0] addr_ahead_q;
  logic [BucketCountWidth-1:0] buckets_left_q;
  logic [DataWidth-1:0] low_beat;
  logic [DataWidth-1:0] high_beat;
  logic beat_taken;

  // a full ring holds back bucket records only, so a block's end is always taken
  assign bucket_offered = (commit_i.kind == CommitRecord) && (commit_i.record.kind == RecordBucket);
  assign commit_ready_o = !(ring_full && bucket_offered);
  assign accept = commit_valid_i && commit_ready_o;
  assign bucket_push = accept && bucket_offered;
  assign block_end = accept && (commit_i.kind == CommitEnd);
  assign block_ok = (commit_i.summary.status == StatusOk);
  assign partial = record_partial(commit_i.record);

  mcs_bucket_ring #(
    .Depth(Cfg.max_buckets)
  ) u_ring (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .job_start_i   (job_start_i),
    .push_i        (bucket_push),
    .push_partial_i(partial),
    .full_o        (ring_full),
    .commit_i      (block_end && block_ok),
    .rewind_i      (block_end && !block_ok),
    .part_valid_o  (part_valid),
    .part_o        (part),
    .drained_o     (ring_drained)
  );

  mcs_bucket_table #(
    .Depth(Cfg.max_buckets)
  ) u_table (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_start_i (job_start_i),
    .value_int_i (job_i.value_int),
    .part_valid_i(part_valid),
    .part_i      (part),
    .idle_o      (table_idle),
    .out_start_i (state_q == AggStart),
    .out_count_i (job_i.bucket_count),
    .beat_valid_o(bucket_valid),
    .beat_o      (bucket_beat),
    .beat_ready_i(bucket_ready)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_partial_q <= 1'b0;
    end else if (job_start_i || block_end) begin
      block_partial_q <= 1'b0;
    end else if (bucket_push) begin
      block_partial_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bucket_push) begin
      block_bucket_q <= partial.bucket;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_valid_q <= 1'b0;
    end else if (job_start_i) begin
      fold_valid_q <= 1'b0;
    end else begin
      fold_valid_q <= block_end && block_ok && (commit_i.summary.count != '0);
    end
  end

  // binary32 jobs report a zero sum, so the block sum is dropped at capture
  always_comb begin
    captured = commit_i.summary;
    if (!job_i.value_int) begin
      captured.sum = '0;
      captured.sum_overflow = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_valid_i) begin
      fold_q <= captured;
    end
  end

  // fold one committed block
  assign fold_min_key = value_key(job_i.value_int, fold_q.min_value);
  assign fold_max_key = value_key(job_i.value_int, fold_q.max_value);
  assign min_key = value_key(job_i.value_int, min_value_q);
  assign max_key = value_key(job_i.value_int, max_value_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      time_in_range_q <= '0;
      min_value_q <= '0;
      max_value_q <= '0;
      first_time_q <= '0;
      first_value_q <= '0;
      last_time_q <= '0;
      last_value_q <= '0;
      sum_q <= '0;
      block_overflow_q <= 1'b0;
      any_match_q <= 1'b0;
    end else if (job_start_i) begin
      count_q <= '0;
      time_in_range_q <= '0;
      min_value_q <= '0;
      max_value_q <= '0;
      first_time_q <= '0;
      first_value_q <= '0;
      last_time_q <= '0;
      last_value_q <= '0;
      sum_q <= '0;
      block_overflow_q <= 1'b0;
      any_match_q <= 1'b0;
    end else if (fold_valid_q) begin
      count_q <= count_next;
      time_in_range_q <= time_in_range_next;

      // ties keep the earlier block because blocks commit in time order
      if (!any_match_q || fold_min_key < min_key) begin
        min_value_q <= fold_q.min_value;
      end
      if (!any_match_q || fold_max_key > max_key) begin
        max_value_q <= fold_q.max_value;
      end

      if (!any_match_q) begin
        first_time_q  <= fold_q.first_time;
        first_value_q <= fold_q.first_value;
      end
      last_time_q <= fold_q.last_time;
      last_value_q <= fold_q.last_value;

      sum_q <= sum_next;
      block_overflow_q <= block_overflow_q || fold_q.sum_overflow;
      any_match_q <= 1'b1;
    end
  end

  // accumulators
  mcs_carry_select #(
    .Width(CountWidth)
  ) u_count_add (
    .a_i  (count_q),
    .b_i  (CountWidth'(fold_q.count)),
    .sum_o(count_next)
  );

  mcs_carry_select #(
    .Width(TimeWidth)
  ) u_time_add (
    .a_i  (time_in_range_q),
    .b_i  (fold_q.time_in_range),
    .sum_o(time_in_range_next)
  );

  mcs_carry_select #(
    .Width(AccWidth)
  ) u_sum_add (
    .a_i  (sum_q),
    .b_i  (AccWidth'($signed(fold_q.sum))),
    .sum_o(sum_next)
  );

  assign sum_overflow = block_overflow_q ||
                        (sum_q[AccWidth-1:SumWidth-1] != '0 && sum_q[AccWidth-1:SumWidth-1] != '1);

  // aggregate area beats
  always_comb begin
    low_beat = '0;
    low_beat[0*8+:64] = count_q;
    low_beat[8*8+:64] = time_in_range_q;
    low_beat[16*8+:32] = min_value_q;
    low_beat[20*8+:32] = max_value_q;
    low_beat[24*8+:64] = first_time_q;

    high_beat = '0;
    high_beat[0*8+:32] = first_value_q;
    high_beat[4*8+:32] = last_value_q;
    high_beat[8*8+:64] = last_time_q;
    high_beat[16*8+:64] = sum_q[SumWidth-1:0];
    high_beat[24*8] = sum_overflow;
    high_beat[24*8+1] = any_match_q;
  end

  always_comb begin
    wr_cmd_o.addr = addr_q;
    wr_cmd_o.strb = '1;
    unique case (state_q)
      AggWriteLow: wr_cmd_o.data = low_beat;
      AggWriteHigh: wr_cmd_o.data = high_beat;
      AggWriteBuckets: wr_cmd_o.data = bucket_beat;
      default: wr_cmd_o.data = '0;
    endcase
  end

  assign wr_valid_o = (state_q == AggWriteLow) || (state_q == AggWriteHigh) ||
                      ((state_q == AggWriteBuckets) && bucket_valid);
  assign bucket_ready = (state_q == AggWriteBuckets) && wr_ready_i;
  assign beat_taken = wr_valid_o && wr_ready_i;
  assign finish_done_o = (state_q == AggDone);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AggCollect;
      finish_pending_q <= 1'b0;
      addr_q <= '0;
      addr_ahead_q <= '0;
      buckets_left_q <= '0;
    end else if (job_start_i) begin
      state_q <= AggCollect;
      finish_pending_q <= 1'b0;
      addr_q <= '0;
      addr_ahead_q <= '0;
      buckets_left_q <= '0;
    end else begin
      if (finish_i) begin
        finish_pending_q <= 1'b1;
      end

      // the next address is kept ready so a taken beat only selects it
      if (beat_taken) begin
        addr_q <= addr_ahead_q;
        addr_ahead_q <= addr_ahead_q + BeatStep;
      end

      unique case (state_q)
        AggCollect: begin
          if ((finish_pending_q || finish_i) && !fold_valid_q && !commit_valid_i && ring_drained &&
              table_idle) begin
            state_q <= job_i.join_phase_b ? AggDone : AggStart;
            addr_q <= job_i.aggregate_addr;
            buckets_left_q <= job_i.bucket_count;
          end
        end
        AggStart: begin
          addr_ahead_q <= addr_q + BeatStep;
          state_q <= AggWriteLow;
        end
        AggWriteLow: begin
          if (beat_taken) begin
            state_q <= AggWriteHigh;
          end
        end
        AggWriteHigh: begin
          if (beat_taken) begin
            state_q <= (buckets_left_q == '0) ? AggDone : AggWriteBuckets;
          end
        end
        AggWriteBuckets: begin
          if (beat_taken) begin
            buckets_left_q <= buckets_left_q - 1'b1;
            if (buckets_left_q == BucketCountWidth'(1)) begin
              state_q <= AggDone;
            end
          end
        end
        AggDone: begin
        end
        default: state_q <= AggCollect;
      endcase
    end
  end

  // assertions
  write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    wr_valid_o && !wr_ready_i |=> wr_valid_o);

  write_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> wr_cmd_o.addr[$clog2(
    BeatBytes
  )-1:0] == '0);

  no_commit_after_finish :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    state_q != AggCollect |-> !(commit_valid_i && commit_i.kind == CommitEnd));

  bucket_count_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(buckets_left_q) <= Cfg.max_buckets);

  bucket_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bucket_push |-> 32'(partial.bucket) < 32'(job_i.bucket_count));

  partials_increase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bucket_push && block_partial_q |-> partial.bucket > block_bucket_q);

  no_partial_after_finish :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    state_q != AggCollect |-> !part_valid && table_idle && ring_drained);

  no_write_in_phase_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    job_i.join_phase_b |-> !wr_valid_o);

  ready_only_for_full_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !commit_ready_o |-> ring_full && bucket_offered);

  // partials pushed, committed and handed to the table in this job, with a sum over their
  // contents, decoded from the stream apart from the design and kept out of synthesis
`ifndef SYNTHESIS
  logic seen_push;
  logic seen_end;
  logic seen_ok;
  logic [31:0] open_count_q;
  logic [31:0] committed_count_q;
  logic [31:0] table_count_q;
  logic [63:0] open_sum_q;
  logic [63:0] committed_sum_q;
  logic [63:0] table_sum_q;

  assign seen_push = commit_valid_i && commit_ready_o && commit_i.kind == CommitRecord &&
      commit_i.record.kind == RecordBucket;
  assign seen_end = commit_valid_i && commit_ready_o && commit_i.kind == CommitEnd;
  assign seen_ok = commit_i.summary.status == StatusOk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_count_q <= '0;
      committed_count_q <= '0;
      table_count_q <= '0;
      open_sum_q <= '0;
      committed_sum_q <= '0;
      table_sum_q <= '0;
    end else if (job_start_i) begin
      open_count_q <= '0;
      committed_count_q <= '0;
      table_count_q <= '0;
      open_sum_q <= '0;
      committed_sum_q <= '0;
      table_sum_q <= '0;
    end else begin
      if (seen_push) begin
        open_count_q <= open_count_q + 1'b1;
        open_sum_q <= open_sum_q + (commit_i.record.start_time ^ commit_i.record.end_time ^
            64'({commit_i.record.count, commit_i.record.bucket}));
      end
      if (seen_end) begin
        open_count_q <= '0;
        open_sum_q   <= '0;
      end
      if (seen_end && seen_ok) begin
        committed_count_q <= committed_count_q + open_count_q;
        committed_sum_q   <= committed_sum_q + open_sum_q;
      end
      if (part_valid) begin
        table_count_q <= table_count_q + 1'b1;
        table_sum_q <= table_sum_q + (part.time_in_range ^ {part.max_value, part.min_value} ^
            64'({part.count, part.bucket}));
      end
    end
  end

  // no partial of an open, flagged or aborted block enters the table
  table_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    part_valid |-> table_count_q < committed_count_q);

  // once the ring is drained, every committed partial has entered the table exactly once
  table_takes_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    ring_drained |-> table_count_q == committed_count_q && table_sum_q == committed_sum_q);
`endif

endmodule
