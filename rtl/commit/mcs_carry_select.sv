module mcs_carry_select #(
  parameter int unsigned Width   = 64,
  parameter int unsigned Segment = 24
) (
  input  logic [Width-1:0] a_i,
  input  logic [Width-1:0] b_i,
  output logic [Width-1:0] sum_o
);

  localparam int unsigned Segments = (Width + Segment - 1) / Segment;

  // the sum wraps like the plain operator, so the carry out of the top segment is not used
  // verilator lint_off UNUSEDSIGNAL
  logic [Segments:0] carry;
  // verilator lint_on UNUSEDSIGNAL

  assign carry[0] = 1'b0;

  // each segment adds with both carries in parallel, the carries then ripple through muxes only
  for (genvar segment = 0; segment < Segments; segment++) begin : g_segment
    localparam int unsigned Low = segment * Segment;
    localparam int unsigned Bits = (Width - Low < Segment) ? (Width - Low) : Segment;

    logic [Bits:0] carry_clear;
    logic [Bits:0] carry_set;

    assign carry_clear = {1'b0, a_i[Low+:Bits]} + {1'b0, b_i[Low+:Bits]};
    assign carry_set = {1'b0, a_i[Low+:Bits]} + {1'b0, b_i[Low+:Bits]} + (Bits + 1)'(1);
    assign sum_o[Low+:Bits] = carry[segment] ? carry_set[Bits-1:0] : carry_clear[Bits-1:0];
    assign carry[segment+1] = carry[segment] ? carry_set[Bits] : carry_clear[Bits];
  end

endmodule
