module tb_div64
  import mcs_pkg::*;
#(
  parameter int unsigned Requesters = 4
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

  mcs_div64 #(
    .Requesters(Requesters)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .dividend_i (dividend_i),
    .divisor_i  (divisor_i),
    .req_ready_o(req_ready_o),
    .rsp_valid_o(rsp_valid_o),
    .quotient_o (quotient_o),
    .remainder_o(remainder_o)
  );

endmodule
