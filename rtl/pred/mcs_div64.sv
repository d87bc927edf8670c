module mcs_div64
  import mcs_pkg::*;
#(
  parameter  int unsigned Requesters = 8,
  localparam int unsigned OwnerWidth = (Requesters > 1) ? $clog2(Requesters) : 1
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic [Requesters-1:0]                req_valid_i,
  input  logic [Requesters-1:0][TimeWidth-1:0] dividend_i,
  input  logic [Requesters-1:0][TimeWidth-1:0] divisor_i,
  output logic [Requesters-1:0]                req_ready_o,
  output logic [Requesters-1:0]                rsp_valid_o,
  output logic [ TimeWidth-1:0]                quotient_o,
  output logic [ TimeWidth-1:0]                remainder_o
);

  localparam int unsigned Steps = TimeWidth;
  localparam int unsigned ShortSteps = SampleCountWidth + 1;
  localparam int unsigned SkipSteps = Steps - ShortSteps;
  localparam int unsigned SmallSteps = 8;
  localparam int unsigned SmallSkipSteps = Steps - SmallSteps;
  localparam int unsigned StepWidth = $clog2(Steps);
  localparam int unsigned PartialWidth = TimeWidth + 1;
  localparam int unsigned StepSegment = 16;
  localparam int unsigned TestWidth = TimeWidth + 2;
  localparam int unsigned DoubledWidth = 2 ** (OwnerWidth + 1);

  typedef enum logic {
    DivIdle,
    DivBusy
  } div_state_e;

  div_state_e state_q;
  logic [StepWidth-1:0] step_q;
  logic [OwnerWidth-1:0] owner_q;
  logic [OwnerWidth-1:0] priority_q;
  logic [Requesters-1:0] rsp_valid_q;

  logic [PartialWidth:0] divisor_negated_q;
  logic [PartialWidth:0] start_negated;
  logic [TimeWidth-1:0] remainder_q;
  logic [TimeWidth-1:0] quotient_q;

  logic [DoubledWidth-1:0] doubled_valid;
  logic grant_found;
  logic [OwnerWidth-1:0] grant_index;
  logic [Requesters-1:0] grant;
  logic start;
  logic [TimeWidth-1:0] start_dividend;
  logic [TimeWidth-1:0] start_divisor;
  logic start_short;
  logic start_small;
  // verilator lint_off UNUSEDSIGNAL
  logic [TestWidth-1:0] short_difference;
  logic [TestWidth-1:0] small_difference;
  // verilator lint_on UNUSEDSIGNAL

  logic [PartialWidth-1:0] partial;
  logic [PartialWidth:0] difference;
  logic digit;
  logic [TimeWidth-1:0] next_remainder;

  // round-robin grant starting at priority_q, over the requests written out twice
  assign doubled_valid = DoubledWidth'({req_valid_i, req_valid_i});

  always_comb begin
    grant_found = 1'b0;
    grant_index = '0;
    for (int unsigned offset = 0; offset < Requesters; offset++) begin
      logic [OwnerWidth:0] position;
      position = {1'b0, priority_q} + (OwnerWidth + 1)'(offset);
      if (!grant_found && doubled_valid[position]) begin
        grant_found = 1'b1;
        grant_index = (position >= (OwnerWidth + 1)'(Requesters)) ?
            OwnerWidth'(position - (OwnerWidth + 1)'(Requesters)) : OwnerWidth'(position);
      end
    end
  end

  assign start = (state_q == DivIdle) && grant_found;
  // with one requester the one-bit index could pass the end of the operand array, so it is not used
  if (Requesters == 1) begin : g_single
    assign start_dividend = dividend_i[0];
    assign start_divisor  = divisor_i[0];
  end else begin : g_shared
    assign start_dividend = dividend_i[grant_index];
    assign start_divisor  = divisor_i[grant_index];
  end

  // a quotient below 2^17 or 2^8 skips the steps of its zero upper digits. Each start test is
  // the sign of (dividend >> n) - divisor on carry-select segments, because synthesis built the
  // plain 64-bit compare as a ripple ahead of the start muxes.
  mcs_carry_select #(
    .Width  (TestWidth),
    .Segment(StepSegment)
  ) u_short (
    .a_i  ({1'b0, start_dividend >> ShortSteps, 1'b1}),
    .b_i  ({1'b1, ~start_divisor, 1'b1}),
    .sum_o(short_difference)
  );

  mcs_carry_select #(
    .Width  (TestWidth),
    .Segment(StepSegment)
  ) u_small (
    .a_i  ({1'b0, start_dividend >> SmallSteps, 1'b1}),
    .b_i  ({1'b1, ~start_divisor, 1'b1}),
    .sum_o(small_difference)
  );

  assign start_short = short_difference[TestWidth-1];
  assign start_small = small_difference[TestWidth-1];

  always_comb begin
    grant = '0;
    grant[grant_index] = start;
  end

  assign req_ready_o = grant;

  // one quotient bit per cycle, restoring shift and subtract
  assign partial = {remainder_q, quotient_q[TimeWidth-1]};
  // the step adds the negated divisor through carry-select adders, because a 66-bit ripple
  // subtract takes the whole cycle
  mcs_carry_select #(
    .Width  (PartialWidth + 1),
    .Segment(StepSegment)
  ) u_negate (
    .a_i  (~{2'b00, start_divisor}),
    .b_i  ((PartialWidth + 1)'(1)),
    .sum_o(start_negated)
  );

  mcs_carry_select #(
    .Width  (PartialWidth + 1),
    .Segment(StepSegment)
  ) u_step (
    .a_i  ({1'b0, partial}),
    .b_i  (divisor_negated_q),
    .sum_o(difference)
  );
  assign digit = !difference[PartialWidth];
  assign next_remainder = digit ? difference[TimeWidth-1:0] : partial[TimeWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DivIdle;
      step_q <= '0;
      owner_q <= '0;
      priority_q <= '0;
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= '0;
      if (start) begin
        state_q <= DivBusy;
        if (start_small) begin
          step_q <= StepWidth'(SmallSkipSteps);
        end else if (start_short) begin
          step_q <= StepWidth'(SkipSteps);
        end else begin
          step_q <= '0;
        end
        owner_q <= grant_index;
        priority_q <= (grant_index == OwnerWidth'(Requesters - 1)) ? '0 : grant_index + 1'b1;
      end else if (state_q == DivBusy) begin
        step_q <= step_q + 1'b1;
        if (step_q == StepWidth'(Steps - 1)) begin
          state_q <= DivIdle;
          rsp_valid_q[owner_q] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      divisor_negated_q <= start_negated;
      if (start_small) begin
        remainder_q <= start_dividend >> SmallSteps;
        quotient_q  <= start_dividend << SmallSkipSteps;
      end else if (start_short) begin
        remainder_q <= start_dividend >> ShortSteps;
        quotient_q  <= start_dividend << SkipSteps;
      end else begin
        remainder_q <= '0;
        quotient_q  <= start_dividend;
      end
    end else if (state_q == DivBusy) begin
      remainder_q <= next_remainder;
      quotient_q  <= {quotient_q[TimeWidth-2:0], digit};
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign quotient_o  = quotient_q;
  assign remainder_o = remainder_q;

  grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_ready_o));

  grant_only_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_ready_o & ~req_valid_i) == '0);

  grant_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_ready_o != '0) |-> state_q == DivIdle);

  response_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rsp_valid_o));

  response_to_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_valid_o != '0) |-> rsp_valid_o[owner_q]);

  skip_tests_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> start_short == ((start_dividend >> ShortSteps) < start_divisor) &&
      start_small == ((start_dividend >> SmallSteps) < start_divisor));

  busy_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
    state_q == DivBusy
  ) |-> ##[SmallSteps:Steps] (state_q == DivIdle));

endmodule
