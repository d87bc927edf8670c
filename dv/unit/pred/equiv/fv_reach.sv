module fv_reach
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input job_t                  job_i,
  input logic                  job_start_i,
  input logic                  abort_i,
  input logic                  elem_valid_i,
  input elem_t                 elem_i,
  input logic                  div_req_ready_i,
  input logic                  div_rsp_valid_i,
  input logic  [TimeWidth-1:0] div_quotient_i,
  input logic  [TimeWidth-1:0] div_remainder_i,
  input logic                  out_ready_i
);

  logic elem_ready;
  logic div_req_valid;
  logic [TimeWidth-1:0] div_dividend;
  logic [TimeWidth-1:0] div_divisor;
  logic out_valid;
  pred_out_t out;

  // reset in the first cycle, and whenever the input asks for it
  logic boot_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    boot_q <= 1'b1;
  end

  assign rst_n = boot_q && rst_ni;

  mcs_pred_lane u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .job_i          (job_i),
    .job_start_i    (job_start_i),
    .abort_i        (abort_i),
    .elem_valid_i   (elem_valid_i),
    .elem_i         (elem_i),
    .elem_ready_o   (elem_ready),
    .div_req_valid_o(div_req_valid),
    .div_dividend_o (div_dividend),
    .div_divisor_o  (div_divisor),
    .div_req_ready_i(div_req_ready_i),
    .div_rsp_valid_i(div_rsp_valid_i),
    .div_quotient_i (div_quotient_i),
    .div_remainder_i(div_remainder_i),
    .out_valid_o    (out_valid),
    .out_o          (out),
    .out_ready_i    (out_ready_i)
  );

endmodule
