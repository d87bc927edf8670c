package mcs_pred_pkg;

  import mcs_pkg::*;

  // count times step as four 16x16 partial products, summed one stage later
  localparam int unsigned SpanPartWidth = 16;
  localparam int unsigned SpanParts = TimeWidth / SpanPartWidth;

  typedef logic [SpanParts-1:0][2*SpanPartWidth-1:0] span_parts_t;

  function automatic span_parts_t span_parts(input logic [SampleCountWidth-1:0] count,
                                             input logic [TimeWidth-1:0] step);
    span_parts_t parts;
    for (int unsigned i = 0; i < SpanParts; i++) begin
      parts[i] = (2 * SpanPartWidth)'(count) *
          (2 * SpanPartWidth)'(step[i*SpanPartWidth+:SpanPartWidth]);
    end
    return parts;
  endfunction

  // even parts do not overlap each other, nor do odd ones
  function automatic logic [TimeWidth-1:0] span_even(input span_parts_t parts);
    logic [TimeWidth-1:0] even;
    even = '0;
    for (int unsigned i = 0; i < SpanParts; i += 2) begin
      even |= TimeWidth'(parts[i]) << (i * SpanPartWidth);
    end
    return even;
  endfunction

  function automatic logic [TimeWidth-1:0] span_odd(input span_parts_t parts);
    logic [TimeWidth-1:0] odd;
    odd = '0;
    for (int unsigned i = 1; i < SpanParts; i += 2) begin
      odd |= TimeWidth'(parts[i]) << (i * SpanPartWidth);
    end
    return odd;
  endfunction

  // a 64-bit sum formed as two 32-bit halves in consecutive stages
  localparam int unsigned TimeHalf = TimeWidth / 2;

  typedef struct packed {
    logic [TimeHalf-1:0] low;
    logic carry;
    logic [TimeHalf-1:0] upper_a;
    logic [TimeHalf-1:0] upper_b;
  } split_sum_t;

  function automatic split_sum_t split_add(input logic [TimeWidth-1:0] a,
                                           input logic [TimeWidth-1:0] b, input logic carry_in);
    split_sum_t sum;
    {sum.carry, sum.low} = {1'b0, a[TimeHalf-1:0]} + {1'b0, b[TimeHalf-1:0]} +
        (TimeHalf + 1)'(carry_in);
    sum.upper_a = a[TimeWidth-1:TimeHalf];
    sum.upper_b = b[TimeWidth-1:TimeHalf];
    return sum;
  endfunction

  function automatic logic [TimeWidth-1:0] split_finish(input split_sum_t sum);
    return {sum.upper_a + sum.upper_b + TimeHalf'(sum.carry), sum.low};
  endfunction

  // linear pieces from the ramp splitter; within a piece every value term is constant
  typedef struct packed {
    logic [SampleCountWidth-1:0] count;
    logic [ValueWidth-1:0] first;
    logic [ValueWidth-1:0] last;
    logic [ValueWidth:0] sum;
    logic [TimeWidth-1:0] time_start;
  } ramp_piece_t;

  // splitter output: any element unchanged with no piece, or a linear element's common fields
  // (step, quality, slope, status, offset, bucket) with one or two of its pieces in order
  typedef struct packed {
    elem_t elem;
    logic [1:0] piece_valid;
    ramp_piece_t [1:0] piece;
    logic first_word;
    logic last_word;
  } split_word_t;

  // predicate word with the time extent of its pieces
  typedef struct packed {
    pred_out_t word;
    logic [TimeWidth-1:0] span0;
    logic [TimeWidth-1:0] before0;
    logic [TimeWidth-1:0] span1;
    logic [TimeWidth-1:0] before1;
    logic [TimeWidth-1:0] stop0;
    logic [TimeWidth-1:0] stop1;
  } span_word_t;

  // one window of a join block as the window queue hands it on, checked and made monotonic; a
  // block without windows gives one token with none set, and after_base marks a window that
  // starts at or after the block's base
  typedef struct packed {
    window_t window;
    logic bad;
    logic last;
    logic none;
    logic after_base;
  } window_token_t;

  // a cut of the window splitter at a window edge, or the close of an element's cuts, with what
  // the assembly needs to place it
  typedef struct packed {
    logic close;
    logic at_end;
    window_t window;
    logic [ValueWidth-1:0] first;
    logic [ValueWidth-1:0] second;
    logic [ValueWidth-1:0] slope;
  } window_cut_tag_t;

  // an element from the window walker to the assembly, with the value edges above its ends
  typedef struct packed {
    elem_t elem;
    logic cut;
    logic [MaxValueEdges-1:0] under_first;
    logic [MaxValueEdges-1:0] under_last;
  } window_plan_t;

  // value edges above a sample, for the crossing mark of a linear part
  function automatic logic [MaxValueEdges-1:0] edges_above(
    input logic [ValueWidth-1:0] value, input value_edge_t [MaxValueEdges-1:0] edges,
    input logic [MaxValueEdges-1:0] valid);
    logic [MaxValueEdges-1:0] above;
    for (int unsigned j = 0; j < MaxValueEdges; j++) begin
      above[j] = valid[j] && ($signed({value[ValueWidth-1], value}) < $signed(edges[j]));
    end
    return above;
  endfunction

endpackage
