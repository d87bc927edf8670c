module tb_crc32c
  import mcs_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 in_valid_i,
  input  logic [          1:0] in_context_i,
  input  logic                 in_first_i,
  input  logic                 in_last_i,
  input  logic [ CrcWidth-1:0] in_seed_i,
  input  logic [DataWidth-1:0] in_data_i,
  input  logic [          5:0] in_bytes_i,
  input  logic [         15:0] in_tag_i,
  output logic                 out_valid_o,
  output logic [ CrcWidth-1:0] out_state_o,
  output logic [         15:0] out_tag_o
);

  mcs_crc32c #(
    .Contexts(4),
    .tag_t   (logic [15:0])
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (in_valid_i),
    .in_context_i(in_context_i),
    .in_first_i  (in_first_i),
    .in_last_i   (in_last_i),
    .in_seed_i   (in_seed_i),
    .in_data_i   (in_data_i),
    .in_bytes_i  (in_bytes_i),
    .in_tag_i    (in_tag_i),
    .out_valid_o (out_valid_o),
    .out_state_o (out_state_o),
    .out_tag_o   (out_tag_o)
  );

endmodule
