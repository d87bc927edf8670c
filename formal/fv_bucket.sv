module fv_bucket
  import mcs_pkg::*;
(
  input logic       clk_i,
  input logic       restart_i,
  input logic       finish_i,
  input logic       commit_valid_i,
  input logic [1:0] commit_kind_i,
  input logic       bucket_record_i,
  input logic [2:0] bucket_i,
  input logic       watch_i,
  input logic       block_ok_i,
  input logic [7:0] status_i,
  input logic       wr_ready_i,
  input logic       value_int_i,
  input logic [3:0] bucket_count_i
);

  localparam int unsigned Buckets = 8;
  localparam int unsigned IndexWidth = $clog2(Buckets);
  localparam mcs_cfg_t Cfg = '{
    lanes: 2,
    read_slots: 16,
    ring_entries: 64,
    lane_fifo_lines: 128,
    result_queue_depth: 4,
    blocks_in_flight: 4,
    write_outstanding: 256,
    terms: 8,
    products: 8,
    max_buckets: Buckets,
    lane_blocks: 4,
    window_fifo_lines: 16
  };
  // three cycles through the drain, and one for each of up to seven entries ahead
  localparam int unsigned ArrivalBound = Buckets + 2;
  localparam int unsigned WaitWidth = 4;

  // reset and job start
  logic rst_n = 1'b0;
  logic started_q = 1'b0;
  logic job_start;
  logic finish_done;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
    started_q <= rst_n;
  end

  assign job_start = rst_n && (!started_q || (restart_i && finish_done));

  logic value_int_q;
  logic [BucketCountWidth-1:0] bucket_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      value_int_q <= value_int_i;
      bucket_count_q <= BucketCountWidth'(bucket_count_i);
    end
  end

  job_t job;

  always_comb begin
    job = '0;
    job.value_int = value_int_q;
    job.bucket_count = bucket_count_q;
  end

  // commit stream, the watched partial carries the low bit of its time in range
  commit_t commit;

  always_comb begin
    commit = '0;
    commit.kind = commit_kind_e'(commit_kind_i);
    commit.record.kind = bucket_record_i ? RecordBucket : RecordInterval;
    commit.record.bucket = BucketIndexWidth'(bucket_i);
    commit.record.count = 17'd1;
    commit.record.start_time = TimeWidth'(watch_i);
    commit.summary.status = block_ok_i ? StatusOk : status_e'(status_i);
  end

  logic commit_ready;
  logic wr_valid;
  wr_cmd_t wr_cmd;

  mcs_agg #(
    .Cfg(Cfg)
  ) u_agg (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .job_i         (job),
    .job_start_i   (job_start),
    .finish_i      (finish_i),
    .finish_done_o (finish_done),
    .commit_valid_i(commit_valid_i),
    .commit_i      (commit),
    .commit_ready_o(commit_ready),
    .wr_valid_o    (wr_valid),
    .wr_cmd_o      (wr_cmd),
    .wr_ready_i    (wr_ready_i)
  );

  logic accept;
  logic push;
  logic block_end;
  logic table_in;
  logic table_in_watched;

  assign accept = commit_valid_i && commit_ready;
  assign push = accept && (commit.kind == CommitRecord) && bucket_record_i;
  assign block_end = accept && (commit.kind == CommitEnd);
  assign table_in = u_agg.part_valid;
  assign table_in_watched = table_in && u_agg.part.time_in_range[0];

  // stream framing and the watched partial's block
  logic in_block_q;
  logic finished_q;
  logic watch_pushed_q;
  logic watch_open_q;
  logic watch_committed_q;
  logic watch_rewound_q;
  logic [BucketIndexWidth-1:0] watch_bucket_q;
  logic [1:0] arrived_q;
  logic [WaitWidth-1:0] wait_q;
  logic [1:0] entered_q;
  logic [1:0] watch_entered_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_block_q <= 1'b0;
      finished_q <= 1'b0;
      watch_pushed_q <= 1'b0;
      watch_open_q <= 1'b0;
      watch_committed_q <= 1'b0;
      watch_rewound_q <= 1'b0;
      watch_bucket_q <= '0;
      arrived_q <= '0;
      wait_q <= '0;
      entered_q <= '0;
      watch_entered_q <= '0;
    end else begin
      if (job_start) begin
        in_block_q <= 1'b0;
        finished_q <= 1'b0;
      end else begin
        if (accept && commit.kind == CommitStart) begin
          in_block_q <= 1'b1;
        end
        if (block_end) begin
          in_block_q <= 1'b0;
        end
        if (finish_i) begin
          finished_q <= 1'b1;
        end
      end

      if (push && watch_i) begin
        watch_pushed_q <= 1'b1;
        watch_open_q   <= 1'b1;
        watch_bucket_q <= BucketIndexWidth'(bucket_i);
      end
      if (block_end && watch_open_q) begin
        watch_open_q <= 1'b0;
        watch_committed_q <= block_ok_i;
        watch_rewound_q <= !block_ok_i;
      end

      if (table_in_watched && arrived_q != 2'd3) begin
        arrived_q <= arrived_q + 1'b1;
      end
      if (watch_committed_q && arrived_q == '0 && wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end

      entered_q <= {entered_q[0], table_in};
      watch_entered_q <= {watch_entered_q[0], table_in_watched};
    end
  end

  // legal streams: framed blocks, buckets below the count, one watched partial, and
  // nothing after the finish pulse, which comes between blocks
  always @(posedge clk_i) begin
    if (rst_n) begin
      assume (bucket_count_q <= BucketCountWidth'(Buckets));
      assume (!commit_valid_i || commit_kind_i != 2'd3);
      assume (!commit_valid_i || (commit.kind == CommitStart) == !in_block_q);
      assume (!(commit_valid_i && commit.kind == CommitRecord && bucket_record_i) ||
              BucketCountWidth'(bucket_i) < bucket_count_q);
      assume (status_i != StatusOk);
      assume (!push || !watch_i || !watch_pushed_q);
      assume (!commit_valid_i || (!finished_q && !finish_i && !job_start));
      assume (!finish_i || (!in_block_q && !finished_q && !job_start));
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && started_q) begin
      // a partial reaches the table only after its block committed, so never when it rewound
      assert (!table_in_watched || watch_committed_q);
      assert (!watch_rewound_q || arrived_q == '0);

      // and a committed one reaches it once, within the bound and before the write-out
      assert (!table_in_watched || arrived_q == '0);
      assert (wait_q <= WaitWidth'(ArrivalBound));
      assert (!(finish_done && watch_committed_q) || arrived_q == 2'd1);

      // every partial that enters the table is written two cycles later, to its bucket
      assert (u_agg.u_table.write_valid_q == entered_q[1]);
      assert (!watch_entered_q[1] || u_agg.u_table.write_bucket_q == watch_bucket_q[IndexWidth-1:0]);
    end
  end

  // reachability of the watched cases, the full-ring hold-back and a second job
  always @(posedge clk_i) begin
    if (rst_n && started_q) begin
      cover (watch_rewound_q && finish_done);
      cover (watch_committed_q && arrived_q == 2'd1 && finish_done);
      cover (wait_q == WaitWidth'(ArrivalBound));
      cover (commit_valid_i && !commit_ready);
      cover (job_start && watch_committed_q && arrived_q == 2'd1);
    end
  end

endmodule
