module mcs_float_key
  import mcs_pkg::*;
(
  input  logic [ValueWidth-1:0] bits_i,
  output logic [ValueWidth-1:0] key_o
);

  assign key_o = float_key(bits_i);

endmodule
