module mcs_merge
  import mcs_pkg::*;
#(
  // the merge has no sizes of its own but takes the configuration like every unit
  // verilator lint_off UNUSEDPARAM
  parameter mcs_cfg_t Cfg = DefaultCfg
  // verilator lint_on UNUSEDPARAM
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  // only the job ID and the join phase are used
  // verilator lint_off UNUSEDSIGNAL
  input  job_t           job_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic           job_start_i,
  input  logic           finish_i,
  output logic           finish_done_o,
  input  logic           commit_valid_i,
  // the summary is read for its status only
  // verilator lint_off UNUSEDSIGNAL
  input  commit_t        commit_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic           commit_ready_o,
  output logic           res_valid_o,
  output result_record_t res_o,
  input  logic           res_ready_i,
  output logic           res_commit_o,
  output logic           res_rewind_o,
  output logic           item_valid_o,
  output pattern_item_t  item_o,
  input  logic           item_ready_i
);

  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutLevelWidth = $clog2(OutDepth + 1);
  localparam int unsigned SampleTotalWidth = 32;

  typedef enum logic [2:0] {
    MergeRun,
    MergeSettle,
    MergeRestore,
    MergeFinish,
    MergeDone
  } merge_state_e;

  typedef struct packed {
    logic valid;
    logic recovery;
    logic [TimeWidth-1:0] start_time;
    logic [TimeWidth-1:0] end_time;
    logic [BlockIndexWidth-1:0] first_block;
    logic [BlockIndexWidth-1:0] last_block;
    logic [SampleTotalWidth-1:0] count;
    logic at_last;
  } interval_t;

  merge_state_e state_q;
  interval_t open_q;
  interval_t copy_q;
  logic [BlockIndexWidth-1:0] block_q;
  logic block_ok_q;
  logic finish_pending_q;
  logic closing_q;
  logic close_pending_q;

  logic phase_b;
  logic accept;
  logic is_interval;
  logic joins;
  logic gap;
  logic settled;
  logic out_push;
  pattern_item_kind_e out_kind;
  // the valid and at_last flags of a closed interval are not written out
  // verilator lint_off UNUSEDSIGNAL
  interval_t out_interval;
  // verilator lint_on UNUSEDSIGNAL
  pattern_item_t out_item;
  pattern_item_t head_item;
  logic head_valid;
  logic head_ready;
  logic bypass;
  logic queue_push;
  logic out_ready;
  logic [OutLevelWidth-1:0] out_level;
  logic drained;

  assign phase_b = job_i.join_phase_b;
  assign accept = commit_valid_i && commit_ready_o;
  assign is_interval = (commit_i.kind == CommitRecord) && (commit_i.record.kind == RecordInterval);
  assign drained = (out_level == '0) && !close_pending_q;
  assign settled = (state_q == MergeSettle) && drained;

  // join rule across adjacent blocks, within one class
  assign joins = open_q.valid && open_q.at_last && commit_i.record.at_first &&
                 (open_q.recovery == commit_i.record.recovery) &&
                 (open_q.last_block + 1'b1 == block_q) &&
                 (open_q.end_time >= commit_i.record.start_time);

  assign gap = open_q.valid && (open_q.last_block + 1'b1 != commit_i.index);

  // one push per cycle
  always_comb begin
    out_push = 1'b0;
    out_kind = ItemInterval;
    out_interval = open_q;
    if (close_pending_q) begin
      out_push = out_ready;
      out_interval = copy_q;
    end else begin
      unique case (state_q)
        MergeRun: begin
          if (accept && commit_i.kind == CommitStart) begin
            out_push = gap || !phase_b;
            out_kind = phase_b ? ItemInterval : ItemStart;
          end else if (accept && is_interval) begin
            out_push = open_q.valid && !joins;
          end
        end
        MergeSettle: begin
          out_push = drained && !phase_b;
          out_kind = block_ok_q ? ItemCommit : ItemRewind;
        end
        MergeRestore: begin
          out_push = copy_q.valid;
          out_interval = copy_q;
        end
        MergeFinish: begin
          out_push = open_q.valid && out_ready;
        end
        default: ;
      endcase
    end
  end

  // after a start that closes the open interval, the next commit cannot push unless an interval
  // was opened since, so the stream holds only in that case
  assign commit_ready_o = (state_q == MergeRun) && out_ready && !(close_pending_q && open_q.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MergeRun;
      open_q <= '0;
      copy_q <= '0;
      block_q <= '0;
      block_ok_q <= 1'b0;
      finish_pending_q <= 1'b0;
      closing_q <= 1'b0;
      close_pending_q <= 1'b0;
    end else if (job_start_i) begin
      state_q <= MergeRun;
      open_q <= '0;
      copy_q <= '0;
      block_q <= '0;
      block_ok_q <= 1'b0;
      finish_pending_q <= 1'b0;
      closing_q <= 1'b0;
      close_pending_q <= 1'b0;
    end else begin
      if (finish_i) begin
        finish_pending_q <= 1'b1;
      end

      if (close_pending_q && out_ready) begin
        close_pending_q <= 1'b0;
      end

      unique case (state_q)
        MergeRun: begin
          if (accept) begin
            unique case (commit_i.kind)
              CommitStart: begin
                copy_q  <= open_q;
                block_q <= commit_i.index;
                if (gap) begin
                  open_q.valid <= 1'b0;
                  close_pending_q <= !phase_b;
                end
              end
              CommitRecord: begin
                if (is_interval) begin
                  if (joins) begin
                    open_q.end_time <= commit_i.record.end_time;
                    open_q.last_block <= block_q;
                    open_q.count <= open_q.count + SampleTotalWidth'(commit_i.record.count);
                    open_q.at_last <= commit_i.record.at_last;
                  end else begin
                    open_q.valid <= 1'b1;
                    open_q.recovery <= commit_i.record.recovery;
                    open_q.start_time <= commit_i.record.start_time;
                    open_q.end_time <= commit_i.record.end_time;
                    open_q.first_block <= block_q;
                    open_q.last_block <= block_q;
                    open_q.count <= SampleTotalWidth'(commit_i.record.count);
                    open_q.at_last <= commit_i.record.at_last;
                  end
                end
              end
              CommitEnd: begin
                block_ok_q <= (commit_i.summary.status == StatusOk);
                state_q <= MergeSettle;
              end
              default: ;
            endcase
          end else if (finish_pending_q || finish_i) begin
            state_q <= MergeFinish;
          end
        end

        // pulses and markers wait until the receiver has taken every record before them
        MergeSettle: begin
          if (drained) begin
            if (block_ok_q) begin
              state_q <= closing_q ? MergeDone : MergeRun;
            end else begin
              open_q  <= '0;
              state_q <= MergeRestore;
            end
          end
        end

        MergeRestore: begin
          block_ok_q <= 1'b1;
          state_q <= MergeSettle;
        end

        MergeFinish: begin
          if (out_ready && !close_pending_q) begin
            open_q.valid <= 1'b0;
            block_ok_q <= 1'b1;
            closing_q <= 1'b1;
            state_q <= MergeSettle;
          end
        end

        MergeDone: begin
        end

        default: state_q <= MergeRun;
      endcase
    end
  end

  // pulses only in the b phase, every other job gets them as markers in the item stream
  assign res_commit_o  = settled && block_ok_q && phase_b;
  assign res_rewind_o  = settled && !block_ok_q && phase_b;
  assign finish_done_o = (state_q == MergeDone) && drained;

  // closed intervals and markers
  always_comb begin
    out_item = '0;
    out_item.kind = out_kind;
    if (out_kind == ItemInterval) begin
      out_item.recovery = out_interval.recovery;
      out_item.record.job_id = job_i.job_id;
      out_item.record.start_time = out_interval.start_time;
      out_item.record.end_time = out_interval.end_time;
      out_item.record.first_block = 32'(out_interval.first_block);
      out_item.record.last_block = 32'(out_interval.last_block);
      out_item.record.count = out_interval.count;
    end
  end

  mcs_fifo #(
    .data_t(pattern_item_t),
    .Depth (OutDepth)
  ) u_out_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (job_start_i),
    .push_valid_i(queue_push),
    .push_data_i (out_item),
    .push_ready_o(out_ready),
    .pop_valid_o (head_valid),
    .pop_data_o  (head_item),
    .pop_ready_i (head_ready),
    .level_o     (out_level)
  );

  // window writer in the b phase, pattern unit otherwise
  assign head_ready = phase_b ? res_ready_i : item_ready_i;
  assign res_valid_o = head_valid && phase_b;
  assign res_o = head_item.record;

  // An item goes straight to the pattern unit when the queue is empty, so that a record reaches
  // the write DMA in the cycle it did before the pattern unit's register stage was added.
  assign bypass = !phase_b && !head_valid;
  assign queue_push = out_push && !(bypass && item_ready_i);
  assign item_valid_o = bypass ? out_push : head_valid && !phase_b;
  assign item_o = bypass ? out_item : head_item;

  // assertions
  no_record_with_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (res_commit_o || res_rewind_o) |-> !(res_valid_o && res_ready_i));

  pulses_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(res_commit_o && res_rewind_o));

  push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_ready);

  rewind_then_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    res_rewind_o |=> !accept until res_commit_o);

  open_interval_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_q.valid |-> open_q.first_block <= open_q.last_block);

  block_stream_framed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && commit_i.kind == CommitRecord |-> block_q == commit_i.index);

  only_markers_outside_phase_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_b |-> !close_pending_q && !(out_push && out_kind != ItemInterval));

  no_second_push_on_pending_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    close_pending_q && accept |-> !(is_interval && open_q.valid && !joins) &&
      commit_i.kind != CommitStart);

  item_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    item_valid_o && !item_ready_i |=> item_valid_o && $stable(
    item_o
  ));

endmodule
