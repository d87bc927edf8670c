module mcs_rd_arb #(
  parameter  int unsigned Requesters = 4,
  localparam int unsigned IndexWidth = (Requesters > 1) ? $clog2(Requesters) : 1
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic [Requesters-1:0] request_i,
  input  logic                  advance_i,
  output logic                  valid_o,
  output logic [Requesters-1:0] grant_o,
  output logic [IndexWidth-1:0] index_o
);

  // requesters above the last winner, kept as a mask so that no index compare precedes the grant
  logic [Requesters-1:0] above_q;
  logic [Requesters-1:0] upper;
  logic [Requesters-1:0] above_next;

  // first requester above the last winner, else the lowest one
  assign upper   = request_i & above_q;
  assign grant_o = (upper != '0) ? (upper & (~upper + 1'b1)) : (request_i & (~request_i + 1'b1));
  assign valid_o = |request_i;

  always_comb begin
    index_o = '0;
    for (int unsigned i = 0; i < Requesters; i++) begin
      if (grant_o[i]) begin
        index_o = index_o | IndexWidth'(i);
      end
    end
  end

  assign above_next[0] = 1'b0;
  for (genvar i = 1; i < Requesters; i++) begin : g_above
    assign above_next[i] = |grant_o[i-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (advance_i && valid_o) begin
      above_q <= above_next;
    end
  end

  // checks
  grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0);

  grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> grant_o != '0);

  // round robin: nobody between the last winner and this one was asking
  grant_next_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && (upper != '0) |-> ((grant_o - 1'b1) & upper) == '0);

  index_matches_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> grant_o == (Requesters'(1) << index_o));

endmodule
