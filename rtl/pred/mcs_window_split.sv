module mcs_window_split
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
#(
  parameter int unsigned TimeBits  = TimeWidth,
  parameter int unsigned CountBits = SampleCountWidth,
  parameter int unsigned PlanDepth = 16,
  parameter int unsigned CutDepth  = 16
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                flush_i,
  input  logic                                join_i,
  input  value_edge_t   [  MaxValueEdges-1:0] value_edge_i,
  input  logic          [  MaxValueEdges-1:0] value_edge_valid_i,
  input  logic                                elem_valid_i,
  input  elem_t                               elem_i,
  input  logic          [      TimeWidth-1:0] elem_last_i,
  output logic                                elem_ready_o,
  input  logic                                win_valid_i,
  input  window_token_t                       win_i,
  output logic                                win_ready_o,
  output logic                                win_drop_o,
  output logic                                win_wait_o,
  output logic          [PayloadPosWidth-1:0] win_wait_pos_o,
  input  logic                                timeout_i,
  input  logic          [PayloadPosWidth-1:0] timeout_number_i,
  output logic                                cut_skip_valid_o,
  output payload_skip_t                       cut_skip_o,
  output logic                                elem_valid_o,
  output elem_t                               elem_o,
  input  logic                                elem_ready_i
);

  localparam int unsigned QuotientBits = CountBits + CountBits % 2;
  localparam int unsigned CreditWidth = $clog2(CutDepth + 1);
  localparam int unsigned PlanLevelWidth = $clog2(PlanDepth + 1);
  localparam int unsigned TimeSegment = 16;

  typedef logic [TimeBits-1:0] stamp_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [ValueWidth-1:0] value_t;
  typedef logic [MaxValueEdges-1:0] edge_mask_t;

  typedef struct packed {
    elem_t  elem;
    stamp_t last;
  } slow_t;

  // arrival
  logic take;
  logic idle;
  logic no_window;
  logic window_real;
  stamp_t win_start;
  stamp_t win_end;
  stamp_t in_time;
  stamp_t in_last;
  stamp_t in_step;
  count_t in_count;
  logic in_single;
  logic in_pair;
  logic in_clear;
  logic in_inside;
  logic in_before_start;
  logic in_before_end;
  logic in_pass;
  logic [1:0] in_bits;
  logic bypass_valid;
  elem_t bypass_elem;
  logic direct;
  logic into_out;
  logic into_slow;

  // slow path: skid, element register, walker
  logic skid_ready;
  logic skid_valid;
  slow_t skid_out;
  logic m1_valid_q;
  elem_t m1_elem_q;
  stamp_t m1_last_q;
  logic [TimeBits:0] m1_end_q;
  logic m1_seen_q;
  logic m1_free;

  logic wk_valid_q;
  elem_t wk_elem_q;
  stamp_t wk_last_q;
  stamp_t wk_pos_q;
  logic wk_fresh_q;
  logic wk_first_q;
  logic wk_cut_q;
  value_t wk_second_q;
  edge_mask_t wk_under_first_q;
  edge_mask_t wk_under_last_q;
  logic wk_free;
  logic wk_load;

  stamp_t wk_time;
  logic wk_end;
  logic wk_single;
  logic wk_pair;
  logic start_ahead;
  logic end_passed;
  logic start_reached;
  logic end_reached;
  logic edge_reached;
  logic first_bit;
  logic exhausted_q;
  logic bad_q;
  logic start_done_q;
  logic credit_ok;

  // timeout of the walker's block, counted in blocks with windows
  logic timeout_q;
  logic [PayloadPosWidth-1:0] timeout_number_q;
  logic [PayloadPosWidth-1:0] block_pos_q;
  logic block_leave;
  logic none_head;
  logic cut;
  logic expired_q;
  logic cut_skip_valid_q;
  logic [PayloadPosWidth-1:0] cut_skip_pos_q;

  // window head, taken from the queue ahead of its use
  logic head_valid_q;
  window_token_t head_q;
  logic head_free;
  logic head_load;
  logic discard_q;
  logic stop_drop;

  // compares of the window in view with the walker, formed from the next state
  stamp_t next_start;
  stamp_t next_end;
  stamp_t next_pos;
  stamp_t next_last;
  logic [TimeBits:0] next_use_end;
  logic start_below_pos_q;
  logic start_at_pos_q;
  logic end_upto_pos_q;
  logic start_upto_last_q;
  logic end_upto_last_q;
  logic stop_q;

  // last sample element taken, whose end is where the block's window use ends
  logic track_valid_q;
  stamp_t track_last_q;
  stamp_t track_step_q;
  logic [TimeBits:0] track_end;
  logic end_enter;
  logic wk_seen_q;
  logic [TimeBits:0] wk_use_end_q;
  logic use_stop;

  logic wk_done;
  logic win_pop;
  logic issue_cut;
  logic issue_close;
  logic plan_push;
  logic pair_split;
  window_plan_t plan_in;

  // divisions
  logic div_valid_q;
  stamp_t div_dividend_q;
  stamp_t div_divisor_q;
  window_cut_tag_t div_tag_q;
  stamp_t start_dividend;
  stamp_t end_dividend;
  logic [CreditWidth-1:0] credit_q;

  logic rsp_valid;
  logic [QuotientBits-1:0] rsp_quotient;
  stamp_t rsp_remainder;
  stamp_t rsp_divisor;
  window_cut_tag_t rsp_tag;

  // assembly
  logic plan_room;
  logic [PlanLevelWidth-1:0] plan_level;
  logic cut_pop;
  logic part_valid;
  elem_t part;
  logic asm_load;

  logic out_free;
  logic out_valid_q;
  elem_t out_q;

  // window in view; a block whose windows are used up, or that has none, sees every sample out
  assign win_start = head_q.window.start_time[TimeBits-1:0];
  assign win_end = head_q.window.end_time[TimeBits-1:0];
  assign no_window = exhausted_q || expired_q || (head_valid_q && head_q.none);
  assign window_real = head_valid_q && !head_q.none && !exhausted_q && !expired_q;

  // arrival: first and last timestamps against both edges of the window
  assign in_time = elem_i.time_start[TimeBits-1:0];
  assign in_last = elem_last_i[TimeBits-1:0];
  assign in_step = elem_i.step[TimeBits-1:0];
  assign in_count = elem_i.count[CountBits-1:0];
  assign in_single = (in_count == count_t'(1));
  assign in_pair = (elem_i.kind == ElemSamples) && !in_single;
  assign in_clear = in_time < win_end;
  assign in_inside = win_start <= in_time;
  assign in_before_start = in_last < win_start;
  assign in_before_end = in_last < win_end;

  assign in_pass = (elem_i.kind != ElemEnd) && (no_window || (window_real && in_clear &&
      (in_single || ((in_inside || in_pair) ? in_before_end : in_before_start))));
  assign in_bits = no_window ? 2'b00 : (in_pair ? {!in_before_start, in_inside} : {2{in_inside}});

  assign idle = skid_ready && !m1_valid_q && !wk_valid_q && (plan_level == '0) && !out_valid_q &&
      (credit_q == '0);
  assign bypass_valid = join_i && elem_valid_i && idle && in_pass;

  always_comb begin
    bypass_elem = elem_i;
    bypass_elem.in_window = join_i ? in_bits : 2'b11;
  end

  assign take = elem_valid_i && elem_ready_o && !flush_i;
  assign direct = take && bypass_valid && elem_ready_i;
  assign into_out = take && bypass_valid && !elem_ready_i;
  assign into_slow = take && join_i && !bypass_valid;

  mcs_skid #(
    .data_t(slow_t)
  ) u_in_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (into_slow),
    .in_i       ('{elem: elem_i, last: in_last}),
    .in_ready_o (skid_ready),
    .out_valid_o(skid_valid),
    .out_o      (skid_out),
    .out_ready_i(m1_free)
  );

  // element register
  assign m1_free = !m1_valid_q || wk_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
    end else if (flush_i) begin
      m1_valid_q <= 1'b0;
    end else if (m1_free) begin
      m1_valid_q <= skid_valid;
    end
  end

  // Every sample element taken, on either path, is kept until the next one. An end element
  // takes the end of that sample into the element register, so that the walker gets the end of
  // its block's last sample. No element is taken while the end moves into the element register,
  // so the copy it takes is of its own block.
  assign end_enter = m1_free && skid_valid && (skid_out.elem.kind == ElemEnd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= 1'b0;
    end else if (flush_i || end_enter) begin
      track_valid_q <= 1'b0;
    end else if (take && join_i && (elem_i.kind != ElemEnd)) begin
      track_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && (elem_i.kind != ElemEnd)) begin
      track_last_q <= in_last;
      track_step_q <= in_step;
    end
  end

  // end of the last sample, one bit wider than a timestamp
  mcs_carry_select #(
    .Width  (TimeBits + 1),
    .Segment(TimeSegment)
  ) u_end (
    .a_i  ({1'b0, track_last_q}),
    .b_i  ({1'b0, track_step_q}),
    .sum_o(track_end)
  );

  // the end and its flag are only read for an end element
  always_ff @(posedge clk_i) begin
    if (m1_free) begin
      m1_elem_q <= skid_out.elem;
      m1_last_q <= skid_out.last;
      m1_end_q  <= track_end;
      m1_seen_q <= track_valid_q;
    end
  end

  // window head
  assign head_free = !head_valid_q || win_pop;
  assign head_load = win_valid_i && head_free && !discard_q && !stop_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      discard_q <= 1'b0;
    end else if (flush_i) begin
      head_valid_q <= 1'b0;
      discard_q <= 1'b0;
    end else begin
      if (head_free) begin
        head_valid_q <= head_load;
      end
      discard_q <= (discard_q || stop_drop) && !win_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= win_i;
    end
  end

  // walker
  assign wk_free = !wk_valid_q || wk_done;
  assign wk_load = m1_valid_q && wk_free;

  assign wk_time = wk_elem_q.time_start[TimeBits-1:0];
  assign wk_end = (wk_elem_q.kind == ElemEnd);
  assign wk_single = (wk_elem_q.count[CountBits-1:0] == count_t'(1));
  assign wk_pair = (wk_elem_q.kind == ElemSamples) && !wk_single;
  // After a cut at an end, a window that starts at that same time still brings its own edge, so
  // the part after the cut takes the later window's bit. A start already cut stays behind. The
  // position equals the first sample while the element is fresh.
  assign start_ahead = !start_done_q &&
      (wk_fresh_q ? !(start_below_pos_q || start_at_pos_q) : !start_below_pos_q);
  assign end_passed = end_upto_pos_q;
  assign start_reached = start_upto_last_q;
  assign end_reached = end_upto_last_q;
  assign edge_reached = start_ahead ? start_reached : end_reached;
  assign first_bit = wk_fresh_q ? (window_real && (start_below_pos_q || start_at_pos_q)) : wk_first_q;

  assign credit_ok = (credit_q != CreditWidth'(CutDepth));

  // The end element uses windows up to the first that starts at or after the end of the last
  // sample, or at or after the base when the block gave no sample, and drops the rest.
  assign use_stop = expired_q || head_q.last || (wk_seen_q ? stop_q : head_q.after_base);

  always_comb begin
    wk_done = 1'b0;
    win_pop = 1'b0;
    issue_cut = 1'b0;
    issue_close = 1'b0;
    plan_push = 1'b0;
    pair_split = 1'b0;
    plan_in = '{
      elem: wk_elem_q,
      cut: 1'b0,
      under_first: wk_under_first_q,
      under_last: wk_under_last_q
    };
    plan_in.elem.in_window = {2{first_bit}};
    if (wk_valid_q && !cut) begin
      if (wk_end) begin
        // the windows used are popped before the end leaves
        plan_in.elem.in_window = 2'b11;
        if (bad_q || (head_valid_q && !exhausted_q && !expired_q && head_q.bad)) begin
          plan_in.elem.status = StatusJoinWindows;
          plan_in.elem.offset = '0;
        end else if (expired_q && wk_elem_q.status == StatusOk) begin
          plan_in.elem.status = StatusWatchdog;
        end
        if (exhausted_q) begin
          plan_push = plan_room;
        end else if (head_valid_q) begin
          win_pop   = !use_stop || plan_room;
          plan_push = use_stop && plan_room;
        end
        wk_done = plan_push;
      end else if (no_window || (window_real && !end_passed &&
                                 (wk_single || (!wk_pair && !edge_reached) ||
                                  (wk_pair && !end_reached)))) begin
        // nothing more to cut; a cut element's plan went ahead with its first cut
        if (wk_pair) begin
          plan_in.elem.in_window = {start_reached && window_real, first_bit};
        end
        plan_push = plan_room && !wk_cut_q;
        issue_close = wk_cut_q && credit_ok;
        wk_done = plan_push || issue_close;
      end else if (window_real && end_passed) begin
        win_pop = 1'b1;
      end else if (window_real && wk_pair) begin
        // the second sample is judged after popping, as an element of its own
        plan_in.elem.count = SampleCountWidth'(1);
        plan_in.elem.value1 = wk_elem_q.value0;
        plan_push = plan_room;
        pair_split = plan_room;
      end else if (window_real) begin
        // the plan goes ahead with the first cut, so the assembly can take cuts as they come
        plan_in.cut = 1'b1;
        plan_push = wk_fresh_q && credit_ok && plan_room;
        issue_cut = credit_ok && (!wk_fresh_q || plan_room);
        win_pop = issue_cut && !start_ahead;
      end
    end
  end

  // The head already holds the last window used when the end stops, so the drop goes with the
  // next window of the block, now or once it arrives, and the queue drops the rest behind it.
  assign stop_drop = win_pop && wk_end && use_stop && !head_q.last;
  assign win_ready_o = discard_q || head_free;
  assign win_drop_o = discard_q || stop_drop;

  // the walker holds an element and the block's next window has not arrived
  assign win_wait_o = wk_valid_q && !exhausted_q && !expired_q && !head_valid_q && !discard_q &&
      !win_valid_i && !flush_i;
  assign win_wait_pos_o = block_pos_q;

  // The walker's block is numbered as the window queue numbers reads, so an end moves the
  // number on unless its block had no windows. The timeout is taken from a register, and the
  // walker stands still in the cycle it is applied, so the end of the block it names cannot
  // leave in that cycle.
  assign block_leave = wk_valid_q && wk_end && wk_done;
  assign none_head = head_valid_q && head_q.none && !exhausted_q;
  assign cut = timeout_q && join_i && !expired_q && !none_head && (timeout_number_q == block_pos_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q <= 1'b0;
      timeout_number_q <= '0;
      block_pos_q <= '0;
      expired_q <= 1'b0;
      cut_skip_valid_q <= 1'b0;
      cut_skip_pos_q <= '0;
    end else if (flush_i) begin
      timeout_q <= 1'b0;
      block_pos_q <= '0;
      expired_q <= 1'b0;
      cut_skip_valid_q <= 1'b0;
    end else begin
      timeout_q <= timeout_i;
      timeout_number_q <= timeout_number_i;
      if (block_leave && (exhausted_q || !head_q.none)) begin
        block_pos_q <= block_pos_q + 1'b1;
      end
      if (cut) begin
        expired_q <= 1'b1;
      end else if (block_leave) begin
        expired_q <= 1'b0;
      end
      // a block whose windows are all in the splitter has no read left to stop
      cut_skip_valid_q <= cut && !exhausted_q;
      if (cut) begin
        cut_skip_pos_q <= block_pos_q;
      end
    end
  end

  assign cut_skip_valid_o = cut_skip_valid_q && !flush_i;
  assign cut_skip_o = '{pos: cut_skip_pos_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wk_valid_q <= 1'b0;
      exhausted_q <= 1'b0;
      bad_q <= 1'b0;
      start_done_q <= 1'b0;
      wk_fresh_q <= 1'b1;
      wk_cut_q <= 1'b0;
      wk_first_q <= 1'b0;
    end else if (flush_i) begin
      wk_valid_q <= 1'b0;
      exhausted_q <= 1'b0;
      bad_q <= 1'b0;
      start_done_q <= 1'b0;
      wk_fresh_q <= 1'b1;
      wk_cut_q <= 1'b0;
      wk_first_q <= 1'b0;
    end else begin
      if (wk_free) begin
        wk_valid_q <= m1_valid_q;
      end
      if (wk_end && wk_done) begin
        exhausted_q <= 1'b0;
        bad_q <= 1'b0;
      end else if (win_pop) begin
        exhausted_q <= head_q.last;
        bad_q <= bad_q || head_q.bad;
      end
      if ((wk_end && wk_done) || win_pop) begin
        start_done_q <= 1'b0;
      end else if (issue_cut && start_ahead) begin
        start_done_q <= 1'b1;
      end
      if (wk_load || pair_split) begin
        wk_fresh_q <= 1'b1;
        wk_cut_q   <= 1'b0;
      end else if (issue_cut) begin
        wk_fresh_q <= 1'b0;
        wk_cut_q   <= 1'b1;
        wk_first_q <= first_bit;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wk_load) begin
      wk_elem_q <= m1_elem_q;
      wk_seen_q <= m1_seen_q;
      wk_second_q <= m1_elem_q.value0 + m1_elem_q.slope;
      wk_under_first_q <= edges_above(m1_elem_q.value0, value_edge_i, value_edge_valid_i);
      wk_under_last_q <= edges_above(m1_elem_q.value1, value_edge_i, value_edge_valid_i);
    end else if (pair_split) begin
      wk_elem_q.count <= SampleCountWidth'(1);
      wk_elem_q.value0 <= wk_elem_q.value1;
      wk_elem_q.time_start <= TimeWidth'(wk_last_q);
    end
  end

  // Position, last sample and end move to their next values here, and the compares with the
  // window are formed from those same values, so that the walker decides from registers. The
  // steps are not gated by a flush, which clears every valid bit behind them, to keep the flush
  // off the compares.
  assign next_start = head_load ? win_i.window.start_time[TimeBits-1:0] : win_start;
  assign next_end = head_load ? win_i.window.end_time[TimeBits-1:0] : win_end;
  assign next_last = wk_load ? m1_last_q : wk_last_q;
  assign next_use_end = wk_load ? m1_end_q : wk_use_end_q;

  always_comb begin
    next_pos = wk_pos_q;
    if (wk_load) begin
      next_pos = m1_elem_q.time_start[TimeBits-1:0];
    end else if (pair_split) begin
      next_pos = wk_last_q;
    end else if (issue_cut) begin
      next_pos = start_ahead ? win_start : win_end;
    end
  end

  always_ff @(posedge clk_i) begin
    wk_pos_q <= next_pos;
    wk_last_q <= next_last;
    wk_use_end_q <= next_use_end;
    start_below_pos_q <= next_start < next_pos;
    start_at_pos_q <= next_start == next_pos;
    end_upto_pos_q <= next_end <= next_pos;
    start_upto_last_q <= next_start <= next_last;
    end_upto_last_q <= next_end <= next_last;
    stop_q <= {1'b0, next_start} >= next_use_end;
  end

  // division requests: edge - t0 - 1 over the step gives k - 2
  mcs_carry_select #(
    .Width  (TimeBits),
    .Segment(TimeSegment)
  ) u_start_dividend (
    .a_i  (win_start),
    .b_i  (~wk_time),
    .sum_o(start_dividend)
  );

  mcs_carry_select #(
    .Width  (TimeBits),
    .Segment(TimeSegment)
  ) u_end_dividend (
    .a_i  (win_end),
    .b_i  (~wk_time),
    .sum_o(end_dividend)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_valid_q <= 1'b0;
    end else if (flush_i) begin
      div_valid_q <= 1'b0;
    end else begin
      div_valid_q <= issue_cut || issue_close;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_cut || issue_close) begin
      div_dividend_q <= issue_close ? '0 : (start_ahead ? start_dividend : end_dividend);
      div_divisor_q <= wk_elem_q.step[TimeBits-1:0];
      div_tag_q <= '{
        close: issue_close,
        at_end: !start_ahead,
        window: head_q.window,
        first: wk_elem_q.value0,
        second: wk_second_q,
        slope: wk_elem_q.slope
      };
    end
  end

  mcs_cross_div #(
    .tag_t        (window_cut_tag_t),
    .DividendWidth(TimeBits),
    .DivisorWidth (TimeBits),
    .QuotientWidth(QuotientBits)
  ) u_div (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .req_valid_i(div_valid_q),
    .dividend_i (div_dividend_q),
    .divisor_i  (div_divisor_q),
    .tag_i      (div_tag_q),
    .rsp_valid_o(rsp_valid),
    .quotient_o (rsp_quotient),
    .remainder_o(rsp_remainder),
    .divisor_o  (rsp_divisor),
    .tag_o      (rsp_tag)
  );

  // cut positions, parts and the order of elements
  mcs_window_part #(
    .TimeBits (TimeBits),
    .CountBits(CountBits),
    .PlanDepth(PlanDepth),
    .CutDepth (CutDepth)
  ) u_part (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (flush_i),
    .value_edge_i      (value_edge_i),
    .value_edge_valid_i(value_edge_valid_i),
    .rsp_valid_i       (rsp_valid),
    .rsp_quotient_i    (rsp_quotient),
    .rsp_remainder_i   (rsp_remainder),
    .rsp_divisor_i     (rsp_divisor),
    .rsp_tag_i         (rsp_tag),
    .plan_push_i       (plan_push),
    .plan_i            (plan_in),
    .plan_room_o       (plan_room),
    .plan_level_o      (plan_level),
    .cut_pop_o         (cut_pop),
    .part_valid_o      (part_valid),
    .part_o            (part),
    .part_ready_i      (out_free)
  );

  // every cut and close holds a credit from issue until the assembly takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (flush_i) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CreditWidth'(issue_cut || issue_close) - CreditWidth'(cut_pop);
    end
  end

  assign out_free = !out_valid_q || elem_ready_i;
  assign asm_load = part_valid && out_free;

  // output register, as in the ramp splitter: the pass-through is driven from the input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else if (into_out || asm_load) begin
      out_valid_q <= 1'b1;
    end else if (elem_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  // the register loads whenever it is free, so the arrival decision only sets its valid bit
  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_q <= part_valid ? part : bypass_elem;
    end
  end

  // a plain job and the b phase pass every element straight through
  assign elem_ready_o = join_i ? skid_ready : elem_ready_i;
  assign elem_valid_o = join_i ? (!flush_i && (out_valid_q || bypass_valid)) : elem_valid_i;
  assign elem_o = out_valid_q ? out_q : bypass_elem;

  // handshakes, queues and credits
  out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || !join_i)
    elem_valid_o && !elem_ready_i |=> elem_valid_o && $stable(
    elem_o
  ));

  plain_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !join_i |-> !out_valid_q && !wk_valid_q && !m1_valid_q && plan_level == '0 && credit_q == '0);

  credit_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditWidth'(CutDepth));

  one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(into_out && asm_load));

  window_pop_in_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_pop |-> head_valid_q);

  head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    head_valid_q && !win_pop |=> head_valid_q && $stable(
    head_q
  ));

  discard_without_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) discard_q |-> !head_valid_q);

  compares_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_below_pos_q == (win_start < wk_pos_q) && start_at_pos_q == (win_start == wk_pos_q) &&
    end_upto_pos_q == (win_end <= wk_pos_q) && start_upto_last_q == (win_start <= wk_last_q) &&
    end_upto_last_q == (win_end <= wk_last_q) && stop_q == ({1'b0, win_start} >= wk_use_end_q));

  fresh_at_first_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wk_valid_q && wk_fresh_q |-> wk_pos_q == wk_time);

  no_empty_part :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !join_i)
    elem_valid_o && elem_o.kind != ElemEnd |-> elem_o.count != '0);

  edge_reached_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_cut |-> (start_ahead ? win_start : win_end) > wk_time &&
    (start_ahead ? win_start : win_end) <= wk_last_q);

  end_waits_for_windows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    plan_push && wk_end |-> exhausted_q || (win_pop && use_stop));

  // windows are dropped only by an end, past every window that a sample of its block reaches
  drop_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_drop |-> wk_end && plan_push);

  use_ends_after_samples :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stop_drop && wk_seen_q && !expired_q |-> {1'b0, win_start} >= wk_use_end_q);

  drop_only_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_drop_o |-> discard_q || stop_drop);

  // The lane forms the last timestamp exactly, and the same-cycle decision relies on it. The
  // check is kept from synthesis so that nothing in the netlist depends on it.
`ifndef SYNTHESIS
  last_from_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && join_i && elem_i.kind != ElemEnd |->
    in_last == in_time + (stamp_t'(in_count) - 1'b1) * in_step);
`endif

  // timeouts of the walker's block
  walker_still_at_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cut |-> !wk_done && !win_pop && !plan_push && !issue_cut && !issue_close && !pair_split);

  cut_once_per_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) cut |=> expired_q && !cut);

  expired_until_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    expired_q && !block_leave |=> expired_q);

  expired_block_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    expired_q && plan_push && wk_end |-> plan_in.elem.status != StatusOk);

  no_wait_after_timeout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expired_q |-> !win_wait_o);

  expired_samples_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    expired_q && plan_push && !wk_end && !wk_cut_q |-> plan_in.elem.in_window == 2'b00);

  fast_path_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) join_i && direct);

  pair_splits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair_split);

  timeout_applied :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cut && wk_valid_q && !wk_end);

  timeout_at_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) expired_q && block_leave && !exhausted_q);

  flush_with_cuts :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush_i && credit_q != '0);

endmodule
