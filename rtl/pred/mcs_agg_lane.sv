module mcs_agg_lane
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
#(
  // the lane has no configurable size
  /* verilator lint_off UNUSEDPARAM */
  parameter mcs_cfg_t Cfg = DefaultCfg
  /* verilator lint_on UNUSEDPARAM */
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  // only the value type of the job is read
  /* verilator lint_off UNUSEDSIGNAL */
  input  job_t      job_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic      job_start_i,
  input  logic      abort_i,
  input  logic      in_valid_i,
  input  pred_out_t in_i,
  output logic      in_ready_o,
  output logic      sum_valid_o,
  output summary_t  sum_o,
  input  logic      sum_ready_i
);

  localparam int unsigned CountWidth = SampleCountWidth + 1;
  localparam int unsigned ProductWidth = ValueWidth + CountWidth;
  localparam int unsigned PairSumWidth = ProductWidth + 1;
  localparam int unsigned SumWidth = 64;

  typedef struct packed {
    logic [TimeWidth-1:0]  time_stamp;
    logic [ValueWidth-1:0] value;
  } sample_t;

  logic flush;
  logic take;
  logic m_ready;
  logic s_ready;
  logic e_ready;
  logic f_ready;
  logic f_done;
  logic sum_free;

  // stage m: products and pair order
  logic m_valid_q;
  pred_out_t m_word_q;
  logic [1:0] m_match;
  logic [1:0][ValueWidth-1:0] m_key;
  span_parts_t m_parts;
  logic signed [ProductWidth-1:0] m_product0;
  logic m_min_second;
  logic m_max_second;

  // stage s: pair totals
  logic s_valid_q;
  logic s_block_end_q;
  status_e s_status_q;
  logic [PayloadLengthWidth-1:0] s_offset_q;
  logic [1:0] s_match_q;
  span_parts_t s_parts_q;
  logic signed [ProductWidth-1:0] s_product0_q;
  logic [ValueWidth-1:0] s_value1_q;
  logic [1:0][SampleCountWidth-1:0] s_count_q;
  logic [TimeWidth-1:0] s_step1_q;
  logic [TimeWidth-1:0] s_time0_q;
  logic [TimeWidth-1:0] s_step0_q;
  logic [ValueWidth-1:0] s_value0_q;
  sample_t s_second_q;
  sample_t s_first_q;
  logic [ValueWidth-1:0] s_min_q;
  logic [ValueWidth-1:0] s_max_q;

  // stage e: time in range and last sample
  logic e_valid_q;
  logic e_block_end_q;
  status_e e_status_q;
  logic [PayloadLengthWidth-1:0] e_offset_q;
  logic [1:0] e_match_q;
  logic [TimeWidth-1:0] e_span0_q;
  logic [TimeWidth-1:0] e_step1_q;
  logic [TimeWidth-1:0] e_before0_q;
  logic [ValueWidth-1:0] e_value0_q;
  sample_t e_second_q;
  logic [CountWidth-1:0] e_count_q;
  logic signed [PairSumWidth-1:0] e_pair_sum_q;
  sample_t e_first_q;
  logic [ValueWidth-1:0] e_min_q;
  logic [ValueWidth-1:0] e_max_q;

  // stage f: block accumulators
  logic f_valid_q;
  logic f_block_end_q;
  status_e f_status_q;
  logic [PayloadLengthWidth-1:0] f_offset_q;
  logic f_any_q;
  logic [CountWidth-1:0] f_count_q;
  logic [TimeWidth-1:0] f_time_q;
  logic signed [PairSumWidth-1:0] f_pair_sum_q;
  sample_t f_first_q;
  sample_t f_last_q;
  logic [ValueWidth-1:0] f_min_q;
  logic [ValueWidth-1:0] f_max_q;

  logic matched_q;
  logic [CountWidth-1:0] count_q;
  logic [TimeWidth-1:0] time_in_range_q;
  logic [ValueWidth-1:0] min_q;
  logic [ValueWidth-1:0] max_q;
  sample_t first_q;
  sample_t last_q;
  logic [SumWidth-1:0] sum_q;
  logic overflow_q;

  logic [SumWidth-1:0] sum_addend;
  logic [SumWidth-1:0] sum_next;
  logic sum_overflows;
  logic min_update;
  logic max_update;

  logic sum_valid_q;
  summary_t summary_q;

  // handshakes
  assign flush = abort_i || job_start_i;
  assign sum_free = !sum_valid_q || sum_ready_i;
  assign f_done = !f_block_end_q || sum_free;
  assign f_ready = !f_valid_q || f_done;
  assign e_ready = !e_valid_q || f_ready;
  assign s_ready = !s_valid_q || e_ready;
  assign m_ready = !m_valid_q || s_ready;
  assign in_ready_o = m_ready;
  assign take = in_valid_i && in_ready_o && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
      s_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
    end else if (flush) begin
      m_valid_q <= 1'b0;
      s_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
    end else begin
      if (m_ready) begin
        m_valid_q <= take;
      end
      if (s_ready) begin
        s_valid_q <= m_valid_q;
      end
      if (e_ready) begin
        e_valid_q <= s_valid_q;
      end
      if (f_ready) begin
        f_valid_q <= e_valid_q;
      end
    end
  end

  // stage m
  for (genvar i = 0; i < 2; i++) begin : g_piece
    assign m_match[i] = m_word_q.piece[i].valid && m_word_q.piece[i].match;
    assign m_key[i]   = value_key(job_i.value_int, m_word_q.piece[i].value);
  end

  assign m_parts = span_parts(m_word_q.piece[0].count, m_word_q.piece[0].step);
  assign m_product0 = $signed(m_word_q.piece[0].value) * $signed({1'b0, m_word_q.piece[0].count});

  // on equal keys the earlier sample, piece 0, is kept
  assign m_min_second = m_match[1] && (!m_match[0] || (m_key[1] < m_key[0]));
  assign m_max_second = m_match[1] && (!m_match[0] || (m_key[1] > m_key[0]));

  always_ff @(posedge clk_i) begin
    if (m_ready) begin
      m_word_q <= in_i;
    end
    if (s_ready) begin
      s_block_end_q <= m_word_q.block_end;
      s_status_q <= m_word_q.status;
      s_offset_q <= m_word_q.offset;
      s_match_q <= m_match;
      s_parts_q <= m_parts;
      s_product0_q <= m_product0;
      s_value1_q <= m_word_q.piece[1].value;
      s_count_q[0] <= m_word_q.piece[0].count;
      s_count_q[1] <= m_word_q.piece[1].count;
      s_step1_q <= m_word_q.piece[1].step;
      // the difference is formed one stage later, away from the wide fanout of the word
      s_time0_q <= m_word_q.piece[0].time_start;
      s_step0_q <= m_word_q.piece[0].step;
      s_value0_q <= m_word_q.piece[0].value;
      s_second_q <= '{time_stamp: m_word_q.piece[1].time_start, value: m_word_q.piece[1].value};
      s_first_q <= m_match[0] ?
      '{time_stamp: m_word_q.piece[0].time_start, value: m_word_q.piece[0].value}
      :
      '{time_stamp: m_word_q.piece[1].time_start, value: m_word_q.piece[1].value};
      s_min_q <= m_min_second ? m_word_q.piece[1].value : m_word_q.piece[0].value;
      s_max_q <= m_max_second ? m_word_q.piece[1].value : m_word_q.piece[0].value;
    end
  end

  // stage s
  always_ff @(posedge clk_i) begin
    if (e_ready) begin
      e_block_end_q <= s_block_end_q;
      e_status_q <= s_status_q;
      e_offset_q <= s_offset_q;
      e_match_q <= s_match_q;
      // unmatched pieces are zeroed here so that stage e is a plain add
      e_span0_q <= s_match_q[0] ? span_sum(s_parts_q) : '0;
      e_step1_q <= s_match_q[1] ? s_step1_q : '0;
      e_before0_q <= s_time0_q - s_step0_q;
      e_value0_q <= s_value0_q;
      e_second_q <= s_second_q;
      e_count_q <= (s_match_q[0] ? CountWidth'(s_count_q[0]) : '0) +
          (s_match_q[1] ? CountWidth'(s_count_q[1]) : '0);
      e_pair_sum_q <= (s_match_q[0] ? PairSumWidth'(s_product0_q) : '0) +
          (s_match_q[1] ? PairSumWidth'($signed(
        s_value1_q
      )) : '0);
      e_first_q <= s_first_q;
      e_min_q <= s_min_q;
      e_max_q <= s_max_q;
    end
  end

  // stage e
  always_ff @(posedge clk_i) begin
    if (f_ready) begin
      f_block_end_q <= e_block_end_q;
      f_status_q <= e_status_q;
      f_offset_q <= e_offset_q;
      f_any_q <= (e_match_q != '0);
      f_count_q <= e_count_q;
      f_time_q <= e_span0_q + e_step1_q;
      f_pair_sum_q <= e_pair_sum_q;
      f_first_q <= e_first_q;
      f_last_q <= e_match_q[1] ? e_second_q : '{
        time_stamp: e_before0_q + e_span0_q,
        value: e_value0_q
      };
      f_min_q <= e_min_q;
      f_max_q <= e_max_q;
    end
  end

  // stage f
  assign sum_addend = SumWidth'(f_pair_sum_q);
  assign sum_next = sum_q + sum_addend;
  assign sum_overflows = (sum_q[SumWidth-1] == sum_addend[SumWidth-1]) &&
      (sum_next[SumWidth-1] != sum_q[SumWidth-1]);
  assign min_update = f_any_q && (!matched_q || (value_key(
    job_i.value_int, f_min_q
  ) < value_key(
    job_i.value_int, min_q
  )));
  assign max_update = f_any_q && (!matched_q || (value_key(
    job_i.value_int, f_max_q
  ) > value_key(
    job_i.value_int, max_q
  )));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matched_q <= 1'b0;
      count_q <= '0;
      time_in_range_q <= '0;
      min_q <= '0;
      max_q <= '0;
      first_q <= '0;
      last_q <= '0;
      sum_q <= '0;
      overflow_q <= 1'b0;
    end else if (flush || (f_valid_q && f_block_end_q && f_done)) begin
      matched_q <= 1'b0;
      count_q <= '0;
      time_in_range_q <= '0;
      min_q <= '0;
      max_q <= '0;
      first_q <= '0;
      last_q <= '0;
      sum_q <= '0;
      overflow_q <= 1'b0;
    end else if (f_valid_q && !f_block_end_q && f_any_q) begin
      matched_q <= 1'b1;
      count_q <= count_q + f_count_q;
      time_in_range_q <= time_in_range_q + f_time_q;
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
      if (job_i.value_int) begin
        sum_q <= sum_next;
        overflow_q <= overflow_q || sum_overflows;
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
      sum_valid_q <= f_valid_q && f_block_end_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f_valid_q && f_block_end_q && sum_free) begin
      summary_q <= '{
        status: f_status_q,
        offset: f_offset_q,
        count: count_q,
        time_in_range: time_in_range_q,
        min_value: min_q,
        max_value: max_q,
        first_time: first_q.time_stamp,
        first_value: first_q.value,
        last_time: last_q.time_stamp,
        last_value: last_q.value,
        sum: sum_q,
        sum_overflow: overflow_q
      };
    end
  end

  assign sum_valid_o = sum_valid_q;
  assign sum_o = summary_q;

  summary_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    sum_valid_o && !sum_ready_i |=> sum_valid_o && $stable(
    sum_o
  ));

  second_piece_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_i.piece[1].valid |-> in_i.piece[1].count == SampleCountWidth'(1));

  count_matches_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) matched_q == (count_q != '0));

  float_sum_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_valid_o && !job_i.value_int |-> sum_o.sum == '0 && !sum_o.sum_overflow);

endmodule
