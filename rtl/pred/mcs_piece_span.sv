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

  localparam int unsigned Half = TimeWidth / 2;

  typedef logic [Half-1:0] half_t;

  // a 64-bit sum formed as two 32-bit halves in consecutive stages
  typedef struct packed {
    half_t low;
    logic  carry;
    half_t upper_a;
    half_t upper_b;
  } split_sum_t;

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
  span_parts_t m_parts;

  // stage s: lower halves of the span of the first piece, its start less one step, and the end of
  // the second
  logic s_valid_q;
  pred_out_t s_word_q;
  span_parts_t s_parts_q;
  logic [TimeWidth-1:0] s_even;
  logic [TimeWidth-1:0] s_odd;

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

  function automatic split_sum_t split_add(input logic [TimeWidth-1:0] a,
                                           input logic [TimeWidth-1:0] b, input logic carry_in);
    split_sum_t sum;
    {sum.carry, sum.low} = {1'b0, a[Half-1:0]} + {1'b0, b[Half-1:0]} + (Half + 1)'(carry_in);
    sum.upper_a = a[TimeWidth-1:Half];
    sum.upper_b = b[TimeWidth-1:Half];
    return sum;
  endfunction

  function automatic logic [TimeWidth-1:0] split_finish(input split_sum_t sum);
    return {sum.upper_a + sum.upper_b + Half'(sum.carry), sum.low};
  endfunction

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

  assign m_parts = span_parts(m_word_q.piece[0].count, m_word_q.piece[0].step);

  // even and odd partial products do not overlap, so each set is placed by wiring alone
  always_comb begin
    s_even = '0;
    s_odd  = '0;
    for (int unsigned i = 0; i < SpanParts; i += 2) begin
      s_even |= TimeWidth'(s_parts_q[i]) << (i * SpanPartWidth);
    end
    for (int unsigned i = 1; i < SpanParts; i += 2) begin
      s_odd |= TimeWidth'(s_parts_q[i]) << (i * SpanPartWidth);
    end
  end

  assign e_span0 = split_finish(e_span0_q);

  always_ff @(posedge clk_i) begin
    if (m_ready) begin
      m_word_q <= in_i;
    end
    if (s_ready) begin
      s_word_q  <= m_word_q;
      s_parts_q <= m_parts;
    end
    if (e_ready) begin
      e_word_q <= s_word_q;
      e_span0_q <= split_add(s_even, s_odd, 1'b0);
      e_before0_q <= split_add(s_word_q.piece[0].time_start, ~s_word_q.piece[0].step, 1'b1);
      e_stop1_q <= split_add(s_word_q.piece[1].time_start, s_word_q.piece[1].step, 1'b0);
    end
    if (f_ready) begin
      f_word_q <= e_word_q;
      f_span0_q <= e_span0;
      f_before0_q <= split_finish(e_before0_q);
      f_stop1_q <= split_finish(e_stop1_q);
      f_stop0_q.upper_a <= e_word_q.piece[0].time_start[TimeWidth-1:Half];
      f_stop0_q.upper_b <= e_span0[TimeWidth-1:Half];
      {f_stop0_q.carry, f_stop0_q.low} <= {1'b0, e_word_q.piece[0].time_start[Half-1:0]} +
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
