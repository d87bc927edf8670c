module fv_ramp_split
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
(
  input logic            clk_i,
  input logic            flush_i,
  input logic            elem_valid_i,
  input logic [1:0]      kind_i,
  input logic [3:0]      count_i,
  input logic [7:0]      first_i,
  input logic [7:0]      slope_i,
  input logic            watch_i,
  input logic            word_ready_i,
  input logic [3:0][8:0] edge_i,
  input logic [2:0]      edge_count_i
);

  localparam int unsigned ValueBits = 8;
  localparam int unsigned CountBits = 4;
`ifdef FV_VALUES
  // two edges still give rising and falling segments that cross both, at a fraction of the
  // solver time of four
  localparam int unsigned Edges = 2;
`else
  localparam int unsigned Edges = 4;
`endif
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned OpenWidth = 4;
  localparam int unsigned SampleWidth = 13;

  typedef logic signed [SampleWidth-1:0] sample_t;

  // a slope times a sample index below 32, by shifts and adds to keep the solver's work small
  function automatic sample_t times(input sample_t slope, input logic [4:0] index);
    sample_t product;
    product = '0;
    for (int unsigned i = 0; i < 5; i++) begin
      if (index[i]) begin
        product = product + (slope <<< i);
      end
    end
    return product;
  endfunction

  // reset, then edges fixed for the whole run
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  logic signed [Edges-1:0][8:0] edge_q;
  logic [2:0] edge_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      edge_q <= edge_i;
      edge_count_q <= edge_count_i;
    end
  end

  // an element of a signed packed array is unsigned, so each edge is sign-extended here once
  value_edge_t [MaxValueEdges-1:0] value_edge;
  logic [MaxValueEdges-1:0] value_edge_valid;
  sample_t [Edges-1:0] edge_sample;

  always_comb begin
    value_edge = '0;
    value_edge_valid = '0;
    for (int unsigned j = 0; j < Edges; j++) begin
      edge_sample[j] = sample_t'($signed(edge_q[j]));
      value_edge[j] = value_edge_t'($signed(edge_q[j]));
      value_edge_valid[j] = (3'(j) < edge_count_q);
    end
  end

  // the element: samples first + k * slope for k below count, all within eight bits
  sample_t in_first;
  sample_t in_slope;
  sample_t in_last;
  logic in_crossing;
  elem_t elem;

  assign in_first = sample_t'($signed(first_i));
  assign in_slope = sample_t'($signed(slope_i));
  assign in_last  = in_first + times(in_slope, 5'(count_i - 1'b1));

  always_comb begin
    in_crossing = 1'b0;
    for (int unsigned j = 0; j < Edges; j++) begin
      if (value_edge_valid[j] && ((in_first < edge_sample[j] &&
                                   edge_sample[j] <= in_last) ||
                                  (in_last < edge_sample[j] &&
                                   edge_sample[j] <= in_first))) begin
        in_crossing = 1'b1;
      end
    end
  end

  always_comb begin
    elem = '0;
    elem.kind = elem_kind_e'(kind_i);
    elem.count = SampleCountWidth'(count_i);
    elem.value0 = ValueWidth'(in_first);
    elem.value1 = ValueWidth'(in_last);
    elem.slope = ValueWidth'(in_slope);
    elem.crossing = (elem.kind == ElemLinear) && in_crossing;
  end

  logic elem_ready;
  logic word_valid;
  split_word_t word;

  mcs_ramp_split #(
    .ValueBits (ValueBits),
    .CountBits (CountBits),
    .QueueDepth(QueueDepth),
    .CutDepth  (QueueDepth)
  ) u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .flush_i           (flush_i),
    .value_edge_i      (value_edge),
    .value_edge_valid_i(value_edge_valid),
    .elem_valid_i      (elem_valid_i),
    .elem_i            (elem),
    .elem_ready_o      (elem_ready),
    .word_valid_o      (word_valid),
    .word_o            (word),
    .word_ready_i      (word_ready_i)
  );

  // one watched linear element; the words ahead of it belong to elements accepted before it
  logic accept;
  logic taken;
  logic done;
  logic [OpenWidth-1:0] open_q;
  logic watch_used_q;
  logic watch_armed_q;
  logic [OpenWidth-1:0] ahead_q;
  sample_t watch_first_q;
  sample_t watch_slope_q;
  logic [3:0] watch_count_q;
  logic [4:0] watch_sent_q;

  logic watch_new;
  logic watch_active;
  logic [OpenWidth-1:0] watch_ahead;
  sample_t watch_first;
  sample_t watch_slope;
  logic [3:0] watch_count;
  logic watched_word;
  logic [1:0][4:0] piece_start;
  logic [1:0][4:0] piece_end;
  sample_t [1:0] piece_first;
  sample_t [1:0] piece_last;
  logic [1:0] piece_flat;

  assign accept = elem_valid_i && elem_ready && !flush_i;
  assign taken = word_valid && word_ready_i;
  assign done = taken && word.last_word;

  assign watch_new = accept && watch_i && (elem.kind == ElemLinear) && !watch_used_q;
  assign watch_active = watch_armed_q || watch_new;
  assign watch_ahead = watch_armed_q ? ahead_q : open_q;
  assign watch_first = watch_armed_q ? watch_first_q : in_first;
  assign watch_slope = watch_armed_q ? watch_slope_q : in_slope;
  assign watch_count = watch_armed_q ? watch_count_q : count_i;
  assign watched_word = taken && watch_active && (watch_ahead == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      open_q <= '0;
      watch_used_q <= 1'b0;
      watch_armed_q <= 1'b0;
      ahead_q <= '0;
      watch_sent_q <= '0;
    end else if (flush_i) begin
      open_q <= '0;
      watch_armed_q <= 1'b0;
    end else begin
      open_q <= open_q + OpenWidth'(accept) - OpenWidth'(done);
      if (watch_new) begin
        watch_used_q  <= 1'b1;
        watch_first_q <= in_first;
        watch_slope_q <= in_slope;
        watch_count_q <= count_i;
      end
      if (watch_active) begin
        watch_armed_q <= !(done && watch_ahead == '0);
        ahead_q <= watch_ahead - OpenWidth'(done && watch_ahead != '0);
      end
      if (watch_new) begin
        watch_sent_q <= '0;
      end
      if (watched_word) begin
        watch_sent_q <= piece_end[word.piece_valid[1]];
      end
    end
  end

  // each piece of the watched element, from the samples it should hold

  always_comb begin
    piece_start[0] = (watch_new && !watch_armed_q) ? 5'd0 : watch_sent_q;
    piece_end[0]   = piece_start[0] + 5'(word.piece[0].count);
    piece_start[1] = piece_end[0];
    piece_end[1]   = piece_start[1] + 5'(word.piece[1].count);
    for (int unsigned p = 0; p < 2; p++) begin
      piece_first[p] = watch_first + times(watch_slope, piece_start[p]);
      piece_last[p]  = watch_first + times(watch_slope, piece_end[p] - 1'b1);
      piece_flat[p]  = 1'b1;
      for (int unsigned j = 0; j < Edges; j++) begin
        if (value_edge_valid[j] &&
            !((edge_sample[j] <= piece_first[p] && edge_sample[j] <= piece_last[p]) ||
              (edge_sample[j] > piece_first[p] && edge_sample[j] > piece_last[p]))) begin
          piece_flat[p] = 1'b0;
        end
      end
    end
  end

  // crossing segments that have left whole, for the depth cover
  logic [1:0] crossed_done_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      crossed_done_q <= '0;
    end else if (taken && word.last_word && word.elem.crossing && crossed_done_q != 2'd3) begin
      crossed_done_q <= crossed_done_q + 1'b1;
    end
  end

  // divider results against the dividend two stages back; the divider task proves this, and
  // the other tasks cut the quotient and remainder free and assume it to spare the solver
  // from searching the divider's trial subtractions
  localparam int unsigned ProductWidth = ValueBits + CountBits;

  logic [1:0][ValueBits:0] dividend_q;
  logic divide_fits;
  logic divide_ok;

  always_ff @(posedge clk_i) begin
    if (u_dut.div_valid_q) begin
      dividend_q[0] <= u_dut.div_dividend_q;
    end
    if (u_dut.u_div.valid_q[0]) begin
      dividend_q[1] <= dividend_q[0];
    end
  end

  assign divide_fits = ProductWidth'(dividend_q[1]) <
      (ProductWidth'(u_dut.rsp_divisor) << CountBits);
  assign divide_ok = ProductWidth'(u_dut.rsp_quotient) * ProductWidth'(u_dut.rsp_divisor) +
      ProductWidth'(u_dut.rsp_remainder) == ProductWidth'(dividend_q[1]) &&
      u_dut.rsp_remainder < u_dut.rsp_divisor;

`ifdef FV_DIVIDER
  always @(posedge clk_i) begin
    if (rst_n) begin
      assert (!u_dut.rsp_valid || !divide_fits || divide_ok);
    end
  end
`else
  always @(posedge clk_i) begin
    assume (!u_dut.rsp_valid || !divide_fits || divide_ok);
  end
`endif

  // legal inputs: sorted distinct edges, nonzero counts, eight-bit samples, one watched element
  always @(posedge clk_i) begin
    assume (edge_count_q <= 3'(Edges));
    for (int unsigned j = 0; j + 1 < Edges; j++) begin
      assume (3'(j + 1) >= edge_count_q || $signed(edge_q[j]) < $signed(edge_q[j+1]));
    end
    assume (count_i != '0);
    assume (in_last >= -sample_t'(128) && in_last <= sample_t'(127));
  end

`ifndef FV_DIVIDER
  always @(posedge clk_i) begin
    if (rst_n) begin
      // every division fits the quotient
      assert (!u_dut.rsp_valid || divide_fits);

      // the issue walk stays on edges still in the crossed-edge mask
      assert (!u_dut.issue_go || u_dut.issue_crossed_q[u_dut.issue_index_q]);
      assert (!u_dut.issue_any || u_dut.issue_crossed_q[u_dut.issue_index_q]);

      // words in order and whole
      assert (!word_valid || word.piece_valid != 2'b10);
      assert (!taken || word.elem.kind == ElemLinear || (word.piece_valid == 2'b00 &&
                                                         word.first_word && word.last_word));
      assert (!taken || word.elem.kind != ElemLinear || word.piece_valid[0]);
      assert (!word_valid || !word.piece_valid[0] || word.piece[0].count != '0);
      assert (!word_valid || !word.piece_valid[1] || word.piece[1].count != '0);
      assert (open_q <= OpenWidth'(QueueDepth + 1));

      // the watched element's words tile it once, in order, each piece flat against every edge
      if (watched_word) begin
        assert (word.elem.kind == ElemLinear);
        assert (word.elem.value0 == ValueWidth'(watch_first));
        assert (word.elem.slope == ValueWidth'(watch_slope));
        assert (word.elem.count == SampleCountWidth'(watch_count));
        assert (word.first_word == (piece_start[0] == '0));
        assert (!word.last_word || piece_end[word.piece_valid[1]] == 5'(watch_count));
        assert (word.last_word || piece_end[word.piece_valid[1]] < 5'(watch_count));
`ifndef FV_TILING
        assert (word.piece[0].first == ValueWidth'(piece_first[0]));
        assert (word.piece[0].last == ValueWidth'(piece_last[0]));
        assert (word.piece[0].sum == (ValueWidth + 1)'(piece_first[0] + piece_last[0]));
        assert (piece_flat[0]);
        assert (!word.piece_valid[1] || word.piece[1].first == ValueWidth'(piece_first[1]));
        assert (!word.piece_valid[1] || word.piece[1].last == ValueWidth'(piece_last[1]));
        assert (!word.piece_valid[1] ||
                word.piece[1].sum == (ValueWidth + 1)'(piece_first[1] + piece_last[1]));
        assert (!word.piece_valid[1] || piece_flat[1]);
`endif
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      cover (watched_word && word.last_word && word.piece_valid == 2'b11 && !word.first_word);
      cover (watched_word && word.last_word && word.piece_valid == 2'b01 && !word.first_word);
      cover (flush_i && u_dut.credit_q != '0);
      cover (taken && word.last_word && word.elem.crossing && crossed_done_q == 2'd1);
    end
  end
`endif

endmodule
