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
  output logic                                      idle_o
);

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned WindowShift = $clog2(JoinWindowBytes);
  localparam int unsigned CountWidth = JoinWindowIndexWidth;
  // the writer's own command register and every write the dma can hold
  localparam int unsigned PendingWidth = $clog2(Cfg.write_outstanding + 2);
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

  place_t first_place;
  place_t spec_q;
  place_t commit_q;
  logic overflow_q;
  count_t capacity;

  logic active;
  logic take;
  logic take_commit;
  logic take_rewind;
  logic clip;
  logic empty;
  logic room;
  logic write;
  logic spill;
  window_t window;

  logic out_valid_q;
  wr_cmd_t out_cmd_q;
  logic out_free;
  logic [PendingWidth-1:0] pending_q;

  // area in windows, at most what the count can hold
  assign capacity = (job_i.join_size[AddrWidth-1:WindowShift+CountWidth] != '0) ? '1
      : job_i.join_size[WindowShift+CountWidth-1:WindowShift];

  assign active = job_i.join_phase_b;
  assign out_free = !out_valid_q || wr_ready_i;
  assign res_ready_o = out_free;
  assign take = res_valid_i && res_ready_o && active;
  assign take_commit = res_commit_i && active;
  assign take_rewind = res_rewind_i && active;

  // The three compares run side by side, so a window is placed in the cycle it is taken and a
  // commit or rewind in the next cycle already sees it.
  assign clip = res_i.start_time < spec_q.last_end;
  assign empty = (res_i.start_time >= res_i.end_time) || (spec_q.last_end >= res_i.end_time);
  assign room = (spec_q.left != '0);
  assign write = take && !empty && room && !overflow_q;
  assign spill = take && !empty && !room;

  assign window = '{
      end_time: res_i.end_time,
      start_time: clip ? spec_q.last_end : res_i.start_time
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_q <= '0;
      commit_q <= '0;
      overflow_q <= 1'b0;
    end else if (job_start_i) begin
      spec_q <= first_place;
      commit_q <= first_place;
      overflow_q <= 1'b0;
    end else if (write) begin
      spec_q.line <= spec_q.upper ? spec_q.line + 1'b1 : spec_q.line;
      spec_q.upper <= !spec_q.upper;
      spec_q.count <= spec_q.count + 1'b1;
      spec_q.left <= spec_q.left - 1'b1;
      spec_q.last_end <= res_i.end_time;
    end else if (spill) begin
      spec_q.overflow <= 1'b1;
    end else if (take_rewind) begin
      spec_q <= commit_q;
    end else if (take_commit) begin
      commit_q <= spec_q;
      if (spec_q.overflow) begin
        overflow_q <= 1'b1;
      end
    end
  end

  // command register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      out_cmd_q.addr <= {spec_q.line, BeatShift'(0)};
      out_cmd_q.data <= {JoinWindowsPerBeat{window}};
      out_cmd_q.strb <= spec_q.upper ? ~LowerHalf : LowerHalf;
    end
  end

  assign wr_valid_o = out_valid_q;
  assign wr_cmd_o   = out_cmd_q;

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
  assign idle_o = !out_valid_q && (pending_q == '0);

  // assertions
  command_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
    wr_cmd_o
  ));

  pulses_apart_from_windows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !res_commit_i && !res_rewind_i);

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
    wr_valid_o |-> out_cmd_q.data[TimeWidth-1:0] < out_cmd_q.data[2*TimeWidth-1:TimeWidth]);

  windows_in_area :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spec_q.count + spec_q.left == commit_q.count + commit_q.left);

  no_write_after_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow_q |-> !write);

  windows_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write |-> window.start_time >= spec_q.last_end);

  area_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write |-> job_i.join_base[BeatShift-1:0] == '0);

endmodule
