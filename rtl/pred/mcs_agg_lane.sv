module mcs_agg_lane
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  job_t       job_i,
  input  logic       job_start_i,
  input  logic       abort_i,
  input  logic       in_valid_i,
  input  span_word_t in_i,
  output logic       in_ready_o,
  output logic       sum_valid_o,
  output summary_t   sum_o,
  input  logic       sum_ready_i,
  output logic       part_valid_o,
  output record_t    part_o,
  input  logic       part_ready_i
);

  localparam int unsigned Pieces = 2;
  localparam int unsigned CountWidth = SampleCountWidth + 1;
  localparam int unsigned TermWidth = ValueWidth + 1;
  localparam int unsigned DigitWidth = 16;
  localparam int unsigned LowProductWidth = 2 * DigitWidth;
  localparam int unsigned HighDigitWidth = TermWidth - DigitWidth;
  localparam int unsigned HighProductWidth = HighDigitWidth + CountWidth;
  localparam int unsigned PairTotalWidth = TermWidth + CountWidth + 1;
  localparam int unsigned PairSumWidth = PairTotalWidth - 1;
  localparam int unsigned SumWidth = 64;
  localparam int unsigned SumHalf = SumWidth / 2;
  localparam int unsigned SumGuard = 2;
  localparam int unsigned SumHighWidth = SumHalf + SumGuard;

  typedef struct packed {
    logic [TimeWidth-1:0]  time_stamp;
    logic [ValueWidth-1:0] value;
  } sample_t;

  // value_key order from the sign and one magnitude compare
  function automatic logic key_below(input logic value_int, input logic [ValueWidth-1:0] left,
                                     input logic [ValueWidth-1:0] right);
    logic left_negative;
    logic right_negative;
    // a float -0 sorts as +0
    left_negative  = left[ValueWidth-1] && (value_int || (left[ValueWidth-2:0] != '0));
    right_negative = right[ValueWidth-1] && (value_int || (right[ValueWidth-2:0] != '0));
    if (left_negative != right_negative) begin
      return left_negative;
    end
    // negative floats order by falling magnitude
    if (left_negative && !value_int) begin
      return right[ValueWidth-2:0] < left[ValueWidth-2:0];
    end
    return left[ValueWidth-2:0] < right[ValueWidth-2:0];
  endfunction

  logic value_int_q;
  logic [BucketCountWidth-1:0] bucket_count_q;

  logic flush;
  logic take;
  logic a_ready;
  logic b_ready;
  logic f_ready;
  logic f_done;
  logic sum_free;

  // stage a: partial products, pair order, last sample
  logic a_valid_q;
  span_word_t a_word_q;
  logic [Pieces-1:0] a_match;
  logic [Pieces-1:0][TermWidth-1:0] a_term_q;
  logic [Pieces-1:0][SampleCountWidth-1:0] a_count_q;
  logic [Pieces-1:0] a_linear;
  logic [Pieces-1:0][ValueWidth-1:0] a_first;
  logic [Pieces-1:0][ValueWidth-1:0] a_end;
  logic [Pieces-1:0][ValueWidth-1:0] a_last;
  logic [Pieces-1:0] a_falling;
  logic [Pieces-1:0] a_rising;
  logic [Pieces-1:0][ValueWidth-1:0] a_low;
  logic [Pieces-1:0][ValueWidth-1:0] a_high;
  logic [1:0][1:0] a_cross_lower;
  logic [1:0][1:0] a_cross_higher;
  logic [Pieces-1:0][LowProductWidth-1:0] a_product_low;
  logic [Pieces-1:0][HighProductWidth-1:0] a_product_high;
  logic a_min_second;
  logic a_max_second;
  logic [BucketCountWidth-1:0] a_pos;
  logic a_in_range;
  logic [TimeWidth-1:0] a_span0;
  logic [TimeWidth-1:0] a_span1;
  logic [TimeWidth-1:0] a_last_base;
  logic [TimeWidth-1:0] a_last_span;

  // stage b: pair totals
  logic b_valid_q;
  logic b_block_end_q;
  status_e b_status_q;
  logic [PayloadLengthWidth-1:0] b_offset_q;
  logic b_any_q;
  logic [Pieces-1:0][LowProductWidth-1:0] b_product_low_q;
  logic [Pieces-1:0][HighProductWidth-1:0] b_product_high_q;
  logic [Pieces-1:0][SampleCountWidth-1:0] b_count_q;
  split_sum_t b_time_q;
  sample_t b_first_q;
  split_sum_t b_last_time_q;
  logic [ValueWidth-1:0] b_last_value_q;
  logic [ValueWidth-1:0] b_min_q;
  logic [ValueWidth-1:0] b_max_q;
  logic [BucketCountWidth-1:0] b_pos_q;
  logic b_in_range_q;
  logic signed [PairTotalWidth-1:0] b_pair_total;

  // stage f: block accumulators
  logic f_valid_q;
  logic f_block_end_q;
  status_e f_status_q;
  logic [PayloadLengthWidth-1:0] f_offset_q;
  logic f_any_q;
  logic [CountWidth-1:0] f_count_q;
  logic [TimeWidth-1:0] f_time_q;
  logic signed [PairTotalWidth-1:0] f_pair_total_q;
  sample_t f_first_q;
  sample_t f_last_q;
  logic [ValueWidth-1:0] f_min_q;
  logic [ValueWidth-1:0] f_max_q;
  logic [BucketCountWidth-1:0] f_pos_q;
  logic f_in_range_q;

  logic matched_q;
  logic [CountWidth-1:0] count_q;
  // the carry of the lower half is added to the upper half one update later
  logic [TimeHalf-1:0] time_low_q;
  logic [TimeHalf-1:0] time_high_q;
  logic time_carry_q;
  logic [ValueWidth-1:0] min_q;
  logic [ValueWidth-1:0] max_q;
  sample_t first_q;
  sample_t last_q;
  // running sum with guard bits
  logic [SumHalf-1:0] sum_low_q;
  logic [SumHighWidth-1:0] sum_high_q;
  logic sum_carry_q;

  logic [PairSumWidth-1:0] pair_sum;
  logic [SumHighWidth-1:0] sum_high_addend;
  logic [SumHighWidth-1:0] sum_high_total;
  logic min_below;
  logic max_above;
  logic min_update;
  logic max_update;

  logic sum_valid_q;
  logic sum_load;
  summary_t summary_q;

  // open bucket partial
  logic open_q;
  logic [BucketCountWidth-1:0] open_pos_q;
  logic [CountWidth-1:0] open_count_q;
  logic [TimeHalf-1:0] open_time_low_q;
  logic [TimeHalf-1:0] open_time_high_q;
  logic open_time_carry_q;
  logic [ValueWidth-1:0] open_min_q;
  logic [ValueWidth-1:0] open_max_q;
  logic open_min_below;
  logic open_max_above;
  logic part_fold;
  logic part_join_q;
  logic open_next;
  logic [BucketCountWidth-1:0] open_pos_next;
  logic [BucketCountWidth-1:0] f_pos_next;
  logic part_free;
  logic part_load;
  logic part_valid_q;
  record_t part_q;
  logic pushed_q;
  logic [BucketIndexWidth-1:0] pushed_bucket_q;

  // job copies, loaded while stage a is empty so that synthesis keeps one per lane
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_int_q <= 1'b0;
      bucket_count_q <= '0;
    end else if (!a_valid_q) begin
      value_int_q <= job_i.value_int;
      bucket_count_q <= job_i.bucket_count;
    end
  end

  // handshakes
  assign flush = abort_i || job_start_i;
  assign sum_free = !sum_valid_q || sum_ready_i;
  assign part_free = !part_valid_q || part_ready_i;
  assign part_fold = f_any_q && f_in_range_q;

  // partial before summary at block end
  always_comb begin
    f_done = 1'b0;
    part_load = 1'b0;
    sum_load = 1'b0;
    if (f_valid_q) begin
      if (!f_block_end_q) begin
        part_load = part_fold && open_q && !part_join_q && part_free;
        f_done = !(part_fold && open_q && !part_join_q) || part_free;
      end else if (open_q) begin
        part_load = part_free;
      end else begin
        sum_load = sum_free && !part_valid_q;
        f_done   = sum_load;
      end
    end
  end
  assign f_ready = !f_valid_q || f_done;
  assign b_ready = !b_valid_q || f_ready;
  assign a_ready = !a_valid_q || b_ready;
  assign in_ready_o = a_ready;
  assign take = in_valid_i && in_ready_o && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
    end else if (flush) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
    end else begin
      if (a_ready) begin
        a_valid_q <= take;
      end
      if (b_ready) begin
        b_valid_q <= a_valid_q;
      end
      if (f_ready) begin
        f_valid_q <= b_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_ready) begin
      a_word_q <= in_i;
    end
  end

  // operands are chosen on entry so that the products start from flops
  for (genvar i = 0; i < Pieces; i++) begin : g_operand
    always_ff @(posedge clk_i) begin
      if (a_ready) begin
        // twice the piece sum is count times (first + last), so a run or sample doubles its value
        a_term_q[i] <= in_i.word.piece[i].linear ? in_i.word.piece[i].value_sum :
            {in_i.word.piece[i].value, 1'b0};
        a_count_q[i] <= (in_i.word.piece[i].valid && in_i.word.piece[i].match) ?
            in_i.word.piece[i].count : '0;
      end
    end
  end

  // stage a, per piece
  for (genvar i = 0; i < Pieces; i++) begin : g_piece
    assign a_match[i] = a_word_q.word.piece[i].valid && a_word_q.word.piece[i].match;
    assign a_linear[i] = a_word_q.word.piece[i].linear;
    assign a_first[i] = a_word_q.word.piece[i].value;
    assign a_end[i] = a_word_q.word.piece[i].value_last;
    assign a_last[i] = a_linear[i] ? a_end[i] : a_first[i];

    // piece extremes by direction
    assign a_falling[i] = a_linear[i] && key_below(value_int_q, a_end[i], a_first[i]);
    assign a_rising[i] = a_linear[i] && key_below(value_int_q, a_first[i], a_end[i]);
    assign a_low[i] = a_falling[i] ? a_end[i] : a_first[i];
    assign a_high[i] = a_rising[i] ? a_end[i] : a_first[i];

    // count times term on two digits
    assign a_product_low[i] = LowProductWidth'(a_count_q[i]) *
        LowProductWidth'(a_term_q[i][DigitWidth-1:0]);
    assign a_product_high[i] = $signed(
      {1'b0, a_count_q[i]}
    ) * $signed(
      a_term_q[i][TermWidth-1:DigitWidth]
    );
  end

  // cross compares of piece ends
  always_comb begin
    logic [1:0][ValueWidth-1:0] later_end;
    logic [1:0][ValueWidth-1:0] earlier_end;
    later_end[0]   = a_first[1];
    later_end[1]   = a_end[1];
    earlier_end[0] = a_first[0];
    earlier_end[1] = a_end[0];
    for (int unsigned j = 0; j < 2; j++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        a_cross_lower[j][k]  = key_below(value_int_q, later_end[j], earlier_end[k]);
        a_cross_higher[j][k] = key_below(value_int_q, earlier_end[k], later_end[j]);
      end
    end
  end

  // ties keep piece 0
  assign a_min_second = a_match[1] && (!a_match[0] || a_cross_lower[a_falling[1]][a_falling[0]]);
  assign a_max_second = a_match[1] && (!a_match[0] || a_cross_higher[a_rising[1]][a_rising[0]]);

  // shared bucket position
  assign a_pos = a_match[0] ? a_word_q.word.piece[0].bucket_pos : a_word_q.word.piece[1].bucket_pos;
  assign a_in_range = (a_pos != '0) && (a_pos <= bucket_count_q);

  // time spans over stages a and b
  assign a_span0 = a_match[0] ? a_word_q.span0 : '0;
  assign a_span1 = a_match[1] ? a_word_q.span1 : '0;
  assign a_last_base = a_match[1] ? a_word_q.before1 : a_word_q.before0;
  assign a_last_span = a_match[1] ? a_word_q.span1 : a_word_q.span0;

  // unmatched pieces zeroed
  always_ff @(posedge clk_i) begin
    if (b_ready) begin
      b_block_end_q <= a_word_q.word.block_end;
      b_status_q <= a_word_q.word.status;
      b_offset_q <= a_word_q.word.offset;
      b_any_q <= (a_match != '0);
      b_product_low_q <= a_product_low;
      b_product_high_q <= a_product_high;
      b_count_q <= a_count_q;
      b_time_q <= split_add(a_span0, a_span1, 1'b0);
      b_first_q <= a_match[0] ?
      '{time_stamp: a_word_q.word.piece[0].time_start, value: a_word_q.word.piece[0].value}
      :
      '{time_stamp: a_word_q.word.piece[1].time_start, value: a_word_q.word.piece[1].value};
      b_last_time_q <= split_add(a_last_base, a_last_span, 1'b0);
      b_last_value_q <= a_match[1] ? a_last[1] : a_last[0];
      b_min_q <= a_min_second ? a_low[1] : a_low[0];
      b_max_q <= a_max_second ? a_high[1] : a_high[0];
      b_pos_q <= a_pos;
      b_in_range_q <= a_in_range;
    end
  end

  // stage b
  assign b_pair_total = PairTotalWidth'(b_product_low_q[0]) + PairTotalWidth'(b_product_low_q[1]) +
      ((PairTotalWidth'($signed(
    b_product_high_q[0]
  )) + PairTotalWidth'($signed(
    b_product_high_q[1]
  ))) <<< DigitWidth);

  always_ff @(posedge clk_i) begin
    if (f_ready) begin
      f_block_end_q <= b_block_end_q;
      f_status_q <= b_status_q;
      f_offset_q <= b_offset_q;
      f_any_q <= b_any_q;
      f_count_q <= CountWidth'(b_count_q[0]) + CountWidth'(b_count_q[1]);
      f_time_q <= split_finish(b_time_q);
      f_pair_total_q <= b_pair_total;
      f_first_q <= b_first_q;
      f_last_q <= '{time_stamp: split_finish(b_last_time_q), value: b_last_value_q};
      f_min_q <= b_min_q;
      f_max_q <= b_max_q;
      f_pos_q <= b_pos_q;
      f_in_range_q <= b_in_range_q;
    end
  end

  // stage f
  assign pair_sum = f_pair_total_q[PairTotalWidth-1:1];
  assign sum_high_addend = SumHighWidth'($signed(pair_sum[PairSumWidth-1:SumHalf]));
  assign sum_high_total = sum_high_q + SumHighWidth'(sum_carry_q);
  assign min_below = key_below(value_int_q, f_min_q, min_q);
  assign max_above = key_below(value_int_q, max_q, f_max_q);
  assign min_update = f_any_q && (!matched_q || min_below);
  assign max_update = f_any_q && (!matched_q || max_above);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matched_q <= 1'b0;
      count_q <= '0;
      time_low_q <= '0;
      time_high_q <= '0;
      time_carry_q <= 1'b0;
      min_q <= '0;
      max_q <= '0;
      first_q <= '0;
      last_q <= '0;
      sum_low_q <= '0;
      sum_high_q <= '0;
      sum_carry_q <= 1'b0;
    end else if (flush || (f_valid_q && f_block_end_q && f_done)) begin
      matched_q <= 1'b0;
      count_q <= '0;
      time_low_q <= '0;
      time_high_q <= '0;
      time_carry_q <= 1'b0;
      min_q <= '0;
      max_q <= '0;
      first_q <= '0;
      last_q <= '0;
      sum_low_q <= '0;
      sum_high_q <= '0;
      sum_carry_q <= 1'b0;
    end else if (f_valid_q && !f_block_end_q && f_any_q && f_done) begin
      matched_q <= 1'b1;
      count_q <= count_q + f_count_q;
      {time_carry_q, time_low_q} <= {1'b0, time_low_q} + {1'b0, f_time_q[TimeHalf-1:0]};
      time_high_q <= time_high_q + f_time_q[TimeWidth-1:TimeHalf] + TimeHalf'(time_carry_q);
      if (min_update) begin
        min_q <= f_min_q;
      end
      if (max_update) begin
        max_q <= f_max_q;
      end
      if (!matched_q) begin
        first_q <= f_first_q;
      end
      last_q <= f_last_q;
      if (value_int_q) begin
        {sum_carry_q, sum_low_q} <= {1'b0, sum_low_q} + {1'b0, pair_sum[SumHalf-1:0]};
        sum_high_q <= sum_high_q + sum_high_addend + SumHighWidth'(sum_carry_q);
      end
    end
  end

  // summary at block end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else if (flush) begin
      sum_valid_q <= 1'b0;
    end else if (sum_free) begin
      sum_valid_q <= sum_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_load) begin
      summary_q <= '{
        status: f_status_q,
        offset: f_offset_q,
        count: count_q,
        time_in_range: {time_high_q + TimeHalf'(time_carry_q), time_low_q},
        min_value: min_q,
        max_value: max_q,
        first_time: first_q.time_stamp,
        first_value: first_q.value,
        last_time: last_q.time_stamp,
        last_value: last_q.value,
        sum: {sum_high_total[SumHalf-1:0], sum_low_q},
        sum_overflow:
        !(
        (&sum_high_total[SumHighWidth-1:SumHalf-1]) || (~|sum_high_total[SumHighWidth-1:SumHalf-1])
        )
      };
    end
  end

  assign sum_valid_o = sum_valid_q;
  assign sum_o = summary_q;

  // bucket partial
  assign open_min_below = key_below(value_int_q, f_min_q, open_min_q);
  assign open_max_above = key_below(value_int_q, open_max_q, f_max_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      open_pos_q <= '0;
      open_count_q <= '0;
      open_time_low_q <= '0;
      open_time_high_q <= '0;
      open_time_carry_q <= 1'b0;
      open_min_q <= '0;
      open_max_q <= '0;
    end else if (flush) begin
      open_q <= 1'b0;
    end else if (f_valid_q && f_block_end_q) begin
      if (part_load) begin
        open_q <= 1'b0;
      end
    end else if (f_valid_q && part_fold && f_done) begin
      open_q <= 1'b1;
      if (part_join_q) begin
        open_count_q <= open_count_q + f_count_q;
        {open_time_carry_q, open_time_low_q} <= {1'b0, open_time_low_q} +
            {1'b0, f_time_q[TimeHalf-1:0]};
        open_time_high_q <= open_time_high_q + f_time_q[TimeWidth-1:TimeHalf] +
            TimeHalf'(open_time_carry_q);
        if (open_min_below) begin
          open_min_q <= f_min_q;
        end
        if (open_max_above) begin
          open_max_q <= f_max_q;
        end
      end else begin
        open_pos_q <= f_pos_q;
        open_count_q <= f_count_q;
        {open_time_high_q, open_time_low_q} <= f_time_q;
        open_time_carry_q <= 1'b0;
        open_min_q <= f_min_q;
        open_max_q <= f_max_q;
      end
    end
  end

  // the join compare is registered from next-cycle values to keep it off the ready chain
  always_comb begin
    open_next = open_q;
    open_pos_next = open_pos_q;
    if (flush) begin
      open_next = 1'b0;
    end else if (f_valid_q && f_block_end_q) begin
      if (part_load) begin
        open_next = 1'b0;
      end
    end else if (f_valid_q && part_fold && f_done) begin
      open_next = 1'b1;
      open_pos_next = f_pos_q;
    end
  end

  assign f_pos_next = f_ready ? b_pos_q : f_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_join_q <= 1'b0;
    end else begin
      part_join_q <= open_next && (open_pos_next == f_pos_next);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
    end else if (flush) begin
      part_valid_q <= 1'b0;
    end else if (part_free) begin
      part_valid_q <= part_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (part_load) begin
      part_q <= bucket_record(
        '{
          bucket: BucketIndexWidth'(open_pos_q - 1'b1),
          count: open_count_q,
          time_in_range: {open_time_high_q + TimeHalf'(open_time_carry_q), open_time_low_q},
          min_value: open_min_q,
          max_value: open_max_q
        }
      );
    end
  end

  assign part_valid_o = part_valid_q;
  assign part_o = part_q;

  // buckets pushed this block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= 1'b0;
      pushed_bucket_q <= '0;
    end else if (flush || sum_load) begin
      pushed_q <= 1'b0;
    end else if (part_load) begin
      pushed_q <= 1'b1;
      pushed_bucket_q <= BucketIndexWidth'(open_pos_q - 1'b1);
    end
  end

  summary_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    sum_valid_o && !sum_ready_i |=> sum_valid_o && $stable(
    sum_o
  ));

  part_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    part_valid_o && !part_ready_i |=> part_valid_o && $stable(
    part_o
  ));

  registered_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    part_join_q == (open_q && (open_pos_q == f_pos_q)));

  part_buckets_increase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    part_load && pushed_q |-> BucketIndexWidth'(open_pos_q - 1'b1) > pushed_bucket_q);

  part_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_q |-> open_pos_q != '0 && open_pos_q <= job_i.bucket_count && open_count_q != '0);

  summary_after_parts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_load |-> !open_q && !part_valid_q);

  positions_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_valid_q && f_any_q |-> f_pos_q <= job_i.bucket_count + 1'b1);

  count_matches_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) matched_q == (count_q != '0));

  float_sum_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_valid_o && !job_i.value_int |-> sum_o.sum == '0 && !sum_o.sum_overflow);

  job_copies_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    a_valid_q || b_valid_q || f_valid_q || matched_q || open_q |->
    value_int_q == job_i.value_int && bucket_count_q == job_i.bucket_count);

`ifndef SYNTHESIS
  // key order by the package keys
  function automatic logic value_key_below(input logic value_int, input logic [ValueWidth-1:0] left,
                                           input logic [ValueWidth-1:0] right);
    return value_key(value_int, left) < value_key(value_int, right);
  endfunction

  logic [Pieces-1:0] check_falling;
  logic [Pieces-1:0] check_rising;
  logic check_min_second;
  logic check_max_second;
  logic check_min_below;
  logic check_max_above;
  logic check_open_min_below;
  logic check_open_max_above;

  for (genvar i = 0; i < Pieces; i++) begin : g_order_checks
    assign check_falling[i] = value_key_below(value_int_q, a_end[i], a_first[i]);
    assign check_rising[i]  = value_key_below(value_int_q, a_first[i], a_end[i]);

    piece_direction_by_keys :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q && a_linear[i] |->
      a_falling[i] == check_falling[i] && a_rising[i] == check_rising[i]);
  end

  assign check_min_second = value_key_below(value_int_q, a_low[1], a_low[0]);
  assign check_max_second = value_key_below(value_int_q, a_high[0], a_high[1]);
  assign check_min_below = value_key_below(value_int_q, f_min_q, min_q);
  assign check_max_above = value_key_below(value_int_q, max_q, f_max_q);
  assign check_open_min_below = value_key_below(value_int_q, f_min_q, open_min_q);
  assign check_open_max_above = value_key_below(value_int_q, open_max_q, f_max_q);

  pair_extremes_by_keys :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_valid_q && a_match[0] && a_match[1] |->
    a_min_second == check_min_second && a_max_second == check_max_second);

  block_extremes_by_keys :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_valid_q |-> min_below == check_min_below && max_above == check_max_above &&
    open_min_below == check_open_min_below && open_max_above == check_open_max_above);
`endif

  // word shape
  pieces_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_valid_q |-> (!a_word_q.word.piece[0].valid || a_word_q.word.piece[0].count != '0) &&
    (!a_word_q.word.piece[1].valid || a_word_q.word.piece[1].count != '0));

  pair_shares_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_valid_q && a_match[0] && a_match[1] |->
    a_word_q.word.piece[0].bucket_pos == a_word_q.word.piece[1].bucket_pos);

  // spans
  first_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_valid_q && a_match[0] |->
    a_word_q.span0 == TimeWidth'(a_word_q.word.piece[0].count) * a_word_q.word.piece[0].step &&
    a_word_q.before0 == a_word_q.word.piece[0].time_start - a_word_q.word.piece[0].step);

  second_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_valid_q && a_match[1] |->
    a_word_q.span1 == TimeWidth'(a_word_q.word.piece[1].count) * a_word_q.word.piece[1].step &&
    a_word_q.before1 == a_word_q.word.piece[1].time_start - a_word_q.word.piece[1].step);

  end_word_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_valid_q && a_word_q.word.block_end |-> a_match == '0);

  // linear pieces
  for (genvar i = 0; i < Pieces; i++) begin : g_linear_checks
    linear_integer_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q && a_match[i] && a_word_q.word.piece[i].linear |-> job_i.value_int);

    linear_sum_of_ends :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q && a_word_q.word.piece[i].valid && a_word_q.word.piece[i].linear |->
      $signed(
      a_word_q.word.piece[i].value_sum
    ) == $signed(
      a_word_q.word.piece[i].value
    ) + $signed(
      a_word_q.word.piece[i].value_last
    ));

    linear_single_flat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q && a_word_q.word.piece[i].valid && a_word_q.word.piece[i].linear &&
      a_word_q.word.piece[i].count == SampleCountWidth'(1) |->
      a_word_q.word.piece[i].value_last == a_word_q.word.piece[i].value);

    extremes_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q && a_match[i] && a_word_q.word.piece[i].linear |->
      $signed(
      a_low[i]
    ) <= $signed(
      a_high[i]
    ));

    product_split_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q |-> PairTotalWidth'(a_product_low[i]) +
      (PairTotalWidth'($signed(
      a_product_high[i]
    )) <<< DigitWidth) == PairTotalWidth'($signed(
      {1'b0, a_count_q[i]}
    ) * $signed(
      a_term_q[i]
    )));
  end

  // recovery pieces count nowhere
  for (genvar i = 0; i < Pieces; i++) begin : g_class_checks
    piece_class_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_i.word.piece[i].valid |->
          !(in_i.word.piece[i].match && in_i.word.piece[i].recovery));

    recovery_not_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q && a_word_q.word.piece[i].recovery |-> !a_match[i] && a_count_q[i] == '0);

    no_recovery_outside_patterns :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_i.word.piece[i].valid && !job_i.pattern_job |-> !in_i.word.piece[i].recovery);
  end

  pair_total_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_valid_q && f_any_q |-> !f_pair_total_q[0]);

endmodule
