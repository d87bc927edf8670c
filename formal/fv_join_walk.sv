module fv_join_walk
  import mcs_pkg::*;
(
  input logic                       clk_i,
  input logic [6:0]                 base_line_i,
  input logic [2:0]                 total_i,
  input logic [3:0][3:0]            start_i,
  input logic [3:0][3:0]            end_i,
  input logic                       bad_valid_i,
  input logic                       bad_beat_i,
  input logic                       abort_i,
  input logic                       cand_valid_i,
  input logic                       cand_final_i,
  input logic [3:0]                 cand_base_i,
  input logic                       cand_next_valid_i,
  input logic [3:0]                 cand_next_i,
  input logic                       cand_ready_i,
  input logic                       cmd_ready_i,
  input logic                       data_go_i
);

  localparam int unsigned Windows = 4;
  localparam int unsigned TimeBits = 4;
  localparam int unsigned SmallBits = 3;
  localparam int unsigned ModelDepth = 4;
  localparam int unsigned LevelBits = 3;
  localparam int unsigned BeatShift = $clog2(BeatBytes);

  typedef logic [TimeBits-1:0] time_t;
  typedef logic [SmallBits-1:0] small_t;

  typedef struct packed {
    small_t index;
    logic final_status;
    small_t first;
    small_t count;
    logic settled;
  } expect_t;

  // reset, then one A-phase join job, its list and faulty beat fixed for the whole run
  logic rst_n = 1'b0;
  logic started_q = 1'b0;
  logic job_start;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
    started_q <= rst_n;
  end

  assign job_start = rst_n && !started_q;

  logic [6:0] base_line_q;
  small_t total_q;
  time_t [Windows-1:0] start_q;
  time_t [Windows-1:0] end_q;
  logic bad_valid_q;
  logic bad_beat_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      base_line_q <= base_line_i;
      total_q <= total_i;
      start_q <= start_i;
      end_q <= end_i;
      bad_valid_q <= bad_valid_i;
      bad_beat_q <= bad_beat_i;
    end
  end

  logic [AddrWidth-1:0] base;
  job_t job;

  assign base = AddrWidth'({base_line_q, BeatShift'(0)});

  always_comb begin
    job = '0;
    job.join_job = 1'b1;
    job.join_base = base;
    job.window_total = JoinWindowIndexWidth'(total_q);
  end

  // candidates numbered in arrival order
  small_t index_q;
  block_t cand_in;

  always_comb begin
    cand_in = '0;
    cand_in.index = BlockIndexWidth'(index_q);
    cand_in.status = cand_final_i ? StatusOrder : StatusNone;
    cand_in.base_time = TimeWidth'(cand_base_i);
    cand_in.next_valid = cand_next_valid_i;
    cand_in.next_base = cand_next_valid_i ? TimeWidth'(cand_next_i) : '0;
  end

  logic cand_ready;
  logic out_valid;
  block_t out;
  logic cmd_valid;
  rd_cmd_t cmd;
  logic data_valid;
  rd_data_t data;
  logic window_error;
  logic stopped;
  logic idle;

  mcs_join_walk #(
    .Cfg(DefaultCfg)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .job_i            (job),
    .job_start_i      (job_start),
    .abort_i          (abort_i),
    .cand_valid_i     (cand_valid_i),
    .cand_i           (cand_in),
    .cand_ready_o     (cand_ready),
    .cand_valid_o     (out_valid),
    .cand_o           (out),
    .cand_ready_i     (cand_ready_i),
    .list_cmd_valid_o (cmd_valid),
    .list_cmd_o       (cmd),
    .list_cmd_ready_i (cmd_ready_i),
    .list_data_valid_i(data_valid),
    .list_data_i      (data),
    .window_error_o   (window_error),
    .stopped_o        (stopped),
    .idle_o           (idle)
  );

  // list memory, reads answered in order a beat at a time, the faulty beat failing every read
  logic cmd_take;
  logic [1:0] reads_q;
  logic [AddrWidth-1:0] read_addr_q[2];
  logic [BurstBeatsWidth-1:0] read_beats_q[2];
  logic [BurstBeatsWidth-1:0] beat_q;
  logic [AddrWidth-1:0] beat_addr;
  logic [AddrWidth-1:0] beat_index;
  logic beat_last;

  assign cmd_take = cmd_valid && cmd_ready_i;
  assign beat_addr = read_addr_q[0] + AddrWidth'({beat_q, BeatShift'(0)});
  assign beat_index = (beat_addr - base) >> BeatShift;
  assign beat_last = (beat_q + 1'b1 == read_beats_q[0]);
  assign data_valid = data_go_i && (reads_q != '0);

  function automatic window_t list_window(input logic [AddrWidth-1:0] index);
    window_t window;
    window = '0;
    if (index < AddrWidth'(total_q)) begin
      window.start_time = TimeWidth'(start_q[index[1:0]]);
      window.end_time = TimeWidth'(end_q[index[1:0]]);
    end
    return window;
  endfunction

  always_comb begin
    data = '0;
    data.data = {list_window({beat_index[AddrWidth-2:0], 1'b1}),
                 list_window({beat_index[AddrWidth-2:0], 1'b0})};
    data.error = bad_valid_q && (beat_index == AddrWidth'(bad_beat_q));
    data.last = beat_last;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      reads_q <= '0;
      beat_q <= '0;
    end else begin
      if (data_valid) begin
        beat_q <= beat_last ? '0 : beat_q + 1'b1;
        if (beat_last) begin
          read_addr_q[0] <= read_addr_q[1];
          read_beats_q[0] <= read_beats_q[1];
        end
      end
      if (cmd_take) begin
        if (reads_q == 2'd0 || (reads_q == 2'd1 && data_valid && beat_last)) begin
          read_addr_q[0] <= cmd.addr;
          read_beats_q[0] <= cmd.beats;
        end else begin
          read_addr_q[1] <= cmd.addr;
          read_beats_q[1] <= cmd.beats;
        end
      end
      reads_q <= reads_q + 2'(cmd_take) - 2'(data_valid && beat_last);
    end
  end

  // reference range of a candidate: its first window is the first that ends after its base, and
  // it takes the windows from there that start before its next bound, or all to the list's end
  function automatic expect_t reference(input small_t index, input logic final_status,
                                        input time_t base_time, input logic next_valid,
                                        input time_t next_base);
    expect_t entry;
    small_t ended;
    small_t starting;
    small_t bad_first;
    ended = '0;
    starting = '0;
    for (int unsigned i = 0; i < Windows; i++) begin
      if (small_t'(i) < total_q) begin
        ended = ended + small_t'(end_q[i] <= base_time);
        starting = starting + small_t'(start_q[i] < next_base);
      end
    end
    bad_first = bad_valid_q ? small_t'({bad_beat_q, 1'b0}) : total_q;
    entry.index = index;
    entry.final_status = final_status;
    entry.first = ended;
    entry.count = next_valid ? starting - ended : total_q - ended;
    // settled by the windows below the first bad one
    entry.settled = final_status || !bad_valid_q ||
        (next_valid ? (starting < bad_first) : (ended < bad_first));
    return entry;
  endfunction

  // candidates taken and not yet passed on, oldest first
  logic take;
  logic pass;
  expect_t model_q[ModelDepth];
  logic [LevelBits-1:0] level_q;
  logic [LevelBits-1:0] slot;
  expect_t head;
  logic abort_q;

  assign take = cand_valid_i && cand_ready;
  assign pass = out_valid && cand_ready_i;
  assign head = model_q[0];
  assign slot = level_q - LevelBits'(pass);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      level_q <= '0;
      index_q <= '0;
      abort_q <= 1'b0;
    end else begin
      if (pass) begin
        for (int unsigned i = 0; i + 1 < ModelDepth; i++) begin
          model_q[i] <= model_q[i+1];
        end
      end
      if (take) begin
        model_q[slot[1:0]] <= reference(index_q, cand_final_i, cand_base_i, cand_next_valid_i,
                                        cand_next_i);
        index_q <= index_q + 1'b1;
      end
      level_q <= level_q + LevelBits'(take) - LevelBits'(pass);
      abort_q <= abort_q || abort_i;
    end
  end

  // environment: a sorted list of windows that are not empty and do not overlap, candidates with
  // a next bound above their base, and an abort that holds once raised
  always @(posedge clk_i) begin
    assume (total_i <= small_t'(Windows));
    for (int unsigned i = 0; i < Windows; i++) begin
      assume (start_i[i] < end_i[i]);
      if (i + 1 < Windows) begin
        assume (end_i[i] <= start_i[i+1]);
      end
    end
    assume (!bad_valid_i || small_t'({bad_beat_i, 1'b0}) < total_i);
    assume (!cand_next_valid_i || cand_base_i < cand_next_i);
    assume (!abort_q || abort_i);
    assume (!job_start || (!abort_i && !cand_valid_i));
  end

  // registered outputs for the hold checks
  logic cmd_valid_q;
  logic cmd_ready_q;
  rd_cmd_t cmd_q;
  logic out_valid_q;
  logic cand_ready_q;
  block_t out_q;

  always_ff @(posedge clk_i) begin
    cmd_valid_q <= cmd_valid && !abort_i && started_q;
    cmd_ready_q <= cmd_ready_i;
    cmd_q <= cmd;
    out_valid_q <= out_valid && !abort_i && started_q;
    cand_ready_q <= cand_ready_i;
    out_q <= out;
  end

  always @(posedge clk_i) begin
    if (rst_n && started_q) begin
      // every candidate leaves once, in order, with its reference range
      assert (level_q <= LevelBits'(2));
      assert (!out_valid || level_q != '0);
      if (pass) begin
        assert (out.index == BlockIndexWidth'(head.index));
        if (abort_i) begin
          assert (out.status == StatusAborted);
        end else if (head.final_status) begin
          assert (out.status == StatusOrder);
          assert (out.first_window == '0 && out.window_count == '0);
        end else begin
          assert (head.settled);
          assert (out.window_count == JoinWindowIndexWidth'(head.count));
          assert (out.status == ((head.count == '0) ? StatusPruned : StatusNone));
          assert (head.count == '0 || out.first_window == JoinWindowIndexWidth'(head.first));
        end
      end

      // the walk stops only at an unsettled candidate, with every one before it passed on
      assert (!stopped || (window_error && level_q == LevelBits'(1) && !head.settled));
      assert (!window_error || abort_i || (bad_valid_q && level_q != '0 &&
                                           !model_q[level_q[1:0] - 2'd1].settled));

      // the walk's own assertions
      assert (!(cmd_valid_q && !cmd_ready_q) || abort_i || (cmd_valid && cmd == cmd_q));
      assert (!(out_valid_q && !cand_ready_q) || abort_i || (out_valid && out == out_q));
      assert (!cmd_valid || (32'(cmd.addr[9:0]) + 32'({cmd.beats, BeatShift'(0)}) <= BurstBytes
                             && cmd.beats != '0));
      assert (32'(u_dut.buffer_level) + 32'(u_dut.reserved_q) <= 64);
      assert (u_dut.mark_level == u_dut.buffer_level && (!u_dut.head_valid || u_dut.mark_valid));
      assert (!data_valid || u_dut.beats_q != '0);
      assert (abort_i || 32'(u_dut.drop_q) <= 32'(u_dut.beats_q) +
              (u_dut.cmd_valid_q ? 32'(u_dut.cmd_q.beats) : 0));
      assert (!u_dut.cmd_load || !u_dut.next_carry_q);
      assert (!stopped || (window_error && u_dut.join_q));
      assert (u_dut.state_q == '0 || !idle);
      assert (!u_dut.window_pop || (u_dut.head_valid && !u_dut.head_bad));
      assert (abort_i || !(u_dut.out_load && u_dut.walk_q.status == StatusNone) ||
              33'(u_dut.first_q) + 33'(u_dut.count_q) <= 33'(total_q));
    end
  end

  // a restart seen, and a candidate passed on with windows
  logic restarted_q;
  logic ranged_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      restarted_q <= 1'b0;
      ranged_q <= 1'b0;
    end else begin
      restarted_q <= restarted_q || u_dut.restart;
      ranged_q <= ranged_q || (pass && !abort_i && out.status == StatusNone);
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && started_q) begin
      cover (pass && !abort_i && restarted_q && out.window_count == 32'd2);
      cover (pass && !abort_i && !out.next_valid && out.window_count == 32'd2 && ranged_q);
      cover (pass && !abort_i && out.status == StatusPruned && ranged_q);
      cover (stopped && ranged_q);
      cover (pass && abort_i && ranged_q);
    end
  end

endmodule
