`timescale 1ns / 1ps

module mcs_gate_top_tb;
  import mcs_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_top";

  `include "mcs_gate_reset.svh"

  axil_req_t lite_req;
  axil_rsp_t lite_rsp;
  axi_req_t  axi_req;
  axi_rsp_t  axi_rsp;
  logic      irq;

  assign lite_req = '0;
  assign axi_rsp  = '0;

  // the netlist has the configuration built in and no parameters
  mcs_top u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .s_axil_req_i(lite_req),
    .s_axil_rsp_o(lite_rsp),
    .m_axi_req_o (axi_req),
    .m_axi_rsp_i (axi_rsp),
    .irq_o       (irq)
  );

  // every valid, ready, response and interrupt output
  task automatic check_outputs();
    check_known("s_axil_rsp_o.aw_ready", $isunknown(lite_rsp.aw_ready), in_reset);
    check_known("s_axil_rsp_o.w_ready", $isunknown(lite_rsp.w_ready), in_reset);
    check_known("s_axil_rsp_o.b_resp", $isunknown(lite_rsp.b_resp), in_reset);
    check_known("s_axil_rsp_o.b_valid", $isunknown(lite_rsp.b_valid), in_reset);
    check_known("s_axil_rsp_o.ar_ready", $isunknown(lite_rsp.ar_ready), in_reset);
    check_known("s_axil_rsp_o.r_resp", $isunknown(lite_rsp.r_resp), in_reset);
    check_known("s_axil_rsp_o.r_valid", $isunknown(lite_rsp.r_valid), in_reset);
    check_known("m_axi_req_o.aw_valid", $isunknown(axi_req.aw_valid), in_reset);
    check_known("m_axi_req_o.w_valid", $isunknown(axi_req.w_valid), in_reset);
    check_known("m_axi_req_o.b_ready", $isunknown(axi_req.b_ready), in_reset);
    check_known("m_axi_req_o.ar_valid", $isunknown(axi_req.ar_valid), in_reset);
    check_known("m_axi_req_o.r_ready", $isunknown(axi_req.r_ready), in_reset);
    check_known("irq_o", $isunknown(irq), in_reset);
    note_payload();
  endtask

  // the payload that a valid qualifies may stay unknown; it is counted, not failed
  int unsigned payload_samples = 0;
  int unsigned payload_unknown = 0;

  function automatic void note_payload();
    payload_samples++;
    if ($isunknown({lite_rsp.r_data, axi_req.aw, axi_req.w, axi_req.ar})) begin
      payload_unknown++;
    end
  endfunction

  final begin
    $display("payload unknown in %0d of %0d samples", payload_unknown, payload_samples);
  end

endmodule
