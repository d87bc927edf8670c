module tb_cross_div
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
#(
  parameter int unsigned WindowTimeBits = TimeWidth,
  parameter int unsigned WindowQuotientBits = SampleCountWidth + SampleCountWidth % 2,
  parameter int unsigned WindowTagBits = $bits(window_cut_tag_t),
  parameter int unsigned RampValueBits = ValueWidth,
  parameter int unsigned RampQuotientBits = SampleCountWidth,
  // the ramp splitter's cut_tag_t, field by field
  parameter int unsigned RampTagBits = $clog2(
    MaxValueEdges
  ) + 2 + 2 * TimeWidth + RampQuotientBits + 2 * RampValueBits
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  output logic [                  31:0] window_shape_o,
  input  logic                          window_flush_i,
  input  logic                          window_req_valid_i,
  input  logic [    WindowTimeBits-1:0] window_dividend_i,
  input  logic [    WindowTimeBits-1:0] window_divisor_i,
  input  logic [     WindowTagBits-1:0] window_tag_i,
  output logic                          window_rsp_valid_o,
  output logic [WindowQuotientBits-1:0] window_quotient_o,
  output logic [    WindowTimeBits-1:0] window_remainder_o,
  output logic [    WindowTimeBits-1:0] window_divisor_o,
  output logic [     WindowTagBits-1:0] window_tag_o,
  output logic [                  31:0] ramp_shape_o,
  input  logic                          ramp_flush_i,
  input  logic                          ramp_req_valid_i,
  input  logic [       RampValueBits:0] ramp_dividend_i,
  input  logic [     RampValueBits-1:0] ramp_divisor_i,
  input  logic [       RampTagBits-1:0] ramp_tag_i,
  output logic                          ramp_rsp_valid_o,
  output logic [  RampQuotientBits-1:0] ramp_quotient_o,
  output logic [     RampValueBits-1:0] ramp_remainder_o,
  output logic [     RampValueBits-1:0] ramp_divisor_o,
  output logic [       RampTagBits-1:0] ramp_tag_o
);

  typedef logic [RampTagBits-1:0] ramp_tag_t;

  window_cut_tag_t window_tag_in;
  window_cut_tag_t window_tag_out;

  // widths as built, so the C++ side takes the tag widths from here and checks the rest
  assign window_shape_o = {
    8'(WindowTimeBits), 8'(WindowTimeBits), 8'(WindowQuotientBits), 8'(WindowTagBits)
  };
  assign ramp_shape_o = {
    8'(RampValueBits + 1), 8'(RampValueBits), 8'(RampQuotientBits), 8'(RampTagBits)
  };

  // window splitter divider
  assign window_tag_in = window_tag_i;
  assign window_tag_o = window_tag_out;

  mcs_cross_div #(
    .tag_t        (window_cut_tag_t),
    .DividendWidth(WindowTimeBits),
    .DivisorWidth (WindowTimeBits),
    .QuotientWidth(WindowQuotientBits)
  ) u_window_div (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (window_flush_i),
    .req_valid_i(window_req_valid_i),
    .dividend_i (window_dividend_i),
    .divisor_i  (window_divisor_i),
    .tag_i      (window_tag_in),
    .rsp_valid_o(window_rsp_valid_o),
    .quotient_o (window_quotient_o),
    .remainder_o(window_remainder_o),
    .divisor_o  (window_divisor_o),
    .tag_o      (window_tag_out)
  );

  // ramp splitter divider
  mcs_cross_div #(
    .tag_t        (ramp_tag_t),
    .DividendWidth(RampValueBits + 1),
    .DivisorWidth (RampValueBits),
    .QuotientWidth(RampQuotientBits)
  ) u_ramp_div (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (ramp_flush_i),
    .req_valid_i(ramp_req_valid_i),
    .dividend_i (ramp_dividend_i),
    .divisor_i  (ramp_divisor_i),
    .tag_i      (ramp_tag_i),
    .rsp_valid_o(ramp_rsp_valid_o),
    .quotient_o (ramp_quotient_o),
    .remainder_o(ramp_remainder_o),
    .divisor_o  (ramp_divisor_o),
    .tag_o      (ramp_tag_o)
  );

endmodule
