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

  logic [IndexWidth-1:0] last_q;
  logic [Requesters-1:0] upper;
  logic found;

  // first requester above the last winner, else the lowest one
  always_comb begin
    grant_o = '0;
    index_o = '0;
    found   = 1'b0;
    for (int unsigned i = 0; i < Requesters; i++) begin
      upper[i] = request_i[i] && (IndexWidth'(i) > last_q);
    end
    for (int unsigned i = 0; i < Requesters; i++) begin
      if (upper[i] && !found) begin
        grant_o[i] = 1'b1;
        index_o = IndexWidth'(i);
        found = 1'b1;
      end
    end
    for (int unsigned i = 0; i < Requesters; i++) begin
      if (request_i[i] && !found) begin
        grant_o[i] = 1'b1;
        index_o = IndexWidth'(i);
        found = 1'b1;
      end
    end
  end

  assign valid_o = |request_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= IndexWidth'(Requesters - 1);
    end else if (advance_i && valid_o) begin
      last_q <= index_o;
    end
  end

  grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0);

  grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> grant_o != '0);

endmodule
