module mcs_div_port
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
  output logic [ TimeWidth-1:0]                remainder_o,
  output logic                                 div_req_valid_o,
  output logic [ TimeWidth-1:0]                div_dividend_o,
  output logic [ TimeWidth-1:0]                div_divisor_o,
  input  logic                                 div_req_ready_i,
  input  logic                                 div_rsp_valid_i,
  input  logic [ TimeWidth-1:0]                div_quotient_i,
  input  logic [ TimeWidth-1:0]                div_remainder_i
);

  localparam int unsigned DoubledWidth = 2 ** (OwnerWidth + 1);

  // requests and grant
  logic [Requesters-1:0] request_q;
  logic [Requesters-1:0] grant_q;
  logic [OwnerWidth-1:0] grant_owner_q;
  logic [OwnerWidth-1:0] priority_q;
  logic [DoubledWidth-1:0] doubled;
  logic grant_open;
  logic grant_found;
  logic [OwnerWidth-1:0] grant_index;
  logic accept;

  // held request and the owner of the division in progress
  logic held_valid_q;
  logic [TimeWidth-1:0] held_dividend_q;
  logic [TimeWidth-1:0] held_divisor_q;
  logic [OwnerWidth-1:0] held_owner_q;
  logic [OwnerWidth-1:0] busy_owner_q;
  logic issue;

  // response
  logic [Requesters-1:0] rsp_valid_q;
  logic [TimeWidth-1:0] quotient_q;
  logic [TimeWidth-1:0] remainder_q;

  // round-robin over the registered requests, written out twice
  assign doubled = DoubledWidth'({request_q, request_q});

  always_comb begin
    grant_found = 1'b0;
    grant_index = '0;
    for (int unsigned offset = 0; offset < Requesters; offset++) begin
      logic [OwnerWidth:0] position;
      position = {1'b0, priority_q} + (OwnerWidth + 1)'(offset);
      if (!grant_found && doubled[position]) begin
        grant_found = 1'b1;
        grant_index = (position >= (OwnerWidth + 1)'(Requesters)) ?
            OwnerWidth'(position - (OwnerWidth + 1)'(Requesters)) : OwnerWidth'(position);
      end
    end
  end

  // a grant is given only when the held request will be free for its transfer, so the next
  // division waits here while the divider is busy
  assign grant_open = (grant_q == '0) && (!held_valid_q || div_req_ready_i);

  assign accept = (grant_q & req_valid_i) != '0;
  assign issue = div_req_valid_o && div_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      grant_q <= '0;
      grant_owner_q <= '0;
      priority_q <= '0;
      held_valid_q <= 1'b0;
      held_owner_q <= '0;
      busy_owner_q <= '0;
      rsp_valid_q <= '0;
    end else begin
      // a request bit clears in the cycle of its transfer, so it is not granted twice
      request_q <= req_valid_i & ~req_ready_o;

      grant_q   <= '0;
      if (grant_open && grant_found) begin
        grant_q[grant_index] <= 1'b1;
        grant_owner_q <= grant_index;
        priority_q <= (grant_index == OwnerWidth'(Requesters - 1)) ? '0 : grant_index + 1'b1;
      end

      if (accept) begin
        held_valid_q <= 1'b1;
        held_owner_q <= grant_owner_q;
      end else if (issue) begin
        held_valid_q <= 1'b0;
      end

      if (issue) begin
        busy_owner_q <= held_owner_q;
      end

      rsp_valid_q <= '0;
      if (div_rsp_valid_i) begin
        rsp_valid_q[busy_owner_q] <= 1'b1;
      end
    end
  end

  // operand mux, selected by the registered grant
  always_ff @(posedge clk_i) begin
    if (accept) begin
      held_dividend_q <= dividend_i[grant_owner_q];
      held_divisor_q  <= divisor_i[grant_owner_q];
    end
    if (div_rsp_valid_i) begin
      quotient_q  <= div_quotient_i;
      remainder_q <= div_remainder_i;
    end
  end

  assign req_ready_o = grant_q;
  assign div_req_valid_o = held_valid_q;
  assign div_dividend_o = held_dividend_q;
  assign div_divisor_o = held_divisor_q;
  assign rsp_valid_o = rsp_valid_q;
  assign quotient_o = quotient_q;
  assign remainder_o = remainder_q;

  grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_q));

  grant_matches_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant_q != '0) |-> grant_q[grant_owner_q]);

  transfer_into_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !held_valid_q || issue);

  held_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    div_req_valid_o && !div_req_ready_i |=> div_req_valid_o && $stable(
    div_dividend_o
  ) && $stable(
    div_divisor_o
  ));

  response_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rsp_valid_o));

endmodule
