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

  logic flush;
  logic take;
  logic m_ready;
  logic s_ready;
  logic e_ready;

  // stage m: partial products of the first piece
  logic m_valid_q;
  pred_out_t m_word_q;
  span_parts_t m_parts;

  // stage s: span of the first piece, end of the second
  logic s_valid_q;
  pred_out_t s_word_q;
  span_parts_t s_parts_q;
  logic [TimeWidth-1:0] s_stop1_q;

  // stage e: output
  logic e_valid_q;
  span_word_t e_word_q;

  // handshakes
  assign flush = abort_i || job_start_i;
  assign e_ready = !e_valid_q || out_ready_i;
  assign s_ready = !s_valid_q || e_ready;
  assign m_ready = !m_valid_q || s_ready;
  assign in_ready_o = m_ready;
  assign take = in_valid_i && in_ready_o && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
      s_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
    end else if (flush) begin
      m_valid_q <= 1'b0;
      s_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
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
    end
  end

  assign m_parts = span_parts(m_word_q.piece[0].count, m_word_q.piece[0].step);

  always_ff @(posedge clk_i) begin
    if (m_ready) begin
      m_word_q <= in_i;
    end
    if (s_ready) begin
      s_word_q  <= m_word_q;
      s_parts_q <= m_parts;
      s_stop1_q <= m_word_q.piece[1].time_start + m_word_q.piece[1].step;
    end
    if (e_ready) begin
      e_word_q.word <= s_word_q;
      e_word_q.span0 <= span_sum(s_parts_q);
      // the difference is formed from stage s, away from the wide fanout of the input word
      e_word_q.before0 <= s_word_q.piece[0].time_start - s_word_q.piece[0].step;
      e_word_q.stop1 <= s_stop1_q;
    end
  end

  assign out_valid_o = e_valid_q;
  assign out_o = e_word_q;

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
