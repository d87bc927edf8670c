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

  // each 16-bit digit of the step times each byte of the count
  typedef logic [SpanParts-1:0][1:0][RowWidth-1:0] span_rows_t;

  logic flush;
  logic take;
  logic m_ready;
  logic s_ready;
  logic e_ready;
  logic f_ready;
  logic o_ready;

  // stage m: partial products of the first piece
  logic m_valid_q;
  pred_out_t m_word_q;
  // one copy of the count for each digit of the step, to keep the fan-out of the products low
  logic [SpanParts-1:0][SampleCountWidth-1:0] m_count_q;
  span_rows_t m_rows;

  // stage s: lower halves of the span of the first piece, its start less one step, and the end of
  // the second
  logic s_valid_q;
  pred_out_t s_word_q;
  span_rows_t s_rows_q;
  logic [3:0][TimeWidth-1:0] s_operand;
  logic [TimeWidth-1:0] s_first_sum;
  logic [TimeWidth-1:0] s_first_carry;
  logic [TimeWidth-1:0] s_sum;
  logic [TimeWidth-1:0] s_carry;

  // stage e: upper halves, lower half of the end of the first piece
  logic e_valid_q;
  pred_out_t e_word_q;
  split_sum_t e_span0_q;
  split_sum_t e_before0_q;
  split_sum_t e_stop1_q;
  logic [TimeWidth-1:0] e_span0;

  // stage f: upper half of the end of the first piece
  logic f_valid_q;
  pred_out_t f_word_q;
  logic [TimeWidth-1:0] f_span0_q;
  logic [TimeWidth-1:0] f_before0_q;
  logic [TimeWidth-1:0] f_stop1_q;
  split_sum_t f_stop0_q;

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

  // count times step as 16x8 products, so no full 16x16 multiply sits in one stage
  always_comb begin
    for (int unsigned i = 0; i < SpanParts; i++) begin
      for (int unsigned j = 0; j < 2; j++) begin
        m_rows[i][j] = RowWidth'(m_count_q[i][j*CountHalf+:CountHalf]) *
            RowWidth'(m_word_q.piece[0].step[i*SpanPartWidth+:SpanPartWidth]);
      end
    end
  end

  // rows of one byte and one parity of digit do not overlap, so four operands are placed by
  // wiring alone and compressed to two ahead of the lower half add
  always_comb begin
    s_operand = '0;
    for (int unsigned i = 0; i < SpanParts; i++) begin
      for (int unsigned j = 0; j < 2; j++) begin
        s_operand[2*j+(i%2)] |= TimeWidth'(s_rows_q[i][j]) << (i * SpanPartWidth + j * CountHalf);
      end
    end
  end

  assign s_first_sum = s_operand[0] ^ s_operand[1] ^ s_operand[2];
  assign s_first_carry = ((s_operand[0] & s_operand[1]) | (s_operand[0] & s_operand[2]) |
      (s_operand[1] & s_operand[2])) << 1;
  assign s_sum = s_first_sum ^ s_first_carry ^ s_operand[3];
  assign s_carry = ((s_first_sum & s_first_carry) | (s_first_sum & s_operand[3]) |
      (s_first_carry & s_operand[3])) << 1;

  assign e_span0 = split_finish(e_span0_q);

  always_ff @(posedge clk_i) begin
    if (m_ready) begin
      m_word_q  <= in_i;
      m_count_q <= {SpanParts{in_i.piece[0].count}};
    end
    if (s_ready) begin
      s_word_q <= m_word_q;
      s_rows_q <= m_rows;
    end
    if (e_ready) begin
      e_word_q <= s_word_q;
      e_span0_q <= split_add(s_sum, s_carry, 1'b0);
      e_before0_q <= split_add(s_word_q.piece[0].time_start, ~s_word_q.piece[0].step, 1'b1);
      e_stop1_q <= split_add(s_word_q.piece[1].time_start, s_word_q.piece[1].step, 1'b0);
    end
    if (f_ready) begin
      f_word_q <= e_word_q;
      f_span0_q <= e_span0;
      f_before0_q <= split_finish(e_before0_q);
      f_stop1_q <= split_finish(e_stop1_q);
      f_stop0_q.upper_a <= e_word_q.piece[0].time_start[TimeWidth-1:TimeHalf];
      f_stop0_q.upper_b <= e_span0[TimeWidth-1:TimeHalf];
      {f_stop0_q.carry, f_stop0_q.low} <= {1'b0, e_word_q.piece[0].time_start[TimeHalf-1:0]} +
          {1'b0, e_span0_q.low};
    end
    if (o_ready) begin
      o_word_q <= '{
        word: f_word_q,
        span0: f_span0_q,
        before0: f_before0_q,
        stop0: split_finish(f_stop0_q),
        stop1: f_stop1_q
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
    in_valid_i && in_i.piece[1].valid |-> in_i.piece[1].count == SampleCountWidth'(1));

  end_word_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_i.block_end |-> !in_i.piece[0].valid && !in_i.piece[1].valid);

endmodule
