module fv_window_split
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
(
  input logic                            clk_i,
  input logic                            flush_i,
  input logic                            elem_valid_i,
  input logic [                1:0]      kind_i,
  input logic [                2:0]      count_i,
  input logic [                1:0]      gap_i,
  input logic [                1:0]      step_i,
  input logic                            out_ready_i,
  input logic [                3:0][5:0] bound_i,
  input logic                            timeout_i,
  input logic [PayloadPosWidth-1:0]      timeout_number_i
);

  localparam int unsigned TimeBits = 6;
  localparam int unsigned CountBits = 3;
  localparam int unsigned Depth = 2;
  localparam int unsigned OpenDepth = 8;
  localparam int unsigned OpenWidth = 4;
  localparam int unsigned SpanBits = 9;
  localparam int unsigned Stages = (CountBits + CountBits % 2) / 2;

  typedef logic [SpanBits-1:0] span_t;

  // reset, then two windows fixed for the whole run, start0 < end0 <= start1 < end1
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  logic [3:0][TimeBits-1:0] bound_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      bound_q <= bound_i;
    end
  end

  function automatic logic in_windows(input span_t time_value);
    return (span_t'(bound_q[0]) <= time_value && time_value < span_t'(bound_q[1])) ||
        (span_t'(bound_q[2]) <= time_value && time_value < span_t'(bound_q[3]));
  endfunction

  // the window tokens of one block, in order, from the start again after a flush
  logic [1:0] token_q;
  logic win_valid;
  logic win_ready;
  logic win_drop;
  logic win_wait;
  window_token_t win;

  assign win_valid = (token_q < 2'd2);

  always_comb begin
    win = '0;
    win.window.start_time = TimeWidth'(token_q[0] ? bound_q[2] : bound_q[0]);
    win.window.end_time = TimeWidth'(token_q[0] ? bound_q[3] : bound_q[1]);
    win.last = token_q[0];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n || flush_i) begin
      token_q <= '0;
    end else if (win_ready && win_valid) begin
      token_q <= token_q + 1'b1;
    end
  end

  // elements: runs, one or two samples and linear segments, each a small gap after the last one
  // taken, so that time order holds by construction
  logic [TimeBits-1:0] time_i;
  span_t last_q;
  logic started_q;
  elem_t elem;
  logic elem_ready;
  logic out_valid;
  elem_t out;
  span_t in_last;

  always_comb begin
    elem = '0;
    elem.kind = elem_kind_e'(kind_i);
    elem.count = SampleCountWidth'(count_i);
    elem.time_start = TimeWidth'(time_i);
    elem.step = TimeWidth'(step_i);
    elem.status = StatusOk;
  end

  assign time_i  = started_q ? TimeBits'(last_q + span_t'(gap_i) + 1'b1) : TimeBits'(gap_i);
  assign in_last = span_t'(time_i) + span_t'(count_i - 1'b1) * span_t'(step_i);

  mcs_window_split #(
    .TimeBits (TimeBits),
    .CountBits(CountBits),
    .PlanDepth(Depth),
    .CutDepth (Depth)
  ) u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .flush_i           (flush_i),
    .join_i            (1'b1),
    .value_edge_i      ('0),
    .value_edge_valid_i('0),
    .elem_valid_i      (elem_valid_i),
    .elem_i            (elem),
    .elem_last_i       (TimeWidth'(in_last)),
    .elem_ready_o      (elem_ready),
    .win_valid_i       (win_valid),
    .win_i             (win),
    .win_ready_o       (win_ready),
    .win_drop_o        (win_drop),
    .win_wait_o        (win_wait),
    .win_wait_pos_o    (),
    .timeout_i         (timeout_i),
    .timeout_number_i  (timeout_number_i),
    .cut_skip_valid_o  (),
    .cut_skip_o        (),
    .elem_valid_o      (out_valid),
    .elem_o            (out),
    .elem_ready_i      (out_ready_i)
  );

  // elements accepted and not yet wholly sent, oldest first, with the samples sent of the oldest
  logic accept;
  logic taken;
  logic [OpenDepth-1:0][1:0] open_kind_q;
  logic [OpenDepth-1:0][CountBits-1:0] open_count_q;
  logic [OpenDepth-1:0][TimeBits-1:0] open_time_q;
  logic [OpenDepth-1:0][1:0] open_step_q;
  logic [OpenWidth-1:0] open_level_q;
  logic [CountBits-1:0] sent_q;

  logic [CountBits-1:0] out_count;
  span_t out_time;
  span_t out_step;
  span_t out_last;
  logic head_done;
  logic head_new;
  logic [1:0] head_kind;
  logic [CountBits-1:0] head_count;
  logic [TimeBits-1:0] head_time;
  logic [1:0] head_step;
  logic pop;
  logic push;
  logic [OpenWidth-1:0] slot;

  assign accept = elem_valid_i && elem_ready && !flush_i;
  assign taken = out_valid && out_ready_i;
  assign out_count = out.count[CountBits-1:0];
  assign out_time = span_t'(out.time_start[TimeBits-1:0]);
  assign out_step = span_t'(out.step[TimeBits-1:0]);
  assign out_last = out_time + span_t'(out_count - 1'b1) * out_step;
  // an element that passes in the cycle it arrives is its own head
  assign head_new = (open_level_q == '0);
  assign head_kind = head_new ? kind_i : open_kind_q[0];
  assign head_count = head_new ? count_i : open_count_q[0];
  assign head_time = head_new ? time_i : open_time_q[0];
  assign head_step = head_new ? step_i : open_step_q[0];
  assign head_done = (sent_q + out_count == head_count);
  assign pop = taken && head_done && !head_new;
  assign push = accept && !(taken && head_done && head_new);
  assign slot = open_level_q - OpenWidth'(pop);

  always_ff @(posedge clk_i) begin
    if (!rst_n || flush_i) begin
      open_level_q <= '0;
      sent_q <= '0;
      started_q <= 1'b0;
    end else begin
      if (taken) begin
        sent_q <= head_done ? '0 : sent_q + out_count;
      end
      if (pop) begin
        for (int unsigned i = 0; i + 1 < OpenDepth; i++) begin
          open_kind_q[i]  <= open_kind_q[i+1];
          open_count_q[i] <= open_count_q[i+1];
          open_time_q[i]  <= open_time_q[i+1];
          open_step_q[i]  <= open_step_q[i+1];
        end
      end
      if (push) begin
        open_kind_q[slot]  <= kind_i;
        open_count_q[slot] <= count_i;
        open_time_q[slot]  <= time_i;
        open_step_q[slot]  <= step_i;
      end
      if (accept) begin
        last_q <= in_last;
        started_q <= 1'b1;
      end
      open_level_q <= open_level_q + OpenWidth'(push) - OpenWidth'(pop);
    end
  end

  // divider results against the dividend of their request, proven by the divider task; the
  // other tasks keep the divider itself, whose plain logic the solver follows more easily than a
  // free quotient held to the product
  localparam int unsigned ProductWidth = TimeBits + Stages * 2 + 1;

  logic [Stages-1:0][TimeBits-1:0] dividend_q;
  logic divide_fits;
  logic divide_ok;

  always_ff @(posedge clk_i) begin
    if (u_dut.div_valid_q) begin
      dividend_q[0] <= u_dut.div_dividend_q;
    end
    for (int unsigned s = 1; s < Stages; s++) begin
      if (u_dut.u_div.valid_q[s-1]) begin
        dividend_q[s] <= dividend_q[s-1];
      end
    end
  end

  assign divide_fits = ProductWidth'(dividend_q[Stages-1]) <
      (ProductWidth'(u_dut.rsp_divisor) << (2 * Stages));
  assign divide_ok = ProductWidth'(u_dut.rsp_quotient) * ProductWidth'(u_dut.rsp_divisor) +
      ProductWidth'(u_dut.rsp_remainder) == ProductWidth'(dividend_q[Stages-1]) &&
      u_dut.rsp_remainder < u_dut.rsp_divisor;

`ifdef FV_DIVIDER
  always @(posedge clk_i) begin
    if (rst_n) begin
      assert (!u_dut.rsp_valid || !divide_fits || divide_ok);
    end
  end
`endif

  // legal inputs: a good block of two windows, nonzero counts and steps, no sample past 63
  always @(posedge clk_i) begin
    assume (bound_q[0] < bound_q[1] && bound_q[1] <= bound_q[2] && bound_q[2] < bound_q[3]);
    assume (count_i != '0 && step_i != '0);
    assume (kind_i != ElemSamples || count_i <= 3'd2);
    assume (in_last <= span_t'(6'h3f));
    assume (!started_q || last_q + span_t'(gap_i) + 1'b1 <= span_t'(6'h3f));
  end

  // The bounded task has no end element, so every element belongs to the first block. The cover
  // task lets ends through to reach the timeout of a block at its end.
`ifndef FV_COVER
  always @(posedge clk_i) begin
    assume (kind_i != ElemEnd);
  end
`endif

  // watchdog timeouts
  logic [(1 << PayloadPosWidth)-1:0] timed_out_q;
  logic applied_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n || flush_i) begin
      timed_out_q <= '0;
      applied_q   <= 1'b0;
    end else begin
      if (timeout_i) begin
        timed_out_q[timeout_number_i] <= 1'b1;
      end
      if (u_dut.cut) begin
        applied_q <= 1'b1;
      end
    end
  end

  // The watchdog names the lane's decoding block or the block of the splitter's window wait, and
  // each block at most once in a job. Here a timeout comes at any time and names the walker's
  // block or the next one, the blocks whose elements the splitter can hold.
  always @(posedge clk_i) begin
    if (timeout_i) begin
      assume (!timed_out_q[timeout_number_i]);
      assume (timeout_number_i == u_dut.block_pos_q ||
              timeout_number_i == u_dut.block_pos_q + 1'b1);
    end
  end

`ifndef FV_DIVIDER
`ifndef FV_COVER
  always @(posedge clk_i) begin
    if (rst_n) begin
      // every division fits the quotient
      assert (!u_dut.rsp_valid || divide_fits);

      // only an end element drops windows
      assert (!win_drop);

      // no empty part, and the parts of each element follow one another and add up to it
      assert (!out_valid || out_count != '0);
      assert (open_level_q <= OpenWidth'(OpenDepth));
      if (taken) begin
        assert (!head_new || accept);
        assert (out.kind == elem_kind_e'(head_kind));
        assert (out_step == span_t'(head_step));
        assert (out_time == span_t'(head_time) + span_t'(sent_q) * span_t'(head_step));
        assert (sent_q + out_count <= head_count);
      end

      // each part's window bit is the window test of its first sample, and no window edge lies
      // inside a part of a run or a segment, until a timeout ends the block's window use
      if (!applied_q && taken && !(out.kind == ElemSamples && out_count == 3'd2)) begin
        assert (out.in_window == {2{in_windows(out_time)}});
        for (int unsigned b = 0; b < 4; b++) begin
          assert (!(out_time < span_t'(bound_q[b]) && span_t'(bound_q[b]) <= out_last));
        end
      end
      if (!applied_q && taken && out.kind == ElemSamples && out_count == 3'd2) begin
        assert (out.in_window == {in_windows(out_time + out_step), in_windows(out_time)});
      end

      // a timeout leaves the walker still in its cycle, holds until a flush as no block ends
      // here, stops the window wait and sends every later whole element out of the windows
      if (u_dut.cut) begin
        assert (!u_dut.wk_done && !u_dut.win_pop && !u_dut.plan_push);
        assert (!u_dut.issue_cut && !u_dut.issue_close && !u_dut.pair_split);
      end
      assert (u_dut.expired_q == applied_q);
      assert (!u_dut.expired_q || !win_wait);
      if (u_dut.expired_q && u_dut.plan_push && !u_dut.wk_end && !u_dut.wk_cut_q) begin
        assert (u_dut.plan_in.elem.in_window == 2'b00);
      end
    end
  end
`endif

  always @(posedge clk_i) begin
    if (rst_n) begin
      cover (taken && out.kind == ElemRun && sent_q != '0 && head_done);
      cover (taken && out.kind == ElemSamples && out_count == 3'd1 && sent_q == 3'd1);
`ifdef FV_COVER
      // a timed-out block that gave samples ends with windows still unused
      cover (u_dut.expired_q && u_dut.block_leave && u_dut.wk_seen_q && !u_dut.exhausted_q);
`endif
    end
  end
`endif

endmodule
