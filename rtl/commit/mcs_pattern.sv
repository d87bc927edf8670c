module mcs_pattern
  import mcs_pkg::*;
#(
  // the unit has no sizes of its own but takes the configuration like every unit
  // verilator lint_off UNUSEDPARAM
  parameter mcs_cfg_t Cfg = DefaultCfg
  // verilator lint_on UNUSEDPARAM
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  // only the pattern fields, the join phase and the job ID are used
  // verilator lint_off UNUSEDSIGNAL
  input  job_t           job_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic           job_start_i,
  input  logic           item_valid_i,
  input  pattern_item_t  item_i,
  output logic           item_ready_o,
  output logic           res_valid_o,
  output result_record_t res_o,
  input  logic           res_ready_i,
  output logic           res_commit_o,
  output logic           res_rewind_o,
  input  logic           finish_done_i,
  output logic           finish_done_o
);

  localparam int unsigned SampleTotalWidth = 32;
  localparam int unsigned DifferenceWidth = TimeWidth + 2;

  typedef enum logic [1:0] {
    OutRecord,
    OutCommit,
    OutRewind
  } out_kind_e;

  typedef struct packed {
    logic valid;
    logic [TimeWidth-1:0] start_time;
    logic [TimeWidth-1:0] end_time;
    logic [TimeWidth-1:0] deadline;
    logic [SampleTotalWidth-1:0] count;
    logic joined;
  } wait_t;

  logic pattern;
  logic advance;
  logic take;

  logic length_valid_q;
  pattern_item_t length_item_q;
  logic deadline_valid_q;
  pattern_item_t deadline_item_q;
  logic deadline_long_q;
  logic match_valid_q;
  pattern_item_t match_item_q;
  logic match_long_q;
  logic [TimeWidth-1:0] match_deadline_q;

  wait_t wait_q;
  wait_t copy_q;
  logic copy_valid_q;

  logic out_valid_q;
  out_kind_e out_kind_q;
  result_record_t out_record_q;

  logic [DifferenceWidth-1:0] row_sum;
  logic [DifferenceWidth-1:0] row_carry;
  logic [DifferenceWidth-1:0] row_end;
  logic [DifferenceWidth-1:0] row_start;
  logic [DifferenceWidth-1:0] row_hold;
  // the low bit only carries the second one into the sum
  // verilator lint_off UNUSEDSIGNAL
  logic [DifferenceWidth:0] difference;
  // verilator lint_on UNUSEDSIGNAL
  logic long_hold;

  logic [TimeWidth:0] deadline_sum;
  logic [TimeWidth-1:0] deadline;

  logic match_interval;
  logic match_hold;
  logic [TimeWidth-1:0] recovery_start;
  logic in_time;
  logic episode;
  result_record_t episode_record;

  logic next_valid;
  out_kind_e next_kind;
  result_record_t next_record;

  assign pattern = job_i.pattern_job;
  assign advance = !out_valid_q || (out_kind_q != OutRecord) || res_ready_i;
  assign item_ready_o = advance;
  assign take = item_valid_i && advance;

  // length, sign of e - s - T in one carry-save row and one adder
  assign row_end = DifferenceWidth'(length_item_q.record.end_time);
  assign row_start = ~DifferenceWidth'(length_item_q.record.start_time);
  assign row_hold = ~DifferenceWidth'(job_i.hold_min);
  assign row_sum = row_end ^ row_start ^ row_hold;
  assign row_carry = {
    (row_end[DifferenceWidth-2:0] & row_start[DifferenceWidth-2:0]) |
    (row_end[DifferenceWidth-2:0] & row_hold[DifferenceWidth-2:0]) |
    (row_start[DifferenceWidth-2:0] & row_hold[DifferenceWidth-2:0]),
    1'b1
  };

  // both inverted operands owe a one, the carry row takes the first and the low bit the second
  mcs_carry_select #(
    .Width(DifferenceWidth + 1)
  ) u_length_add (
    .a_i  ({row_sum, 1'b1}),
    .b_i  ({row_carry, 1'b1}),
    .sum_o(difference)
  );

  assign long_hold = !difference[DifferenceWidth];

  // deadline, e + U held at the end of time
  mcs_carry_select #(
    .Width(TimeWidth + 1)
  ) u_deadline_add (
    .a_i  ({1'b0, deadline_item_q.record.end_time}),
    .b_i  ({1'b0, job_i.recovery_wait}),
    .sum_o(deadline_sum)
  );

  assign deadline = deadline_sum[TimeWidth] ? '1 : deadline_sum[TimeWidth-1:0];

  // match against the waiting hold
  assign match_interval = match_valid_q && (match_item_q.kind == ItemInterval);
  assign match_hold = match_interval && !match_item_q.recovery;
  assign recovery_start = match_item_q.record.start_time;
  assign in_time = recovery_start <= wait_q.deadline;
  assign episode = match_interval && match_item_q.recovery && wait_q.valid && in_time;

  always_comb begin
    episode_record = '0;
    episode_record.start_time = wait_q.start_time;
    episode_record.end_time = wait_q.end_time;
    episode_record.first_block = recovery_start[31:0];
    episode_record.last_block = recovery_start[63:32];
    episode_record.count = wait_q.count;
    episode_record.job_id = job_i.job_id;
    episode_record.flags[EpisodeFlagEpisode] = 1'b1;
    episode_record.flags[EpisodeFlagJoined] = wait_q.joined;
  end

  // output register input, from the item itself in other jobs
  always_comb begin
    next_valid  = 1'b0;
    next_kind   = OutRecord;
    next_record = '0;
    if (pattern) begin
      next_record = episode_record;
      if (match_valid_q) begin
        unique case (match_item_q.kind)
          ItemInterval: next_valid = episode;
          ItemCommit: begin
            next_valid = 1'b1;
            next_kind  = OutCommit;
          end
          ItemRewind: begin
            next_valid = 1'b1;
            next_kind  = OutRewind;
          end
          default: ;
        endcase
      end
    end else begin
      next_record = item_i.record;
      if (take) begin
        unique case (item_i.kind)
          ItemInterval: next_valid = 1'b1;
          ItemCommit: begin
            next_valid = 1'b1;
            next_kind  = OutCommit;
          end
          ItemRewind: begin
            next_valid = 1'b1;
            next_kind  = OutRewind;
          end
          default: ;
        endcase
      end
    end
  end

  // stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_valid_q <= 1'b0;
      deadline_valid_q <= 1'b0;
      match_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_kind_q <= OutRecord;
    end else if (job_start_i) begin
      length_valid_q <= 1'b0;
      deadline_valid_q <= 1'b0;
      match_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_kind_q <= OutRecord;
    end else if (advance) begin
      length_valid_q <= take && pattern;
      deadline_valid_q <= length_valid_q;
      match_valid_q <= deadline_valid_q;
      out_valid_q <= next_valid;
      out_kind_q <= next_kind;
    end
  end

  // stage contents
  always_ff @(posedge clk_i) begin
    if (advance) begin
      length_item_q <= item_i;
      deadline_item_q <= length_item_q;
      deadline_long_q <= long_hold;
      match_item_q <= deadline_item_q;
      match_long_q <= deadline_long_q;
      match_deadline_q <= deadline;
      out_record_q <= next_record;
    end
  end

  // waiting hold and its copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      copy_q <= '0;
      copy_valid_q <= 1'b0;
    end else if (job_start_i) begin
      wait_q <= '0;
      copy_q <= '0;
      copy_valid_q <= 1'b0;
    end else if (advance && match_valid_q) begin
      unique case (match_item_q.kind)
        ItemInterval: begin
          if (match_hold && match_long_q) begin
            wait_q.valid <= 1'b1;
            wait_q.start_time <= match_item_q.record.start_time;
            wait_q.end_time <= match_item_q.record.end_time;
            wait_q.deadline <= match_deadline_q;
            wait_q.count <= match_item_q.record.count;
            wait_q.joined <= match_item_q.record.first_block != match_item_q.record.last_block;
          end else begin
            wait_q.valid <= 1'b0;
          end
        end
        ItemStart: begin
          copy_q <= wait_q;
          copy_valid_q <= 1'b1;
        end
        ItemCommit: begin
          copy_valid_q <= 1'b0;
        end
        ItemRewind: begin
          wait_q <= copy_q;
          copy_valid_q <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  assign res_valid_o = out_valid_q && (out_kind_q == OutRecord);
  assign res_o = out_record_q;
  assign res_commit_o = out_valid_q && (out_kind_q == OutCommit);
  assign res_rewind_o = out_valid_q && (out_kind_q == OutRewind);
  assign finish_done_o = finish_done_i && !item_valid_i && !length_valid_q && !deadline_valid_q &&
      !match_valid_q && !out_valid_q;

  // assertions
  item_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    item_valid_i && !item_ready_o |=> item_valid_i && $stable(
    item_i
  ));

  record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    res_valid_o && !res_ready_i |=> res_valid_o && $stable(
    res_o
  ));

  pulses_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(res_commit_o && res_rewind_o));

  no_record_with_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (res_commit_o || res_rewind_o) |-> !(res_valid_o && res_ready_i));

  no_item_in_phase_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    job_i.join_phase_b |-> !item_valid_i);

  hold_ends_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    pattern && item_valid_i && item_i.kind == ItemInterval && !item_i.recovery |->
      item_i.record.end_time > item_i.record.start_time);

  rewind_restores_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    advance && match_valid_q && match_item_q.kind == ItemRewind |-> copy_valid_q);

  finish_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    finish_done_o |-> !item_valid_i && !length_valid_q && !deadline_valid_q && !match_valid_q &&
      !out_valid_q);

  // marker order and the record last taken, decoded from the stream and kept out of synthesis
`ifndef SYNTHESIS
  logic block_open_q;
  logic commit_owed_q;
  result_record_t taken_record_q;
  logic [TimeWidth:0] check_length;
  logic [TimeWidth:0] check_deadline;
  logic [TimeWidth-1:0] check_recovery;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_open_q   <= 1'b0;
      commit_owed_q  <= 1'b0;
      taken_record_q <= '0;
    end else if (job_start_i) begin
      block_open_q   <= 1'b0;
      commit_owed_q  <= 1'b0;
      taken_record_q <= '0;
    end else if (take) begin
      unique case (item_i.kind)
        ItemStart: block_open_q <= 1'b1;
        ItemCommit: begin
          block_open_q  <= 1'b0;
          commit_owed_q <= 1'b0;
        end
        ItemRewind: begin
          block_open_q  <= 1'b0;
          commit_owed_q <= 1'b1;
        end
        default:   taken_record_q <= item_i.record;
      endcase
    end
  end

  assign check_length   = {1'b0, res_o.end_time} - {1'b0, res_o.start_time};
  assign check_deadline = {1'b0, res_o.end_time} + {1'b0, job_i.recovery_wait};
  assign check_recovery = {res_o.last_block, res_o.first_block};

  rewind_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    take && item_i.kind == ItemRewind |-> block_open_q);

  commit_after_rewind :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    take && item_i.kind == ItemStart |-> !commit_owed_q);

  start_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    take && item_i.kind == ItemStart |-> !block_open_q);

  episode_long :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    res_valid_o && pattern |-> res_o.end_time > res_o.start_time &&
      check_length >= {1'b0, job_i.hold_min});

  episode_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    res_valid_o && pattern |-> check_deadline[TimeWidth] ||
      check_recovery <= check_deadline[TimeWidth-1:0]);

  episode_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    res_valid_o && pattern |-> res_o.flags[EpisodeFlagEpisode] && res_o.flags[15:2] == '0);

  interval_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    res_valid_o && !pattern |-> res_o == taken_record_q);

  reset_state_clear :
  assert property (@(posedge clk_i) $rose(
    rst_ni
  ) |-> !block_open_q && !commit_owed_q && taken_record_q == '0);
`endif

endmodule
