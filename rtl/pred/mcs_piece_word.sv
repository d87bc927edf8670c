module mcs_piece_word
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               flush_i,
  input  logic                               load_i,
  output logic                               free_o,
  input  logic                               walk_i,
  input  logic                               bucket_i,
  input  logic                               second_i,
  input  elem_t                              elem_i,
  input  ramp_piece_t [                 1:0] piece_i,
  input  logic                               second_piece_i,
  input  logic        [                 1:0] match_i,
  input  logic        [                 1:0] recovery_i,
  input  logic        [       TimeWidth-1:0] next_time_i,
  input  logic                               pair_split_i,
  input  logic                               walk_match_i,
  input  logic                               walk_recovery_i,
  input  logic        [       TimeWidth-1:0] walk_time_i,
  input  logic        [SampleCountWidth-1:0] walk_count_i,
  input  logic        [      ValueWidth-1:0] walk_value_i,
  input  logic        [      ValueWidth-1:0] walk_last_i,
  input  logic        [       TimeWidth-1:0] bucket_start_i,
  input  logic        [SampleCountWidth-1:0] bucket_count_i,
  input  logic        [BucketCountWidth-1:0] pos_i,
  output logic                               out_valid_o,
  output pred_out_t                          out_o,
  input  logic                               out_ready_i
);

  logic linear;
  logic [ValueWidth:0] walk_sum;
  logic out_valid_q;
  pred_out_t out_q;
  pred_out_t out_next;

  // flat piece
  function automatic piece_t flat_piece(
    input logic match, input logic recovery, input logic [TimeWidth-1:0] time_start,
    input logic [SampleCountWidth-1:0] count, input logic [ValueWidth-1:0] value);
    piece_t piece;
    piece.valid = 1'b1;
    piece.match = match;
    piece.recovery = recovery;
    piece.time_start = time_start;
    piece.step = elem_i.step;
    piece.count = count;
    piece.value = value;
    piece.linear = 1'b0;
    piece.value_last = value;
    piece.value_sum = {value, 1'b0};
    piece.bucket_pos = pos_i;
    return piece;
  endfunction

  // piece from the splitter
  function automatic piece_t ramp_piece(input logic match, input logic recovery,
                                        input ramp_piece_t ramp);
    piece_t piece;
    piece.valid = 1'b1;
    piece.match = match;
    piece.recovery = recovery;
    piece.time_start = ramp.time_start;
    piece.step = elem_i.step;
    piece.count = ramp.count;
    piece.value = ramp.first;
    piece.linear = 1'b1;
    piece.value_last = ramp.last;
    piece.value_sum = ramp.sum;
    piece.bucket_pos = pos_i;
    return piece;
  endfunction

  assign free_o = !out_valid_q || out_ready_i;
  assign linear = (elem_i.kind == ElemLinear);
  assign walk_sum = {walk_value_i[ValueWidth-1], walk_value_i} +
      {walk_last_i[ValueWidth-1], walk_last_i};

  // next word by source
  always_comb begin
    out_next = '0;
    out_next.piece[0].bucket_pos = pos_i;
    out_next.piece[1].bucket_pos = pos_i;
    if (walk_i) begin
      out_next.piece[0] =
        flat_piece(walk_match_i, walk_recovery_i, walk_time_i, walk_count_i, walk_value_i);
      if (linear) begin
        out_next.piece[0].linear = 1'b1;
        out_next.piece[0].value_last = walk_last_i;
        out_next.piece[0].value_sum = walk_sum;
      end
    end else if (bucket_i) begin
      out_next.piece[0] = flat_piece(1'b1, 1'b0, bucket_start_i, bucket_count_i, elem_i.value0);
    end else if (second_i) begin
      if (linear) begin
        out_next.piece[0] = ramp_piece(match_i[1], recovery_i[1], piece_i[1]);
      end else begin
        out_next.piece[0] =
          flat_piece(match_i[1], recovery_i[1], next_time_i, SampleCountWidth'(1), elem_i.value1);
      end
    end else begin
      unique case (elem_i.kind)
        ElemRun: begin
          out_next.piece[0] =
            flat_piece(match_i[0], recovery_i[0], elem_i.time_start, elem_i.count, elem_i.value0);
          out_next.piece[0].valid = (elem_i.count != '0);
        end
        ElemSamples: begin
          out_next.piece[0] = flat_piece(match_i[0], recovery_i[0], elem_i.time_start,
                                         SampleCountWidth'(1), elem_i.value0);
          out_next.piece[0].valid = (elem_i.count != '0);
          out_next.piece[1] =
            flat_piece(match_i[1], recovery_i[1], next_time_i, SampleCountWidth'(1), elem_i.value1);
          out_next.piece[1].valid = (elem_i.count > SampleCountWidth'(1)) && !pair_split_i;
        end
        ElemLinear: begin
          out_next.piece[0] = ramp_piece(match_i[0], recovery_i[0], piece_i[0]);
          out_next.piece[1] = ramp_piece(match_i[1], recovery_i[1], piece_i[1]);
          out_next.piece[1].valid = second_piece_i && !pair_split_i;
        end
        ElemEnd: begin
          out_next.block_end = 1'b1;
          out_next.status = elem_i.status;
          out_next.offset = elem_i.offset;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else if (free_o) begin
      out_valid_q <= load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      out_q <= out_next;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
    out_o
  ));

  one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({walk_i, bucket_i, second_i}));

  load_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> free_o);

  piece_counts_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_o.piece[0].valid |-> out_o.piece[0].count != '0);

  end_word_has_no_piece :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_o.block_end |-> !out_o.piece[0].valid && !out_o.piece[1].valid);

  pair_split_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i && pair_split_i && !(walk_i || bucket_i || second_i) |-> !out_next.piece[1].valid);

  walked_pieces_travel_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i && (walk_i || bucket_i || second_i) |-> !out_next.piece[1].valid);

  pieces_have_one_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> !(out_o.piece[0].match && out_o.piece[0].recovery) &&
        !(out_o.piece[1].match && out_o.piece[1].recovery));

  sums_hold_both_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_o.piece[0].valid && out_o.piece[0].linear |->
        out_o.piece[0].value_sum == {out_o.piece[0].value[ValueWidth-1], out_o.piece[0].value} +
        {out_o.piece[0].value_last[ValueWidth-1], out_o.piece[0].value_last});

endmodule
