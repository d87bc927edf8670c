module tb_div_port
  import mcs_pkg::*;
#(
  parameter int unsigned Requesters = 8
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

  logic divider_req_valid;
  logic [TimeWidth-1:0] divider_dividend;
  logic [TimeWidth-1:0] divider_divisor;
  logic divider_req_ready;
  logic divider_rsp_valid;
  logic [TimeWidth-1:0] divider_quotient;
  logic [TimeWidth-1:0] divider_remainder;

  mcs_div_port #(
    .Requesters(Requesters)
  ) u_port (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_valid_i    (req_valid_i),
    .dividend_i     (dividend_i),
    .divisor_i      (divisor_i),
    .req_ready_o    (req_ready_o),
    .rsp_valid_o    (rsp_valid_o),
    .quotient_o     (quotient_o),
    .remainder_o    (remainder_o),
    .div_req_valid_o(divider_req_valid),
    .div_dividend_o (divider_dividend),
    .div_divisor_o  (divider_divisor),
    .div_req_ready_i(divider_req_ready),
    .div_rsp_valid_i(divider_rsp_valid),
    .div_quotient_i (divider_quotient),
    .div_remainder_i(divider_remainder)
  );

  mcs_div64 #(
    .Requesters(1)
  ) u_divider (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(divider_req_valid),
    .dividend_i (divider_dividend),
    .divisor_i  (divider_divisor),
    .req_ready_o(divider_req_ready),
    .rsp_valid_o(divider_rsp_valid),
    .quotient_o (divider_quotient),
    .remainder_o(divider_remainder)
  );

endmodule
