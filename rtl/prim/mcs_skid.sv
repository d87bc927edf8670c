module mcs_skid #(
  parameter type data_t = logic [7:0]
) (
  input  logic  clk_i,
  input  logic  rst_ni,
  input  logic  flush_i,
  input  logic  in_valid_i,
  input  data_t in_i,
  output logic  in_ready_o,
  output logic  out_valid_o,
  output data_t out_o,
  input  logic  out_ready_i
);

  logic  take;
  logic  catch;

  // the spare holds the word taken in a cycle where the output stalled
  logic  spare_valid_q;
  data_t spare_q;

  // A word passes straight through while the spare is empty, so the buffer adds no latency. Only
  // the ready is cut, and the sender's valid and data come from its own output register.
  assign in_ready_o = !spare_valid_q;
  assign take = in_valid_i && in_ready_o;
  assign catch = take && !out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spare_valid_q <= 1'b0;
    end else if (flush_i) begin
      spare_valid_q <= 1'b0;
    end else if (catch) begin
      spare_valid_q <= 1'b1;
    end else if (out_ready_i) begin
      spare_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (catch) begin
      spare_q <= in_i;
    end
  end

  assign out_valid_o = spare_valid_q || in_valid_i;
  assign out_o = spare_valid_q ? spare_q : in_i;

  // handshake checks, kept from synthesis front ends that take no implication
`ifndef SYNTHESIS
  in_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
    in_i
  ));

  out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
    out_o
  ));

  spare_only_on_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) $rose(
    spare_valid_q
  ) |-> $past(
    in_valid_i && !out_ready_i
  ));
`endif

endmodule
