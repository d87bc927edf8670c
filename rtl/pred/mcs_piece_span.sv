module mcs_piece_span
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       job_start_i,
  input  logic       abort_i,
  input  logic       in_valid_i,
  input  pred_out_t  in_i,
  output logic       in_ready_o,
  output logic       out_valid_o,
  output span_word_t out_o,
  input  logic       out_ready_i
);

  localparam int unsigned CountHalf = SampleCountWidth / 2;
  localparam int unsigned RowWidth = SpanPartWidth + CountHalf;

  // digit by byte rows
  typedef logic [SpanParts-1:0][1:0][RowWidth-1:0] span_rows_t;

  // two pieces, each of many samples
  localparam int unsigned Pieces = 2;

  logic flush;
  logic take;
  logic m_ready;
  logic s_ready;
  logic e_ready;
  logic f_ready;
  logic o_ready;

  // stage m: partial products of both pieces
  logic m_valid_q;
  pred_out_t m_word_q;
  // a count copy per step digit, to keep the fan-out of the products low
  logic [Pieces-1:0][SpanParts-1:0][SampleCountWidth-1:0] m_count_q;
  span_rows_t [Pieces-1:0] m_rows;

  // stage s: lower halves of the spans and of the starts less one step
  logic s_valid_q;
  pred_out_t s_word_q;
  span_rows_t [Pieces-1:0] s_rows_q;
  logic [Pieces-1:0][3:0][TimeWidth-1:0] s_operand;
  logic [Pieces-1:0][TimeWidth-1:0] s_first_sum;
  logic [Pieces-1:0][TimeWidth-1:0] s_first_carry;
  logic [Pieces-1:0][TimeWidth-1:0] s_sum;
  logic [Pieces-1:0][TimeWidth-1:0] s_carry;

  // stage e: upper halves, lower halves of the piece ends
  logic e_valid_q;
  pred_out_t e_word_q;
  split_sum_t [Pieces-1:0] e_span_q;
  split_sum_t [Pieces-1:0] e_before_q;
  logic [Pieces-1:0][TimeWidth-1:0] e_span;

  // stage f: upper halves of the piece ends
  logic f_valid_q;
  pred_out_t f_word_q;
  logic [Pieces-1:0][TimeWidth-1:0] f_span_q;
  logic [Pieces-1:0][TimeWidth-1:0] f_before_q;
  split_sum_t [Pieces-1:0] f_stop_q;

  // stage o: output
  logic o_valid_q;
  span_word_t o_word_q;

  // handshakes
  assign flush = abort_i || job_start_i;
  assign o_ready = !o_valid_q || out_ready_i;
  assign f_ready = !f_valid_q || o_ready;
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
      o_valid_q <= 1'b0;
    end else if (flush) begin
      m_valid_q <= 1'b0;
      s_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
      o_valid_q <= 1'b0;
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
      if (o_ready) begin
        o_valid_q <= f_valid_q;
      end
    end
  end

  // count times step, 16x8 products
  always_comb begin
    for (int unsigned p = 0; p < Pieces; p++) begin
      for (int unsigned i = 0; i < SpanParts; i++) begin
        for (int unsigned j = 0; j < 2; j++) begin
          m_rows[p][i][j] = RowWidth'(m_count_q[p][i][j*CountHalf+:CountHalf]) *
              RowWidth'(m_word_q.piece[p].step[i*SpanPartWidth+:SpanPartWidth]);
        end
      end
    end
  end

  // rows of one byte and digit parity never overlap, so they form four operands by wiring alone
  always_comb begin
    s_operand = '0;
    for (int unsigned p = 0; p < Pieces; p++) begin
      for (int unsigned i = 0; i < SpanParts; i++) begin
        for (int unsigned j = 0; j < 2; j++) begin
          s_operand[p][2*j+(i%2)] |=
              TimeWidth'(s_rows_q[p][i][j]) << (i * SpanPartWidth + j * CountHalf);
        end
      end
    end
  end

  for (genvar p = 0; p < Pieces; p++) begin : g_piece
    assign s_first_sum[p] = s_operand[p][0] ^ s_operand[p][1] ^ s_operand[p][2];
    assign s_first_carry[p] = ((s_operand[p][0] & s_operand[p][1]) |
        (s_operand[p][0] & s_operand[p][2]) | (s_operand[p][1] & s_operand[p][2])) << 1;
    assign s_sum[p] = s_first_sum[p] ^ s_first_carry[p] ^ s_operand[p][3];
    assign s_carry[p] = ((s_first_sum[p] & s_first_carry[p]) | (s_first_sum[p] & s_operand[p][3]) |
        (s_first_carry[p] & s_operand[p][3])) << 1;

    assign e_span[p] = split_finish(e_span_q[p]);
  end

  always_ff @(posedge clk_i) begin
    if (m_ready) begin
      m_word_q <= in_i;
      for (int unsigned p = 0; p < Pieces; p++) begin
        m_count_q[p] <= {SpanParts{in_i.piece[p].count}};
      end
    end
    if (s_ready) begin
      s_word_q <= m_word_q;
      s_rows_q <= m_rows;
    end
    if (e_ready) begin
      e_word_q <= s_word_q;
      for (int unsigned p = 0; p < Pieces; p++) begin
        e_span_q[p]   <= split_add(s_sum[p], s_carry[p], 1'b0);
        e_before_q[p] <= split_add(s_word_q.piece[p].time_start, ~s_word_q.piece[p].step, 1'b1);
      end
    end
    if (f_ready) begin
      f_word_q <= e_word_q;
      for (int unsigned p = 0; p < Pieces; p++) begin
        f_span_q[p] <= e_span[p];
        f_before_q[p] <= split_finish(e_before_q[p]);
        f_stop_q[p].upper_a <= e_word_q.piece[p].time_start[TimeWidth-1:TimeHalf];
        f_stop_q[p].upper_b <= e_span[p][TimeWidth-1:TimeHalf];
        {f_stop_q[p].carry, f_stop_q[p].low} <=
            {1'b0, e_word_q.piece[p].time_start[TimeHalf-1:0]} + {1'b0, e_span_q[p].low};
      end
    end
    if (o_ready) begin
      o_word_q <= '{
        word: f_word_q,
        span0: f_span_q[0],
        before0: f_before_q[0],
        span1: f_span_q[1],
        before1: f_before_q[1],
        stop0: split_finish(f_stop_q[0]),
        stop1: split_finish(f_stop_q[1])
      };
    end
  end

  assign out_valid_o = o_valid_q;
  assign out_o = o_word_q;

  out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
    out_o
  ));

  second_piece_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_i.piece[1].valid && !in_i.piece[1].linear |->
        in_i.piece[1].count == SampleCountWidth'(1));

  pieces_share_a_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_i.piece[1].valid |-> in_i.piece[0].valid &&
        in_i.piece[0].linear == in_i.piece[1].linear);

  linear_pieces_adjoin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    o_valid_q && o_word_q.word.piece[1].valid && o_word_q.word.piece[1].linear |->
        o_word_q.stop0 == o_word_q.word.piece[1].time_start);

  end_word_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_i.block_end |-> !in_i.piece[0].valid && !in_i.piece[1].valid);

endmodule
