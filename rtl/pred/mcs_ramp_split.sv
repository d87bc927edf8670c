module mcs_ramp_split
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
#(
  parameter int unsigned ValueBits  = ValueWidth,
  parameter int unsigned CountBits  = SampleCountWidth,
  parameter int unsigned QueueDepth = 16,
  parameter int unsigned CutDepth   = 16
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            flush_i,
  input  value_edge_t [MaxValueEdges-1:0] value_edge_i,
  input  logic        [MaxValueEdges-1:0] value_edge_valid_i,
  input  logic                            elem_valid_i,
  input  elem_t                           elem_i,
  output logic                            elem_ready_o,
  output logic                            word_valid_o,
  output split_word_t                     word_o,
  input  logic                            word_ready_i
);

  localparam int unsigned Edges = MaxValueEdges;
  localparam int unsigned EdgeIndexWidth = $clog2(Edges);
  localparam int unsigned EdgeCountWidth = $clog2(Edges + 1);
  localparam int unsigned EdgeBits = ValueBits + 1;
  localparam int unsigned WideBits = ValueBits + 2;
  localparam int unsigned IndexBits = CountBits + 1;
  localparam int unsigned CreditWidth = $clog2(CutDepth + 1);
  localparam int unsigned QueueLevelWidth = $clog2(QueueDepth + 1);
  localparam int unsigned SumSegment = 11;

  typedef logic signed [EdgeBits-1:0] edge_value_t;
  typedef logic signed [WideBits-1:0] wide_value_t;

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [ValueBits-1:0] value_t;
  typedef logic [CountBits-1:0] count_t;

  typedef struct packed {
    logic [EdgeIndexWidth-1:0] edge_index;
    logic falling;
    logic last;
    logic [TimeWidth-1:0] time_start;
    logic [TimeWidth-1:0] step;
    count_t count;
    value_t value_first;
    value_t value_last;
  } cut_tag_t;

  typedef struct packed {
    elem_t elem;
    logic  split;
  } entry_t;

  localparam int unsigned EntryBits = $bits(entry_t);
  localparam int unsigned EntryLowBits = EntryBits / 2;

  typedef logic [EntryLowBits-1:0] entry_low_t;
  typedef logic [EntryBits-EntryLowBits-1:0] entry_high_t;

  // a cut with the count and sum of the piece it closes and of the rest of the segment, formed
  // on the push side so that the head only selects
  typedef struct packed {
    logic keep;
    logic last;
    count_t before_count;
    value_t value_before;
    edge_value_t before_sum;
    count_t rest_count;
    value_t value_after;
    edge_value_t rest_sum;
    logic [TimeWidth-1:0] time_after;
  } cut_t;

  function automatic edge_value_t sample_value(input logic [ValueWidth-1:0] value);
    return edge_value_t'($signed(value[ValueBits-1:0]));
  endfunction

  function automatic wide_value_t wide(input edge_value_t value);
    return wide_value_t'(value);
  endfunction

  function automatic logic [EdgeCountWidth-1:0] ones(input logic [Edges-1:0] bits);
    logic [EdgeCountWidth-1:0] count;
    count = '0;
    for (int unsigned j = 0; j < Edges; j++) begin
      count += EdgeCountWidth'(bits[j]);
    end
    return count;
  endfunction

  function automatic logic [EdgeIndexWidth-1:0] index_of(input logic [Edges-1:0] one_hot);
    logic [EdgeIndexWidth-1:0] index;
    index = '0;
    for (int unsigned j = 0; j < Edges; j++) begin
      index |= one_hot[j] ? EdgeIndexWidth'(j) : '0;
    end
    return index;
  endfunction

  function automatic ramp_piece_t make_piece(input logic [CountBits-1:0] count, input value_t first,
                                             input value_t last, input edge_value_t sum,
                                             input logic [TimeWidth-1:0] time_start);
    ramp_piece_t piece;
    piece.count = SampleCountWidth'(count);
    piece.first = ValueWidth'($signed(first));
    piece.last = ValueWidth'($signed(last));
    piece.sum = (ValueWidth + 1)'(sum);
    piece.time_start = time_start;
    return piece;
  endfunction

  function automatic edge_value_t extend(input value_t value);
    return edge_value_t'($signed(value));
  endfunction

  function automatic edge_value_t value_sum(input value_t first, input value_t last);
    return extend(first) + extend(last);
  endfunction

  // prefix-tree add and signed compare at arrival, because synthesis builds the carry-select
  // adder and the plain compare there as 33-bit ripples behind the element skid
  function automatic edge_value_t prefix_sum(input edge_value_t a, input edge_value_t b);
    logic [EdgeBits-1:0] carry_generate;
    logic [EdgeBits-1:0] carry_propagate;
    carry_generate  = a & b;
    carry_propagate = a ^ b;
    for (int unsigned span = 1; span < EdgeBits; span *= 2) begin
      for (int unsigned j = EdgeBits - 1; j >= span; j--) begin
        carry_generate[j]  = carry_generate[j] | (carry_propagate[j] & carry_generate[j-span]);
        carry_propagate[j] = carry_propagate[j] & carry_propagate[j-span];
      end
    end
    return edge_value_t'((a ^ b) ^ {carry_generate[EdgeBits-2:0], 1'b0});
  endfunction

  function automatic logic at_or_below(input edge_value_t bound, input edge_value_t value);
    logic [EdgeBits-1:0] left;
    logic [EdgeBits-1:0] right;
    logic [EdgeBits-1:0] above;
    logic [EdgeBits-1:0] equal;
    left  = {~bound[EdgeBits-1], bound[EdgeBits-2:0]};
    right = {~value[EdgeBits-1], value[EdgeBits-2:0]};
    above = left & ~right;
    equal = ~(left ^ right);
    for (int unsigned span = 1; span < EdgeBits; span *= 2) begin
      for (int unsigned j = 0; j + span < EdgeBits; j++) begin
        above[j] = above[j+span] | (equal[j+span] & above[j]);
        equal[j] = equal[j+span] & equal[j];
      end
    end
    return !above[0];
  endfunction

  // an element with no cut leaves whole, a linear one as a single piece
  function automatic split_word_t whole_word(input elem_t element, input edge_value_t sum);
    split_word_t word;
    word = '0;
    word.elem = element;
    word.first_word = 1'b1;
    word.last_word = 1'b1;
    if (element.kind == ElemLinear) begin
      word.piece_valid = 2'b01;
      word.piece[0] = make_piece(
        element.count[CountBits-1:0],
        element.value0[ValueBits-1:0],
        element.value1[ValueBits-1:0],
        sum,
        element.time_start
      );
    end
    return word;
  endfunction

  edge_value_t [Edges-1:0] edge_value;

  for (genvar j = 0; j < Edges; j++) begin : g_edge
    assign edge_value[j] = edge_value_t'(value_edge_i[j]);
  end

  // arrival
  logic take;
  logic in_plain;
  logic in_split;
  logic in_falling;
  edge_value_t in_first;
  edge_value_t in_last;
  logic [Edges-1:0] below_first;
  logic [Edges-1:0] below_last;
  logic [Edges-1:0] crossed;
  logic [EdgeCountWidth-1:0] below_first_count;
  logic [Edges-1:0] first_above;
  logic [Edges-1:0] last_below;
  logic [EdgeIndexWidth-1:0] in_index;
  value_t in_magnitude;
  edge_value_t in_sum;

  entry_t in_entry;
  logic queue_empty;
  logic out_free;
  logic bypass_valid;
  logic direct;
  logic into_out;
  logic into_queue;
  split_word_t bypass_word;

  // issue
  logic [Edges-1:0] issue_crossed_q;
  logic issue_any;
  logic issue_single;
  logic issue_load;
  logic [EdgeIndexWidth-1:0] issue_index_q;
  logic issue_falling_q;
  edge_value_t issue_first_q;
  value_t issue_divisor_q;
  logic [TimeWidth-1:0] issue_time_q;
  logic [TimeWidth-1:0] issue_step_q;
  count_t issue_count_q;
  value_t issue_last_q;
  logic issue_go;
  logic credit_ok;
  logic [CreditWidth-1:0] credit_q;
  wide_value_t issue_edge;
  wide_value_t issue_first;
  logic [ValueBits:0] issue_dividend;

  logic div_valid_q;
  logic [ValueBits:0] div_dividend_q;
  value_t div_divisor_q;
  cut_tag_t div_tag_q;

  // division results and the values at each cut
  logic rsp_valid;
  logic [CountBits-1:0] rsp_quotient;
  value_t rsp_remainder;
  value_t rsp_divisor;
  cut_tag_t rsp_tag;
  wide_value_t rsp_edge;
  wide_value_t rsp_remainder_wide;
  value_t rsp_before;

  logic p1_valid_q;
  index_t p1_index_q;
  value_t p1_before_q;
  logic p1_falling_q;
  value_t p1_divisor_q;
  span_parts_t p1_parts_q;
  logic [TimeWidth-1:0] p1_time_q;
  logic p1_last_q;
  count_t p1_count_q;
  value_t p1_first_q;
  value_t p1_value_last_q;

  value_t p2_after;
  logic [TimeWidth-1:0] p2_even;
  logic [TimeWidth-1:0] p2_odd;
  logic [TimeWidth-1:0] p2_save;
  logic [TimeWidth-1:0] p2_carry;
  logic [TimeWidth-1:0] p2_time;
  cut_t p2_cut;
  logic cut_push_ready;

  // start of the open piece as the head will see it
  logic push_fresh_q;
  index_t push_index_q;
  value_t push_value_q;
  index_t push_start_index;
  value_t push_start_value;
  index_t push_count;
  logic p2_keep;
  count_t p2_after_count;
  count_t p2_start_count;
  value_t p2_addend;
  value_t p2_after_save;
  value_t p2_after_carry;
  value_t p2_after_low;
  logic p2_after_top;
  edge_value_t p2_after_sum;
  edge_value_t p2_start_sum;
  edge_value_t p2_before_sum;

  // queue head and assembly
  logic queue_push_ready;
  logic [QueueLevelWidth-1:0] queue_level;
  logic head_valid;
  entry_t head;
  entry_low_t head_low;
  entry_high_t head_high;
  logic high_push_ready;
  logic high_valid;
  logic [QueueLevelWidth-1:0] high_level;
  logic [CreditWidth-1:0] cut_level;
  logic queue_pop;
  logic cut_valid;
  cut_t cut;
  logic cut_pop;

  logic fresh_q;
  logic emitted_q;
  value_t start_value_q;
  logic [TimeWidth-1:0] start_time_q;
  value_t start_value;
  logic [TimeWidth-1:0] start_time;
  logic keep;
  value_t final_first;
  logic [TimeWidth-1:0] final_time;
  edge_value_t head_first;
  edge_value_t head_last;
  edge_value_t head_sum;
  ramp_piece_t cut_piece;
  ramp_piece_t final_piece;
  split_word_t head_word;
  logic head_word_valid;
  logic head_skip;
  logic out_load_head;

  logic out_valid_q;
  split_word_t out_q;

  // edge compares at arrival, valid edges first and ascending so both masks are prefixes
  assign in_first = sample_value(elem_i.value0);
  assign in_last = sample_value(elem_i.value1);
  assign in_falling = elem_i.slope[ValueBits-1];
  assign in_magnitude = in_falling ? -elem_i.slope[ValueBits-1:0] : elem_i.slope[ValueBits-1:0];

  for (genvar j = 0; j < Edges; j++) begin : g_compare
    assign below_first[j] = value_edge_valid_i[j] && at_or_below(edge_value[j], in_first);
    assign below_last[j]  = value_edge_valid_i[j] && at_or_below(edge_value[j], in_last);
  end

  assign crossed = below_first ^ below_last;

  assign in_sum = prefix_sum(in_first, in_last);
  assign below_first_count = ones(below_first);

  // first edge to divide by, the lowest above the first sample when rising and the highest at
  // or below it when falling, taken from the prefix mask since a count and its decrement miss
  // the clock behind the compares
  for (genvar j = 0; j < Edges; j++) begin : g_first_edge
    if (j == 0) begin : g_low
      assign first_above[j] = !below_first[j];
    end else begin : g_above
      assign first_above[j] = below_first[j-1] && !below_first[j];
    end
    if (j == Edges - 1) begin : g_high
      assign last_below[j] = below_first[j];
    end else begin : g_below
      assign last_below[j] = below_first[j] && !below_first[j+1];
    end
  end

  assign in_index = in_falling ? index_of(last_below) : index_of(first_above);

  // the decode lane's crossing flag picks the path, so the pass-through waits on no compare
  assign in_plain = !(elem_i.kind == ElemLinear && elem_i.crossing);
  assign in_split = !in_plain && (crossed != '0);

  assign in_entry = '{elem: elem_i, split: in_split};
  assign queue_empty = (queue_level == '0);
  assign out_free = !out_valid_q || word_ready_i;
  assign bypass_valid = elem_valid_i && queue_empty && !out_valid_q && in_plain;
  assign bypass_word = whole_word(elem_i, in_sum);

  // edges left to issue, kept as a mask so that no population count follows the compares
  assign credit_ok = (credit_q != CreditWidth'(CutDepth));
  assign issue_any = (issue_crossed_q != '0);
  assign issue_single = issue_any && ((issue_crossed_q & (issue_crossed_q - 1'b1)) == '0);
  assign issue_go = issue_any && credit_ok;
  assign issue_load = !issue_any || (issue_single && credit_ok);
  assign elem_ready_o = queue_push_ready && issue_load;

  assign take = elem_valid_i && elem_ready_o && !flush_i;
  assign direct = take && bypass_valid && word_ready_i;
  assign into_out = take && queue_empty && in_plain && !direct && out_free;
  assign into_queue = take && !direct && !into_out;

  // queue of every element behind a split one, in two halves so that each fifo stays in flops
  mcs_fifo #(
    .data_t(entry_low_t),
    .Depth (QueueDepth)
  ) u_queue_low (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(into_queue),
    .push_data_i (in_entry[EntryLowBits-1:0]),
    .push_ready_o(queue_push_ready),
    .pop_valid_o (head_valid),
    .pop_data_o  (head_low),
    .pop_ready_i (queue_pop),
    .level_o     (queue_level)
  );

  mcs_fifo #(
    .data_t(entry_high_t),
    .Depth (QueueDepth)
  ) u_queue_high (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(into_queue),
    .push_data_i (in_entry[EntryBits-1:EntryLowBits]),
    .push_ready_o(high_push_ready),
    .pop_valid_o (high_valid),
    .pop_data_o  (head_high),
    .pop_ready_i (queue_pop),
    .level_o     (high_level)
  );

  assign head = {head_high, head_low};

  // issue, one division per cycle in cut order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_crossed_q <= '0;
    end else if (flush_i) begin
      issue_crossed_q <= '0;
    end else if (take && !in_plain) begin
      issue_crossed_q <= crossed;
    end else if (issue_go) begin
      issue_crossed_q[issue_index_q] <= 1'b0;
    end
  end

  // issue registers load whenever no edge is left after this cycle, element taken or not,
  // because the element's valid arrives late through the window splitter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_index_q   <= '0;
      issue_falling_q <= 1'b0;
    end else if (issue_load) begin
      issue_index_q   <= in_index;
      issue_falling_q <= in_falling;
    end else if (issue_go) begin
      issue_index_q <= issue_falling_q ? issue_index_q - 1'b1 : issue_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_load) begin
      issue_first_q <= in_first;
      issue_divisor_q <= in_magnitude;
      issue_time_q <= elem_i.time_start;
      issue_step_q <= elem_i.step;
      issue_count_q <= elem_i.count[CountBits-1:0];
      issue_last_q <= elem_i.value1[ValueBits-1:0];
    end
  end

  // rising: edge - first - 1, falling: first - edge
  assign issue_edge = wide(edge_value[issue_index_q]);
  assign issue_first = wide(issue_first_q);
  assign issue_dividend = (ValueBits + 1)'(issue_falling_q ? issue_first - issue_edge :
                                                             issue_edge + ~issue_first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_valid_q <= 1'b0;
    end else if (flush_i) begin
      div_valid_q <= 1'b0;
    end else begin
      div_valid_q <= issue_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_go) begin
      div_dividend_q <= issue_dividend;
      div_divisor_q <= issue_divisor_q;
      div_tag_q <= '{
        edge_index: issue_index_q,
        falling: issue_falling_q,
        last: issue_single,
        time_start: issue_time_q,
        step: issue_step_q,
        count: issue_count_q,
        value_first: value_t'(issue_first_q),
        value_last: issue_last_q
      };
    end
  end

  mcs_cross_div #(
    .tag_t        (cut_tag_t),
    .DividendWidth(ValueBits + 1),
    .DivisorWidth (ValueBits),
    .QuotientWidth(CountBits)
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

  // value before the cut: edge - 1 - remainder rising, edge + remainder falling
  assign rsp_edge = wide(edge_value[rsp_tag.edge_index]);
  assign rsp_remainder_wide = wide_value_t'(rsp_remainder);
  assign rsp_before = ValueBits'(rsp_tag.falling ? rsp_edge + rsp_remainder_wide :
                                                   rsp_edge + ~rsp_remainder_wide);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else if (flush_i) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= rsp_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid) begin
      p1_index_q <= index_t'(rsp_quotient) + index_t'(2);
      p1_before_q <= rsp_before;
      p1_falling_q <= rsp_tag.falling;
      p1_divisor_q <= rsp_divisor;
      p1_parts_q <= span_parts(SampleCountWidth'(rsp_quotient + 1'b1), rsp_tag.step);
      p1_time_q <= rsp_tag.time_start;
      p1_last_q <= rsp_tag.last;
      p1_count_q <= rsp_tag.count;
      p1_first_q <= rsp_tag.value_first;
      p1_value_last_q <= rsp_tag.value_last;
    end
  end

  // time after the cut: start plus both halves of the partial products, saved carries first
  assign p2_after = p1_falling_q ? p1_before_q - p1_divisor_q : p1_before_q + p1_divisor_q;
  assign p2_even  = span_even(p1_parts_q);
  assign p2_odd   = span_odd(p1_parts_q);
  assign p2_save  = p2_even ^ p2_odd ^ p1_time_q;
  assign p2_carry = ((p2_even & p2_odd) | (p2_even & p1_time_q) | (p2_odd & p1_time_q)) << 1;

  mcs_carry_select #(
    .Width  (TimeWidth),
    .Segment(16)
  ) u_time_add (
    .a_i  (p2_save),
    .b_i  (p2_carry),
    .sum_o(p2_time)
  );

  // the head takes the cuts in push order, so the start of its open piece is tracked here
  assign push_start_index = push_fresh_q ? index_t'(1) : push_index_q;
  assign push_start_value = push_fresh_q ? p1_first_q : push_value_q;
  assign push_count = index_t'(p1_count_q);

  // cuts that do not rise above the last one kept, or that leave no sample after them, are
  // dropped, so no piece is empty even when two edges fall between the same samples
  assign p2_keep = (p1_index_q > push_start_index) && (p1_index_q <= push_count);
  assign p2_after_count = count_t'(push_count + index_t'(1) - p1_index_q);
  assign p2_start_count = count_t'(push_count + index_t'(1) - push_start_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_fresh_q <= 1'b1;
    end else if (flush_i) begin
      push_fresh_q <= 1'b1;
    end else if (p1_valid_q) begin
      push_fresh_q <= p1_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      push_index_q <= p2_keep ? p1_index_q : push_start_index;
      push_value_q <= p2_keep ? p2_after : push_start_value;
    end
  end

  // value after the cut plus the segment's last value in one carry-save step, with the top bit
  // taken from the signs since the value after the cut wraps at its own width
  assign p2_addend = p1_falling_q ? ~p1_divisor_q : p1_divisor_q;
  assign p2_after_save = p1_before_q ^ p2_addend ^ p1_value_last_q;
  assign p2_after_carry = {
    (p1_before_q[ValueBits-2:0] & p2_addend[ValueBits-2:0]) |
        (p1_before_q[ValueBits-2:0] & p1_value_last_q[ValueBits-2:0]) |
        (p2_addend[ValueBits-2:0] & p1_value_last_q[ValueBits-2:0]),
    p1_falling_q
  };

  mcs_carry_select #(
    .Width  (ValueBits),
    .Segment(SumSegment)
  ) u_after_sum (
    .a_i  (p2_after_save),
    .b_i  (p2_after_carry),
    .sum_o(p2_after_low)
  );

  assign p2_after_top = (p2_after[ValueBits-1] == p1_value_last_q[ValueBits-1]) ?
      p2_after[ValueBits-1] : p2_after_low[ValueBits-1];
  assign p2_after_sum = {p2_after_top, p2_after_low};

  mcs_carry_select #(
    .Width  (EdgeBits),
    .Segment(SumSegment)
  ) u_start_sum (
    .a_i  (extend(push_start_value)),
    .b_i  (extend(p1_value_last_q)),
    .sum_o(p2_start_sum)
  );

  mcs_carry_select #(
    .Width  (EdgeBits),
    .Segment(SumSegment)
  ) u_before_sum (
    .a_i  (extend(push_start_value)),
    .b_i  (extend(p1_before_q)),
    .sum_o(p2_before_sum)
  );

  assign p2_cut = '{
      keep: p2_keep,
      last: p1_last_q,
      before_count: count_t'(p1_index_q - push_start_index),
      value_before: p1_before_q,
      before_sum: p2_before_sum,
      rest_count: p2_keep ? p2_after_count : p2_start_count,
      value_after: p2_after,
      rest_sum: p2_keep ? p2_after_sum : p2_start_sum,
      time_after: p2_time
    };

  mcs_fifo #(
    .data_t(cut_t),
    .Depth (CutDepth)
  ) u_cuts (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(p1_valid_q),
    .push_data_i (p2_cut),
    .push_ready_o(cut_push_ready),
    .pop_valid_o (cut_valid),
    .pop_data_o  (cut),
    .pop_ready_i (cut_pop),
    .level_o     (cut_level)
  );

  // head
  assign start_value = fresh_q ? head.elem.value0[ValueBits-1:0] : start_value_q;
  assign start_time = fresh_q ? head.elem.time_start : start_time_q;
  assign keep = cut.keep;
  assign final_first = keep ? cut.value_after : start_value;
  assign final_time = keep ? cut.time_after : start_time;
  assign head_first = sample_value(head.elem.value0);
  assign head_last = sample_value(head.elem.value1);

  // whole-element sum on a carry-select adder, since a 33-bit ripple behind the queue read
  // missed the clock
  mcs_carry_select #(
    .Width  (EdgeBits),
    .Segment(SumSegment)
  ) u_head_sum (
    .a_i  (head_first),
    .b_i  (head_last),
    .sum_o(head_sum)
  );

  assign cut_piece = make_piece(
    cut.before_count, start_value, cut.value_before, cut.before_sum, start_time
  );
  assign final_piece = make_piece(
    cut.rest_count, final_first, head.elem.value1[ValueBits-1:0], cut.rest_sum, final_time
  );

  always_comb begin
    if (head.split) begin
      head_word = '0;
      head_word.elem = head.elem;
      head_word.piece_valid = {keep && cut.last, keep || cut.last};
      head_word.piece[0] = keep ? cut_piece : final_piece;
      head_word.piece[1] = final_piece;
      head_word.first_word = !emitted_q;
      head_word.last_word = cut.last;
    end else begin
      head_word = whole_word(head.elem, head_sum);
    end
  end

  assign head_word_valid = head_valid && (!head.split || (cut_valid && (keep || cut.last)));
  assign head_skip = head_valid && head.split && cut_valid && !keep && !cut.last;
  assign out_load_head = head_word_valid && out_free;
  assign cut_pop = head_skip || (out_load_head && head.split);
  assign queue_pop = out_load_head && (!head.split || cut.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q   <= 1'b1;
      emitted_q <= 1'b0;
    end else if (flush_i) begin
      fresh_q   <= 1'b1;
      emitted_q <= 1'b0;
    end else if (cut_pop) begin
      fresh_q   <= cut.last;
      emitted_q <= !cut.last && (emitted_q || keep);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cut_pop) begin
      start_value_q <= final_first;
      start_time_q  <= final_time;
    end
  end

  // division credits, so the cut fifo never overflows while the divider cannot stall
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (flush_i) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CreditWidth'(issue_go) - CreditWidth'(cut_pop);
    end
  end

  // output word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else if (into_out || out_load_head) begin
      out_valid_q <= 1'b1;
    end else if (word_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  // loaded whenever free, so that the late element valid only sets out_valid_q
  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_q <= out_load_head ? head_word : bypass_word;
    end
  end

  assign word_valid_o = !flush_i && (out_valid_q || bypass_valid);
  assign word_o = out_valid_q ? out_q : bypass_word;

`ifndef SYNTHESIS
  logic word_taken;
  logic word_held;
  logic [CountBits:0] sent_q;
  logic [CountBits:0] word_samples;

  assign word_taken = word_valid_o && word_ready_i;
  assign word_held = word_valid_o && !word_ready_i;
  assign word_samples = (word_o.piece_valid[0] ? (CountBits + 1)'(word_o.piece[0].count) : '0) +
      (word_o.piece_valid[1] ? (CountBits + 1)'(word_o.piece[1].count) : '0);

  // sums formed before the cut fifo, against plain adds at both ends
  edge_value_t after_sum_check;
  edge_value_t start_sum_check;
  edge_value_t before_sum_check;
  edge_value_t head_before_check;
  edge_value_t head_rest_check;

  assign after_sum_check   = value_sum(p2_after, p1_value_last_q);
  assign start_sum_check   = value_sum(push_start_value, p1_value_last_q);
  assign before_sum_check  = value_sum(push_start_value, p1_before_q);
  assign head_before_check = value_sum(start_value, cut.value_before);
  assign head_rest_check   = value_sum(final_first, head.elem.value1[ValueBits-1:0]);

  // compare trees at arrival against plain compares
  logic [Edges-1:0] below_first_check;
  logic [Edges-1:0] below_last_check;

  for (genvar j = 0; j < Edges; j++) begin : g_compare_check
    assign below_first_check[j] = value_edge_valid_i[j] && (edge_value[j] <= in_first);
    assign below_last_check[j]  = value_edge_valid_i[j] && (edge_value[j] <= in_last);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (flush_i) begin
      sent_q <= '0;
    end else if (word_taken) begin
      sent_q <= word_o.last_word ? '0 : sent_q + word_samples;
    end
  end

  // handshake, tiling and sum checks
  word_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    word_held |=> word_valid_o && $stable(
    word_o
  ));

  pieces_tile_segment :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    word_taken && word_o.last_word && word_o.elem.kind == ElemLinear |->
      sent_q + word_samples == (CountBits + 1)'(word_o.elem.count));

  first_word_opens :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    word_taken |-> word_o.first_word == (sent_q == '0));

  after_sum_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p1_valid_q |-> p2_after_sum == after_sum_check);

  start_sums_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p1_valid_q |-> p2_start_sum == start_sum_check && p2_before_sum == before_sum_check);

  head_start_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid && head.split && cut_valid |-> cut.before_sum == head_before_check);

  compares_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    below_first == below_first_check && below_last == below_last_check);

  head_last_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid && head.split && cut_valid |-> cut.rest_sum == head_rest_check);
`endif

  // queue, credit and piece checks
  queue_halves_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    high_valid == head_valid && high_level == queue_level && high_push_ready == queue_push_ready);

  queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) into_queue |-> queue_push_ready);

  cuts_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p1_valid_q |-> cut_push_ready);

  credit_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditWidth'(CutDepth));

  issued_edge_crossed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_go |-> issue_crossed_q[issue_index_q]);

  issue_walk_in_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_any |-> issue_crossed_q[issue_index_q]);

  empty_queue_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_empty |-> elem_ready_o);

  pieces_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_valid_o |-> word_o.piece_valid != 2'b10);

  no_empty_piece :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_valid_o |-> (!word_o.piece_valid[0] || word_o.piece[0].count != '0) &&
      (!word_o.piece_valid[1] || word_o.piece[1].count != '0));

  whole_sums_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_sum == in_first + in_last && head_sum == head_first + head_last);

  below_first_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> ((below_first + 1'b1) & below_first) == '0);

  below_last_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> ((below_last + 1'b1) & below_last) == '0);

  first_edge_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && in_split |-> in_index == (in_falling ? EdgeIndexWidth'(below_first_count - 1'b1) :
      EdgeIndexWidth'(below_first_count)));

  crossing_flag_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && elem_i.kind == ElemLinear |-> elem_i.crossing == (crossed != '0));

  queue_fills :
  cover property (@(posedge clk_i) disable iff (!rst_ni) queue_level == QueueLevelWidth'(QueueDepth));

  two_piece_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    word_valid_o && word_ready_i && word_o.piece_valid == 2'b11);

  repeated_cut_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    p1_valid_q && !p2_keep && p1_index_q == push_start_index);

  flush_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush_i && credit_q != cut_level);

endmodule
