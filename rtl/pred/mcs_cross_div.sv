module mcs_cross_div #(
  parameter type tag_t = logic,
  parameter int unsigned DividendWidth = 33,
  parameter int unsigned DivisorWidth = 32,
  parameter int unsigned QuotientWidth = 16,
  localparam int unsigned Stages = QuotientWidth / 2
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     flush_i,
  input  logic                     req_valid_i,
  input  logic [DividendWidth-1:0] dividend_i,
  input  logic [ DivisorWidth-1:0] divisor_i,
  input  tag_t                     tag_i,
  output logic                     rsp_valid_o,
  output logic [QuotientWidth-1:0] quotient_o,
  output logic [ DivisorWidth-1:0] remainder_o,
  output logic [ DivisorWidth-1:0] divisor_o,
  output tag_t                     tag_o
);

  // head step widths
  localparam int unsigned HeadWidth = DividendWidth - QuotientWidth + 2;
  localparam int unsigned TrialWidth = DivisorWidth + 3;
  localparam int unsigned HeadTrialWidth = HeadWidth + 3;
  localparam int unsigned CheckWidth = DividendWidth + DivisorWidth + 1;

  // trials and 3 * divisor on carry-select segments, because the window splitter's 67-bit trial
  // subtract was built as one ripple and missed the clock
  localparam int unsigned SumSegment = 12;

  typedef struct packed {
    logic [DivisorWidth-1:0] remainder;
    logic [QuotientWidth-1:0] low;
    logic [QuotientWidth-1:0] quotient;
    logic [DivisorWidth-1:0] divisor;
    logic [DivisorWidth+1:0] divisor3;
    tag_t tag;
  } stage_t;

  logic [Stages-1:0] valid_q;
  stage_t stage_q[Stages];

  // first radix-4 step
  logic head_big;
  logic [HeadWidth-1:0] head_partial;
  logic [HeadTrialWidth-1:0] head_divisor;
  logic [HeadTrialWidth-1:0] head_save;
  logic [HeadTrialWidth-1:0] head_carry;
  logic [2:0][HeadTrialWidth-1:0] head_left;
  logic [2:0][HeadTrialWidth-1:0] head_right;
  // verilator lint_off UNUSEDSIGNAL
  logic [2:0][HeadTrialWidth:0] head_sum;
  // verilator lint_on UNUSEDSIGNAL
  logic [2:0][HeadTrialWidth-1:0] head_trial;
  logic [1:0] head_digit;
  logic [HeadWidth-1:0] head_remainder;
  logic [DivisorWidth+1:0] head_divisor3;
  stage_t head;

  // digit 0 for a divisor of HeadWidth bits or more, whose truncated trials would be wrong
  assign head_big = (divisor_i >> HeadWidth) != '0;
  assign head_partial = dividend_i[DividendWidth-1-:HeadWidth];
  assign head_divisor = HeadTrialWidth'(divisor_i[HeadWidth-1:0]);

  // The third trial takes one and two divisors in carry-save form, so that it is one adder deep
  // like the others. The two added ones of the negations go in as the carry's free low bit and
  // as a low bit below both operands.
  assign head_save = HeadTrialWidth'(head_partial) ^ ~head_divisor ^ ~(head_divisor << 1);
  assign head_carry = (((HeadTrialWidth'(head_partial) & ~head_divisor) |
      (HeadTrialWidth'(head_partial) & ~(head_divisor << 1)) | (~head_divisor & ~(head_divisor << 1))) << 1) |
      HeadTrialWidth'(1);

  // x - y is the upper part of {x, 1} + {~y, 1}, which needs no carry in
  assign head_left[0] = HeadTrialWidth'(head_partial);
  assign head_right[0] = ~head_divisor;
  assign head_left[1] = HeadTrialWidth'(head_partial);
  assign head_right[1] = ~(head_divisor << 1);
  assign head_left[2] = head_save;
  assign head_right[2] = head_carry;

  for (genvar m = 0; m < 3; m++) begin : g_head_trial
    mcs_carry_select #(
      .Width  (HeadTrialWidth + 1),
      .Segment(SumSegment)
    ) u_trial (
      .a_i  ({head_left[m], 1'b1}),
      .b_i  ({head_right[m], 1'b1}),
      .sum_o(head_sum[m])
    );

    assign head_trial[m] = head_sum[m][HeadTrialWidth:1];
  end

  always_comb begin
    if (head_big || head_trial[0][HeadTrialWidth-1]) begin
      head_digit = 2'd0;
      head_remainder = head_partial;
    end else if (head_trial[1][HeadTrialWidth-1]) begin
      head_digit = 2'd1;
      head_remainder = head_trial[0][HeadWidth-1:0];
    end else if (head_trial[2][HeadTrialWidth-1]) begin
      head_digit = 2'd2;
      head_remainder = head_trial[1][HeadWidth-1:0];
    end else begin
      head_digit = 2'd3;
      head_remainder = head_trial[2][HeadWidth-1:0];
    end
  end

  // three divisors for the later steps
  mcs_carry_select #(
    .Width  (DivisorWidth + 2),
    .Segment(SumSegment)
  ) u_divisor3 (
    .a_i  ((DivisorWidth + 2)'(divisor_i)),
    .b_i  ((DivisorWidth + 2)'(divisor_i) << 1),
    .sum_o(head_divisor3)
  );

  always_comb begin
    head = '0;
    head.remainder = DivisorWidth'(head_remainder);
    head.low = QuotientWidth'(dividend_i);
    head.quotient = QuotientWidth'(head_digit);
    head.divisor = divisor_i;
    head.divisor3 = head_divisor3;
    head.tag = tag_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], req_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      stage_q[0] <= head;
    end
  end

  // later radix-4 steps
  for (genvar s = 1; s < Stages; s++) begin : g_stage
    localparam int unsigned Bit = QuotientWidth - 2 * s - 2;

    logic [TrialWidth-1:0] partial;
    logic [2:0][TrialWidth-1:0] multiple;
    // verilator lint_off UNUSEDSIGNAL
    logic [2:0][TrialWidth:0] sum;
    // verilator lint_on UNUSEDSIGNAL
    logic [2:0][TrialWidth-1:0] trial;
    logic [1:0] digit;
    logic [DivisorWidth-1:0] remainder;
    stage_t next;

    assign partial = TrialWidth'({stage_q[s-1].remainder, stage_q[s-1].low[Bit+:2]});
    assign multiple[0] = TrialWidth'(stage_q[s-1].divisor);
    assign multiple[1] = TrialWidth'(stage_q[s-1].divisor) << 1;
    assign multiple[2] = TrialWidth'(stage_q[s-1].divisor3);

    for (genvar m = 0; m < 3; m++) begin : g_trial
      mcs_carry_select #(
        .Width  (TrialWidth + 1),
        .Segment(SumSegment)
      ) u_trial (
        .a_i  ({partial, 1'b1}),
        .b_i  ({~multiple[m], 1'b1}),
        .sum_o(sum[m])
      );

      assign trial[m] = sum[m][TrialWidth:1];
    end

    always_comb begin
      if (trial[0][TrialWidth-1]) begin
        digit = 2'd0;
        remainder = partial[DivisorWidth-1:0];
      end else if (trial[1][TrialWidth-1]) begin
        digit = 2'd1;
        remainder = trial[0][DivisorWidth-1:0];
      end else if (trial[2][TrialWidth-1]) begin
        digit = 2'd2;
        remainder = trial[1][DivisorWidth-1:0];
      end else begin
        digit = 2'd3;
        remainder = trial[2][DivisorWidth-1:0];
      end
    end

    always_comb begin
      next = stage_q[s-1];
      next.remainder = remainder;
      next.quotient = {stage_q[s-1].quotient[QuotientWidth-3:0], digit};
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[s-1]) begin
        stage_q[s] <= next;
      end
    end

    trials_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[s-1] |-> trial[0] == partial - multiple[0] && trial[1] == partial - multiple[1] &&
        trial[2] == partial - multiple[2]);
  end

  assign rsp_valid_o = valid_q[Stages-1];
  assign quotient_o = stage_q[Stages-1].quotient;
  assign remainder_o = stage_q[Stages-1].remainder;
  assign divisor_o = stage_q[Stages-1].divisor;
  assign tag_o = stage_q[Stages-1].tag;

  // checks
  quotient_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !flush_i |->
    CheckWidth'(dividend_i) < (CheckWidth'(divisor_i) << QuotientWidth));

  head_sums_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i |-> head_trial[0] == HeadTrialWidth'(head_partial) - head_divisor &&
      head_trial[1] == HeadTrialWidth'(head_partial) - (head_divisor << 1) &&
      head_trial[2] == HeadTrialWidth'(head_partial) - head_divisor - (head_divisor << 1) &&
      head_divisor3 == (DivisorWidth + 2)'(divisor_i) + ((DivisorWidth + 2)'(divisor_i) << 1));

  remainder_below_divisor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> remainder_o < divisor_o);

  division_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o |-> CheckWidth'(quotient_o) * CheckWidth'(divisor_o) + CheckWidth'(remainder_o) ==
    CheckWidth'($past(
    dividend_i, Stages
  )));

  response_after_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> $past(
    req_valid_i && !flush_i, Stages
  ));

  request_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !flush_i ##1 !flush_i [* Stages - 1] |=> rsp_valid_o);

  flush_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> valid_q == '0);

`ifndef SYNTHESIS
  initial
    assert (QuotientWidth % 2 == 0 && Stages >= 2 && HeadWidth <= DivisorWidth + 1)
    else $fatal(1, "crossing divider needs an even quotient width of at least four bits");
`endif

endmodule
