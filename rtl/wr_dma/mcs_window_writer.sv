module mcs_window_writer
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  // only the join phase and the join area are read
  // verilator lint_off UNUSEDSIGNAL
  input  job_t                                      job_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                      job_start_i,
  input  logic                                      res_valid_i,
  // only the times of a merged interval form a window
  // verilator lint_off UNUSEDSIGNAL
  input  result_record_t                            res_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                                      res_ready_o,
  input  logic                                      res_commit_i,
  input  logic                                      res_rewind_i,
  output logic                                      wr_valid_o,
  output wr_cmd_t                                   wr_cmd_o,
  input  logic                                      wr_ready_i,
  input  logic                                      ack_valid_i,
  output logic           [JoinWindowIndexWidth-1:0] windows_written_o,
  output logic                                      join_overflow_o,
  output logic                                      commit_done_o,
  output logic                                      commit_overflow_o,
  output logic                                      room_o,
  output logic                                      idle_o
);

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned WindowShift = $clog2(JoinWindowBytes);
  localparam int unsigned CountWidth = JoinWindowIndexWidth;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueLevelWidth = $clog2(QueueDepth + 1);
  // the dma's client register and every write it can hold
  localparam int unsigned PendingWidth = $clog2(Cfg.write_outstanding + 2);
  // more than the windows that can still be placed before the commit the reorder unit waits for
  localparam int unsigned RoomWindows = 8;
  localparam logic [BeatBytes-1:0] LowerHalf = BeatBytes'({JoinWindowBytes{1'b1}});

  typedef logic [AddrWidth-1:BeatShift] line_t;
  typedef logic [CountWidth-1:0] count_t;

  // everything a rewind restores
  typedef struct packed {
    line_t line;
    logic upper;
    count_t count;
    count_t left;
    logic [TimeWidth-1:0] last_end;
    logic overflow;
  } place_t;

  typedef struct packed {
    line_t line;
    logic upper;
    window_t window;
  } write_t;

  place_t first_place;
  place_t spec_q;
  place_t commit_q;
  logic overflow_q;
  count_t capacity;

  // taken windows and pulses, one cycle later
  logic active;
  logic take;
  logic in_valid_q;
  window_t in_q;
  logic commit_q1;
  logic rewind_q1;

  logic clip;
  logic empty;
  logic room;
  logic write;
  logic spill;
  window_t window;

  logic queue_ready;
  logic [QueueLevelWidth-1:0] queue_level;
  logic [QueueLevelWidth:0] queue_next;
  write_t queue_head;
  logic [PendingWidth-1:0] pending_q;
  logic room_q;

  // area in windows, at most what the count can hold
  assign capacity = (job_i.join_size[AddrWidth-1:WindowShift+CountWidth] != '0) ? '1
      : job_i.join_size[WindowShift+CountWidth-1:WindowShift];

  // A window is taken only when the queue will have room for it a cycle later, so the placing
  // stage never waits and a pulse, registered like a window, keeps its order behind them.
  assign active = job_i.join_phase_b;
  assign queue_next = (QueueLevelWidth + 1)'(queue_level) + (QueueLevelWidth + 1)'(in_valid_q)
      - (QueueLevelWidth + 1)'(wr_valid_o && wr_ready_i);
  assign res_ready_o = active && (queue_next < (QueueLevelWidth + 1)'(QueueDepth));
  assign take = res_valid_i && res_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      commit_q1  <= 1'b0;
      rewind_q1  <= 1'b0;
    end else if (job_start_i) begin
      in_valid_q <= 1'b0;
      commit_q1  <= 1'b0;
      rewind_q1  <= 1'b0;
    end else begin
      in_valid_q <= take;
      commit_q1  <= res_commit_i && active;
      rewind_q1  <= res_rewind_i && active;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      in_q <= '{end_time: res_i.end_time, start_time: res_i.start_time};
    end
  end

  // placing stage, the three compares side by side
  assign clip = in_q.start_time < spec_q.last_end;
  assign empty = (in_q.start_time >= in_q.end_time) || (spec_q.last_end >= in_q.end_time);
  assign room = (spec_q.left != '0);
  assign write = in_valid_q && !empty && room && !overflow_q;
  assign spill = in_valid_q && !empty && !room;

  assign window = '{
      end_time: in_q.end_time,
      start_time: clip ? spec_q.last_end : in_q.start_time
    };

  // speculative and committed places
  assign first_place = '{
      line: job_i.join_base[AddrWidth-1:BeatShift],
      upper: 1'b0,
      count: '0,
      left: capacity,
      last_end: '0,
      overflow: 1'b0
    };

  // pulses never meet a window in this stage, so they need not wait on its compares
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_q <= '0;
    end else if (job_start_i) begin
      spec_q <= first_place;
    end else if (rewind_q1) begin
      spec_q <= commit_q;
    end else if (write) begin
      spec_q.line <= spec_q.upper ? spec_q.line + 1'b1 : spec_q.line;
      spec_q.upper <= !spec_q.upper;
      spec_q.count <= spec_q.count + 1'b1;
      spec_q.left <= spec_q.left - 1'b1;
      spec_q.last_end <= in_q.end_time;
    end else if (spill) begin
      spec_q.overflow <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q   <= '0;
      overflow_q <= 1'b0;
    end else if (job_start_i) begin
      commit_q   <= first_place;
      overflow_q <= 1'b0;
    end else if (commit_q1) begin
      commit_q <= spec_q;
      if (spec_q.overflow) begin
        overflow_q <= 1'b1;
      end
    end
  end

  // window writes, the window in both halves of the beat and the strobes on its own
  mcs_fifo #(
    .data_t(write_t),
    .Depth (QueueDepth)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(write),
    .push_data_i ('{line: spec_q.line, upper: spec_q.upper, window: window}),
    .push_ready_o(queue_ready),
    .pop_valid_o (wr_valid_o),
    .pop_data_o  (queue_head),
    .pop_ready_i (wr_ready_i),
    .level_o     (queue_level)
  );

  assign wr_cmd_o = '{
      addr: {queue_head.line, BeatShift'(0)},
      data: {JoinWindowsPerBeat{queue_head.window}},
      strb: queue_head.upper ? ~LowerHalf : LowerHalf
    };

  // writes without their response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PendingWidth'(wr_valid_o && wr_ready_i) - PendingWidth'(ack_valid_i);
    end
  end

  assign windows_written_o = commit_q.count;
  assign join_overflow_o = overflow_q;
  assign idle_o = !in_valid_q && !commit_q1 && !rewind_q1 && (queue_level == '0) &&
      (pending_q == '0);

  // the commit being applied and the overflow it leaves, for the reorder unit's hold
  assign commit_done_o = commit_q1;
  assign commit_overflow_o = overflow_q || spec_q.overflow;

  // With this much room no commit still owed can spill, so the reorder unit need not wait.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
    end else if (job_start_i) begin
      room_q <= 1'b0;
    end else begin
      room_q <= spec_q.left >= count_t'(RoomWindows);
    end
  end

  assign room_o = room_q;

  // assertions
  command_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
    wr_cmd_o
  ));

  place_never_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> queue_ready);

  pulses_apart_from_windows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !res_commit_i && !res_rewind_i);

  pulse_apart_from_placing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_q |-> !commit_q1 && !rewind_q1);

  pulses_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(res_commit_i && res_rewind_i));

  ack_has_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_valid_i |-> pending_q != '0 || (wr_valid_o && wr_ready_i));

  pending_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(pending_q) <= Cfg.write_outstanding + 1);

  window_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_o |-> queue_head.window.start_time < queue_head.window.end_time);

  windows_in_area :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spec_q.count + spec_q.left == commit_q.count + commit_q.left);

  commit_after_placing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_done_o |-> !in_valid_q && !rewind_q1);

  no_room_after_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spec_q.overflow |-> spec_q.left == '0);

  commit_overflow_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) join_overflow_o |-> commit_overflow_o);

  commit_makes_overflow_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    commit_done_o && commit_overflow_o |=> join_overflow_o);

  no_write_after_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow_q |-> !write);

  windows_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write |-> window.start_time >= spec_q.last_end);

  area_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write |-> job_i.join_base[BeatShift-1:0] == '0);

  // the list tail, moved only by a write, a commit or a rewind
  write_inside_area :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write |-> {spec_q.line, spec_q.upper, WindowShift'(0)} - job_i.join_base < job_i.join_size);

  write_at_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write |-> {spec_q.line, spec_q.upper, WindowShift'(0)} ==
      job_i.join_base + (AddrWidth'(spec_q.count) << WindowShift));

  write_moves_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    write |=> spec_q.count == $past(spec_q.count) + 1'b1);

  tail_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    !write && !rewind_q1 |=> spec_q.count == $past(spec_q.count));

  commit_moves_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    commit_q1 |=> commit_q == $past(spec_q));

  rewind_restores_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    rewind_q1 |=> spec_q == $past(commit_q));

  commit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    !commit_q1 |=> commit_q == $past(commit_q));

  spill_sets_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    spill && !rewind_q1 |=> spec_q.overflow);

  overflow_only_on_spill :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    !spec_q.overflow && !spill && !rewind_q1 |=> !spec_q.overflow);

  final_overflow_only_on_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    !overflow_q && !(commit_q1 && spec_q.overflow) |=> !overflow_q);

endmodule
