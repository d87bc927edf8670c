module tb_ramp_split
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
(
  input  logic                                              clk_i,
  input  logic                                              rst_ni,
  input  logic                                              flush_i,
  input  logic [     MaxValueEdges-1:0][ValueEdgeWidth-1:0] value_edge_i,
  input  logic [     MaxValueEdges-1:0]                     value_edge_valid_i,
  input  logic                                              elem_valid_i,
  input  logic [                   1:0]                     elem_kind_i,
  input  logic [  SampleCountWidth-1:0]                     elem_count_i,
  input  logic [        ValueWidth-1:0]                     elem_value0_i,
  input  logic [        ValueWidth-1:0]                     elem_value1_i,
  input  logic [        ValueWidth-1:0]                     elem_slope_i,
  input  logic                                              elem_crossing_i,
  input  logic [         TimeWidth-1:0]                     elem_time_i,
  input  logic [         TimeWidth-1:0]                     elem_step_i,
  input  logic [      QualityWidth-1:0]                     elem_quality_i,
  input  logic [                   7:0]                     elem_status_i,
  input  logic [PayloadLengthWidth-1:0]                     elem_offset_i,
  input  logic [  BucketCountWidth-1:0]                     elem_bucket_pos_i,
  input  logic [   BucketEdgeWidth-1:0]                     elem_bucket_edge_i,
  output logic                                              elem_ready_o,
  output logic                                              word_valid_o,
  input  logic                                              word_ready_i,
  output logic [                   1:0]                     out_kind_o,
  output logic [  SampleCountWidth-1:0]                     out_count_o,
  output logic [        ValueWidth-1:0]                     out_value0_o,
  output logic [        ValueWidth-1:0]                     out_value1_o,
  output logic [        ValueWidth-1:0]                     out_slope_o,
  output logic                                              out_crossing_o,
  output logic [         TimeWidth-1:0]                     out_time_o,
  output logic [         TimeWidth-1:0]                     out_step_o,
  output logic [      QualityWidth-1:0]                     out_quality_o,
  output logic [                   7:0]                     out_status_o,
  output logic [PayloadLengthWidth-1:0]                     out_offset_o,
  output logic [  BucketCountWidth-1:0]                     out_bucket_pos_o,
  output logic [   BucketEdgeWidth-1:0]                     out_bucket_edge_o,
  output logic [                   1:0]                     piece_valid_o,
  output logic [  SampleCountWidth-1:0]                     piece0_count_o,
  output logic [        ValueWidth-1:0]                     piece0_first_o,
  output logic [        ValueWidth-1:0]                     piece0_last_o,
  output logic [          ValueWidth:0]                     piece0_sum_o,
  output logic [         TimeWidth-1:0]                     piece0_time_o,
  output logic [  SampleCountWidth-1:0]                     piece1_count_o,
  output logic [        ValueWidth-1:0]                     piece1_first_o,
  output logic [        ValueWidth-1:0]                     piece1_last_o,
  output logic [          ValueWidth:0]                     piece1_sum_o,
  output logic [         TimeWidth-1:0]                     piece1_time_o,
  output logic                                              first_word_o,
  output logic                                              last_word_o,
  output logic                                              queue_full_o,
  output logic                                              in_flight_o
);

  elem_t elem;
  split_word_t word;
  value_edge_t [MaxValueEdges-1:0] value_edge;

  always_comb begin
    elem.kind = elem_kind_e'(elem_kind_i);
    elem.count = elem_count_i;
    elem.value0 = elem_value0_i;
    elem.value1 = elem_value1_i;
    elem.slope = elem_slope_i;
    elem.crossing = elem_crossing_i;
    elem.time_start = elem_time_i;
    elem.step = elem_step_i;
    elem.quality = elem_quality_i;
    elem.status = status_e'(elem_status_i);
    elem.offset = elem_offset_i;
    elem.bucket_pos = elem_bucket_pos_i;
    elem.bucket_edge = elem_bucket_edge_i;
  end

  for (genvar j = 0; j < MaxValueEdges; j++) begin : g_edge
    assign value_edge[j] = value_edge_t'(value_edge_i[j]);
  end

  mcs_ramp_split u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (flush_i),
    .value_edge_i      (value_edge),
    .value_edge_valid_i(value_edge_valid_i),
    .elem_valid_i      (elem_valid_i),
    .elem_i            (elem),
    .elem_ready_o      (elem_ready_o),
    .word_valid_o      (word_valid_o),
    .word_o            (word),
    .word_ready_i      (word_ready_i)
  );

  assign out_kind_o = word.elem.kind;
  assign out_count_o = word.elem.count;
  assign out_value0_o = word.elem.value0;
  assign out_value1_o = word.elem.value1;
  assign out_slope_o = word.elem.slope;
  assign out_crossing_o = word.elem.crossing;
  assign out_time_o = word.elem.time_start;
  assign out_step_o = word.elem.step;
  assign out_quality_o = word.elem.quality;
  assign out_status_o = word.elem.status;
  assign out_offset_o = word.elem.offset;
  assign out_bucket_pos_o = word.elem.bucket_pos;
  assign out_bucket_edge_o = word.elem.bucket_edge;
  assign piece_valid_o = word.piece_valid;
  assign piece0_count_o = word.piece[0].count;
  assign piece0_first_o = word.piece[0].first;
  assign piece0_last_o = word.piece[0].last;
  assign piece0_sum_o = word.piece[0].sum;
  assign piece0_time_o = word.piece[0].time_start;
  assign piece1_count_o = word.piece[1].count;
  assign piece1_first_o = word.piece[1].first;
  assign piece1_last_o = word.piece[1].last;
  assign piece1_sum_o = word.piece[1].sum;
  assign piece1_time_o = word.piece[1].time_start;
  assign queue_full_o = (u_dut.queue_level == $bits(u_dut.queue_level)'(u_dut.QueueDepth));
  assign in_flight_o = (u_dut.credit_q != u_dut.cut_level);
  assign first_word_o = word.first_word;
  assign last_word_o = word.last_word;

  // the properties of the formal proof, here on every word of the simulation
  logic taken;
  logic linear;
  logic signed [63:0] slope;
  logic signed [63:0] origin;
  logic [SampleCountWidth:0] sent_q;
  logic [1:0][SampleCountWidth:0] piece_start;
  logic [1:0] piece_right;
  logic [1:0] piece_flat;

  assign taken = word_valid_o && word_ready_i;
  assign linear = (word.elem.kind == ElemLinear);
  assign slope = 64'($signed(word.elem.slope));
  assign origin = 64'($signed(word.elem.value0));
  assign piece_start[0] = sent_q;
  assign piece_start[1] = sent_q + (SampleCountWidth + 1)'(word.piece[0].count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (flush_i) begin
      sent_q <= '0;
    end else if (taken) begin
      sent_q <= word.last_word ? '0 :
          sent_q + (word.piece_valid[0] ? (SampleCountWidth + 1)'(word.piece[0].count) : '0) +
          (word.piece_valid[1] ? (SampleCountWidth + 1)'(word.piece[1].count) : '0);
    end
  end

  // each piece starts where the last one stopped and holds the segment's samples from there
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      logic signed [63:0] first;
      logic signed [63:0] last;
      first = origin + slope * 64'(piece_start[p]);
      last = first + slope * 64'(word.piece[p].count - 1'b1);
      piece_right[p] = (64'($signed(word.piece[p].first)) == first) &&
        (64'($signed(word.piece[p].last)) == last) &&
        (64'($signed(word.piece[p].sum)) == first + last) &&
        (word.piece[p].time_start == word.elem.time_start + word.elem.step * 64'(piece_start[p]));
      piece_flat[p] = 1'b1;
      for (int unsigned j = 0; j < MaxValueEdges; j++) begin
        if (value_edge_valid_i[j] && !((value_edge[j] <= 33'($signed(
            word.piece[p].first
          )) && value_edge[j] <= 33'($signed(
            word.piece[p].last
          ))) || (value_edge[j] > 33'($signed(
            word.piece[p].first
          )) && value_edge[j] > 33'($signed(
            word.piece[p].last
          ))))) begin
          piece_flat[p] = 1'b0;
        end
      end
    end
  end

  plain_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    taken && !linear |-> word.piece_valid == 2'b00 && word.first_word && word.last_word);

  linear_word_has_piece :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    taken && linear |-> word.piece_valid == 2'b01 || word.piece_valid == 2'b11);

  pieces_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    taken && linear |-> word.piece[0].count != '0 &&
      (!word.piece_valid[1] || word.piece[1].count != '0));

  pieces_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    taken && linear |-> piece_right[0] && (!word.piece_valid[1] || piece_right[1]));

  pieces_flat :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    taken && linear |-> piece_flat[0] && (!word.piece_valid[1] || piece_flat[1]));

  segment_opens :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    taken |-> word.first_word == (sent_q == '0));

  segment_tiled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    taken && linear && word.last_word |->
      piece_start[word.piece_valid[1]] + (SampleCountWidth + 1)'(
        word.piece[word.piece_valid[1]].count) == (SampleCountWidth + 1)'(word.elem.count));

  segment_not_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    taken && linear && !word.last_word |->
      piece_start[word.piece_valid[1]] + (SampleCountWidth + 1)'(
        word.piece[word.piece_valid[1]].count) < (SampleCountWidth + 1)'(word.elem.count));

  no_word_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> !word_valid_o);

endmodule
