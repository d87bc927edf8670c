`timescale 1ns / 1ps

module mcs_gate_rst_sync_tb;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_rst_sync";

  `include "mcs_gate_reset.svh"

  logic sync_rst_n;

  mcs_rst_sync u_dut (
    .clk_i (clk),
    .rst_ni(rst_n),
    .rst_no(sync_rst_n)
  );

  task automatic check_outputs();
    check_known("rst_no", $isunknown(sync_rst_n), in_reset);
  endtask

endmodule
