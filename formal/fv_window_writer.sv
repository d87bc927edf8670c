module fv_window_writer
  import mcs_pkg::*;
(
  input logic                 clk_i,
  input logic                 restart_i,
  input logic                 phase_b_i,
  input logic [AddrWidth-1:0] base_i,
  input logic [2:0]           windows_i,
  input logic                 res_valid_i,
  input logic [3:0]           start_i,
  input logic [3:0]           end_i,
  input logic                 commit_i,
  input logic                 rewind_i,
  input logic                 wr_ready_i,
  input logic                 ack_valid_i
);

  localparam int unsigned TimeBits = 4;
  localparam int unsigned SlotBits = 3;
  localparam int unsigned MaxWindows = 7;
  localparam int unsigned Outstanding = 2;
  localparam int unsigned ExpectDepth = 4;
  localparam int unsigned LevelBits = 3;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned WindowShift = $clog2(JoinWindowBytes);
  localparam logic [BeatBytes-1:0] LowerHalf = BeatBytes'({JoinWindowBytes{1'b1}});
  localparam mcs_cfg_t Cfg = '{
    lanes: 1,
    read_slots: 16,
    ring_entries: 64,
    lane_fifo_lines: 128,
    result_queue_depth: 4,
    blocks_in_flight: 4,
    write_outstanding: Outstanding,
    terms: 8,
    products: 8,
    max_buckets: 1024,
    lane_blocks: 4,
    window_fifo_lines: 16
  };

  typedef logic [TimeBits-1:0] time_t;
  typedef logic [SlotBits-1:0] slot_t;

  typedef struct packed {
    slot_t slot;
    time_t start_time;
    time_t end_time;
  } expect_t;

  // reset, then a job at once and later ones whenever the writer is idle
  logic rst_n = 1'b0;
  logic started_q = 1'b0;
  logic job_start;
  logic idle;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
    started_q <= rst_n;
  end

  assign job_start = rst_n && (!started_q || (restart_i && idle));

  // job fields, held from one job start to the next
  logic phase_b_q;
  logic [AddrWidth-1:0] base_q;
  logic [SlotBits-1:0] windows_q;
  logic phase_b;
  logic [AddrWidth-1:0] base;
  logic [SlotBits-1:0] windows;
  job_t job;

  always_ff @(posedge clk_i) begin
    if (job_start) begin
      phase_b_q <= phase_b_i;
      base_q <= base_i;
      windows_q <= windows_i;
    end
  end

  assign phase_b = job_start ? phase_b_i : phase_b_q;
  assign base = job_start ? base_i : base_q;
  assign windows = job_start ? windows_i : windows_q;

  always_comb begin
    job = '0;
    job.join_job = 1'b1;
    job.join_phase_b = phase_b;
    job.join_base = base;
    job.join_size = AddrWidth'(windows) << WindowShift;
  end

  result_record_t res;

  always_comb begin
    res = '0;
    res.start_time = TimeWidth'(start_i);
    res.end_time = TimeWidth'(end_i);
  end

  logic res_ready;
  logic wr_valid;
  wr_cmd_t wr_cmd;
  logic [JoinWindowIndexWidth-1:0] windows_written;
  logic join_overflow;
  logic commit_done;
  logic commit_overflow;
  logic room;

  mcs_window_writer #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .job_i            (job),
    .job_start_i      (job_start),
    .res_valid_i      (res_valid_i),
    .res_i            (res),
    .res_ready_o      (res_ready),
    .res_commit_i     (commit_i),
    .res_rewind_i     (rewind_i),
    .wr_valid_o       (wr_valid),
    .wr_cmd_o         (wr_cmd),
    .wr_ready_i       (wr_ready_i),
    .ack_valid_i      (ack_valid_i),
    .windows_written_o(windows_written),
    .join_overflow_o  (join_overflow),
    .commit_done_o    (commit_done),
    .commit_overflow_o(commit_overflow),
    .room_o           (room),
    .idle_o           (idle)
  );

  // windows and pulses as taken, a cycle later
  logic take;
  logic sent;
  logic take_q;
  time_t start_q;
  time_t end_q;
  logic commit_q;
  logic rewind_q;

  assign take = res_valid_i && res_ready;
  assign sent = wr_valid && wr_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_n || job_start) begin
      take_q <= 1'b0;
      commit_q <= 1'b0;
      rewind_q <= 1'b0;
    end else begin
      take_q <= take;
      commit_q <= commit_i && phase_b_q;
      rewind_q <= rewind_i && phase_b_q;
    end
    if (take) begin
      start_q <= start_i;
      end_q <= end_i;
    end
  end

  // reference list: the tail and the end of the last window, speculative and committed
  slot_t spec_slot_q;
  time_t spec_end_q;
  logic spec_overflow_q;
  slot_t commit_slot_q;
  time_t commit_end_q;
  logic commit_overflow_q;
  logic final_q;
  time_t clipped;
  logic dropped;
  logic fits;
  logic expect_push;

  assign clipped = (start_q < spec_end_q) ? spec_end_q : start_q;
  assign dropped = (clipped >= end_q);
  assign fits = (spec_slot_q < windows_q) && !final_q;
  assign expect_push = take_q && !dropped && fits;

  always_ff @(posedge clk_i) begin
    if (job_start) begin
      spec_slot_q <= '0;
      spec_end_q <= '0;
      spec_overflow_q <= 1'b0;
      commit_slot_q <= '0;
      commit_end_q <= '0;
      commit_overflow_q <= 1'b0;
      final_q <= 1'b0;
    end else if (take_q && !dropped) begin
      if (fits) begin
        spec_slot_q <= spec_slot_q + 1'b1;
        spec_end_q <= end_q;
      end else begin
        spec_overflow_q <= 1'b1;
      end
    end else if (commit_q) begin
      commit_slot_q <= spec_slot_q;
      commit_end_q <= spec_end_q;
      commit_overflow_q <= spec_overflow_q;
      final_q <= final_q || spec_overflow_q;
    end else if (rewind_q) begin
      spec_slot_q <= commit_slot_q;
      spec_end_q <= commit_end_q;
      spec_overflow_q <= commit_overflow_q;
    end
  end

  // writes still owed, in list order
  expect_t expect_q[ExpectDepth];
  logic [LevelBits-1:0] expect_level_q;
  logic [LevelBits-1:0] expect_slot;
  expect_t head;

  assign head = expect_q[0];
  assign expect_slot = expect_level_q - LevelBits'(sent);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      expect_level_q <= '0;
    end else begin
      if (sent) begin
        for (int unsigned i = 0; i + 1 < ExpectDepth; i++) begin
          expect_q[i] <= expect_q[i+1];
        end
      end
      if (expect_push) begin
        expect_q[expect_slot[1:0]] <= '{slot: spec_slot_q, start_time: clipped, end_time: end_q};
      end
      expect_level_q <= expect_level_q + LevelBits'(expect_push) - LevelBits'(sent);
    end
  end

  // one past the highest slot placed, so that a slot written again shows
  slot_t placed_q;

  always_ff @(posedge clk_i) begin
    if (job_start) begin
      placed_q <= '0;
    end else if (expect_push && spec_slot_q >= placed_q) begin
      placed_q <= spec_slot_q + 1'b1;
    end
  end

  // writes without their response
  logic [2:0] unacked_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      unacked_q <= '0;
    end else begin
      unacked_q <= unacked_q + 3'(sent) - 3'(ack_valid_i);
    end
  end

  // environment: the merge sends windows and pulses apart, the dma holds a write it has no room
  // for and answers only writes it took
  always @(posedge clk_i) begin
    assume (windows_i != '0 && windows_i <= SlotBits'(MaxWindows));
    assume (base_i[BeatShift-1:0] == '0);
    assume (base_i <= ~(AddrWidth'(windows_i) << WindowShift) + 1'b1);
    assume (!(commit_i && rewind_i));
    assume (!take || (!commit_i && !rewind_i));
    assume (!job_start || (!commit_i && !rewind_i && !res_valid_i));
    assume (!wr_ready_i || unacked_q <= 3'(Outstanding));
    assume (!ack_valid_i || unacked_q != '0 || sent);
  end

`ifdef FV_PROGRESS
  // a dma that takes every write and answers it a cycle later
  always @(posedge clk_i) begin
    assume (wr_ready_i);
    assume (ack_valid_i == (unacked_q != '0));
  end

  always @(posedge clk_i) begin
    if (rst_n && started_q) begin
      // every window is taken when offered and leaves as a write two cycles later
      assert (!phase_b || job_start || res_ready);
      assert (expect_level_q <= LevelBits'(1));
    end
  end
`endif

  logic [AddrWidth-1:0] write_addr;
  logic [AddrWidth-1:0] expect_addr;
  logic upper;
  logic wr_valid_q;
  logic wr_ready_q;
  wr_cmd_t wr_cmd_q;
  logic commit_done_q;
  logic commit_overflow_q1;

  assign upper = (wr_cmd.strb == ~LowerHalf);
  assign write_addr = wr_cmd.addr + (upper ? AddrWidth'(JoinWindowBytes) : '0);
  assign expect_addr = base_q + (AddrWidth'(head.slot) << WindowShift);

  always_ff @(posedge clk_i) begin
    wr_valid_q <= wr_valid;
    wr_ready_q <= wr_ready_i;
    wr_cmd_q <= wr_cmd;
    commit_done_q <= commit_done && !job_start;
    commit_overflow_q1 <= commit_overflow;
  end

  always @(posedge clk_i) begin
    if (rst_n && started_q) begin
      // each write is the next one owed, at its slot and with its clipped times
      assert (expect_level_q == LevelBits'(u_dut.queue_level) && expect_level_q <= LevelBits'(2));
      assert (!wr_valid || expect_level_q != '0);
      assert (!wr_valid || wr_cmd.strb == LowerHalf || wr_cmd.strb == ~LowerHalf);
      assert (!wr_valid || write_addr == expect_addr);
      assert (!wr_valid || wr_cmd.data == {JoinWindowsPerBeat{TimeWidth'(head.end_time),
                                                             TimeWidth'(head.start_time)}});

      // every write lies inside the area
      assert (!wr_valid || (write_addr >= base_q &&
                            write_addr - base_q < (AddrWidth'(windows_q) << WindowShift)));

      // the counts and the overflow flags follow the reference list
      assert (windows_written == JoinWindowIndexWidth'(commit_slot_q));
      assert (u_dut.spec_q.count == JoinWindowIndexWidth'(spec_slot_q));
      assert (join_overflow == final_q);
      assert (commit_overflow == (final_q || spec_overflow_q));

      // the writer's own assertions
      assert (!(wr_valid_q && !wr_ready_q) || (wr_valid && wr_cmd == wr_cmd_q));
      assert (!u_dut.write || u_dut.queue_ready);
      assert (!u_dut.in_valid_q || (!u_dut.commit_q1 && !u_dut.rewind_q1));
      assert (u_dut.pending_q == unacked_q[1:0] && unacked_q <= 3'(Outstanding + 1));
      assert (!wr_valid || u_dut.queue_head.window.start_time < u_dut.queue_head.window.end_time);
      assert (u_dut.spec_q.count + u_dut.spec_q.left == u_dut.commit_q.count + u_dut.commit_q.left);
      assert (!commit_done || (!u_dut.in_valid_q && !u_dut.rewind_q1));
      assert (!u_dut.spec_q.overflow || u_dut.spec_q.left == '0);
      assert (!join_overflow || commit_overflow);
      assert (!(commit_done_q && commit_overflow_q1) || join_overflow);
      assert (!join_overflow || !u_dut.write);
      assert (!u_dut.write || u_dut.window.start_time >= u_dut.spec_q.last_end);
    end
  end

  // induction strengthening, the writer's state against the reference
  typedef logic [AddrWidth-1:BeatShift] line_t;

  function automatic line_t slot_line(input slot_t slot);
    return line_t'(base_q >> BeatShift) + line_t'(slot >> 1);
  endfunction

  typedef struct packed {
    line_t line;
    logic upper;
    window_t window;
  } queued_t;

  function automatic queued_t queued(input expect_t entry);
    return '{
      line: slot_line(entry.slot),
      upper: entry.slot[0],
      window: '{end_time: TimeWidth'(entry.end_time), start_time: TimeWidth'(entry.start_time)}
    };
  endfunction

  always @(posedge clk_i) begin
    if (rst_n && started_q) begin
      assert (windows_q != '0 && windows_q <= SlotBits'(MaxWindows));
      assert (base_q[BeatShift-1:0] == '0);
      assert (base_q <= ~(AddrWidth'(windows_q) << WindowShift) + 1'b1);
      assert (u_dut.in_valid_q == take_q && u_dut.commit_q1 == commit_q && u_dut.rewind_q1 == rewind_q);
      assert (!take_q || (u_dut.in_q.start_time == TimeWidth'(start_q) &&
                          u_dut.in_q.end_time == TimeWidth'(end_q)));
      assert (!(take_q && (commit_q || rewind_q)) && !(commit_q && rewind_q));
      assert (!(take_q || commit_q || rewind_q) || phase_b_q);

      assert (spec_slot_q <= windows_q && commit_slot_q <= windows_q);
      assert (!spec_overflow_q || spec_slot_q == windows_q);
      assert (!commit_overflow_q || commit_slot_q == windows_q);
      assert (!final_q || (commit_overflow_q && spec_overflow_q));
      assert (u_dut.spec_q.line == slot_line(spec_slot_q) && u_dut.spec_q.upper == spec_slot_q[0]);
      assert (u_dut.spec_q.left == JoinWindowIndexWidth'(windows_q - spec_slot_q));
      assert (u_dut.spec_q.last_end == TimeWidth'(spec_end_q));
      assert (u_dut.spec_q.overflow == spec_overflow_q);
      assert (u_dut.commit_q.line == slot_line(commit_slot_q) &&
              u_dut.commit_q.upper == commit_slot_q[0]);
      assert (u_dut.commit_q.count == JoinWindowIndexWidth'(commit_slot_q));
      assert (u_dut.commit_q.left == JoinWindowIndexWidth'(windows_q - commit_slot_q));
      assert (u_dut.commit_q.last_end == TimeWidth'(commit_end_q));
      assert (u_dut.commit_q.overflow == commit_overflow_q);
      assert (u_dut.overflow_q == final_q);

      assert (u_dut.write == expect_push);
      assert (!u_dut.write || (u_dut.spec_q.line == slot_line(spec_slot_q) &&
                               u_dut.window.start_time == TimeWidth'(clipped)));
      assert (u_dut.u_queue.g_flops.write_index_q ==
              u_dut.u_queue.g_flops.read_index_q + u_dut.u_queue.g_flops.level_q[0]);
      for (int unsigned i = 0; i < 2; i++) begin
        if (LevelBits'(i) < expect_level_q) begin
          assert (expect_q[i].slot < windows_q);
          assert (expect_q[i].start_time < expect_q[i].end_time);
          assert (queued_t'(u_dut.u_queue.g_flops.mem_q[u_dut.u_queue.g_flops.read_index_q ^ i[0]])
                  == queued(expect_q[i]));
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && started_q) begin
      cover (join_overflow && expect_level_q == '0 && idle);
      cover (rewind_q && spec_overflow_q && !commit_overflow_q);
      cover (sent && head.slot < placed_q && commit_slot_q != '0);
    end
  end

endmodule
