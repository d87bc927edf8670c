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
  logic  out_free;
  logic  main_load;

  // main entry drives the output, the spare catches the word taken in a stalled cycle
  logic  main_valid_q;
  data_t main_q;
  logic  spare_valid_q;
  data_t spare_q;

  assign in_ready_o = !spare_valid_q;
  assign take = in_valid_i && in_ready_o;
  assign out_free = !main_valid_q || out_ready_i;
  assign main_load = out_free && (spare_valid_q || take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (flush_i) begin
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (out_free) begin
      main_valid_q  <= spare_valid_q || take;
      spare_valid_q <= 1'b0;
    end else if (take) begin
      spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (main_load) begin
      main_q <= spare_valid_q ? spare_q : in_i;
    end
    if (take && !out_free) begin
      spare_q <= in_i;
    end
  end

  assign out_valid_o = main_valid_q;
  assign out_o = main_q;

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

  spare_behind_main :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> main_valid_q);
`endif

endmodule
