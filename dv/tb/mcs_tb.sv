`ifndef MCS_TB_LANES
`define MCS_TB_LANES 1
`endif

module mcs_tb
  import mcs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // axi4-lite slave
  input  logic [  LiteAddrWidth-1:0] lite_aw_addr_i,
  input  logic                       lite_aw_valid_i,
  output logic                       lite_aw_ready_o,
  input  logic [  LiteDataWidth-1:0] lite_w_data_i,
  input  logic [LiteDataWidth/8-1:0] lite_w_strb_i,
  input  logic                       lite_w_valid_i,
  output logic                       lite_w_ready_o,
  output logic [                1:0] lite_b_resp_o,
  output logic                       lite_b_valid_o,
  input  logic                       lite_b_ready_i,
  input  logic [  LiteAddrWidth-1:0] lite_ar_addr_i,
  input  logic                       lite_ar_valid_i,
  output logic                       lite_ar_ready_o,
  output logic [  LiteDataWidth-1:0] lite_r_data_o,
  output logic [                1:0] lite_r_resp_o,
  output logic                       lite_r_valid_o,
  input  logic                       lite_r_ready_i,

  // axi4 master, write
  output logic [AxiIdWidth-1:0] axi_aw_id_o,
  output logic [ AddrWidth-1:0] axi_aw_addr_o,
  output logic [           7:0] axi_aw_len_o,
  output logic [           2:0] axi_aw_size_o,
  output logic [           1:0] axi_aw_burst_o,
  output logic [           3:0] axi_aw_cache_o,
  output logic [           2:0] axi_aw_prot_o,
  output logic                  axi_aw_valid_o,
  input  logic                  axi_aw_ready_i,
  output logic [ DataWidth-1:0] axi_w_data_o,
  output logic [ BeatBytes-1:0] axi_w_strb_o,
  output logic                  axi_w_last_o,
  output logic                  axi_w_valid_o,
  input  logic                  axi_w_ready_i,
  input  logic [AxiIdWidth-1:0] axi_b_id_i,
  input  logic [           1:0] axi_b_resp_i,
  input  logic                  axi_b_valid_i,
  output logic                  axi_b_ready_o,

  // axi4 master, read
  output logic [AxiIdWidth-1:0] axi_ar_id_o,
  output logic [ AddrWidth-1:0] axi_ar_addr_o,
  output logic [           7:0] axi_ar_len_o,
  output logic [           2:0] axi_ar_size_o,
  output logic [           1:0] axi_ar_burst_o,
  output logic [           3:0] axi_ar_cache_o,
  output logic [           2:0] axi_ar_prot_o,
  output logic                  axi_ar_valid_o,
  input  logic                  axi_ar_ready_i,
  input  logic [AxiIdWidth-1:0] axi_r_id_i,
  input  logic [ DataWidth-1:0] axi_r_data_i,
  input  logic [           1:0] axi_r_resp_i,
  input  logic                  axi_r_last_i,
  input  logic                  axi_r_valid_i,
  output logic                  axi_r_ready_o,

  output logic irq_o,

  // observation of lane occupancy for the measurements, zero on a netlist
  output logic [MaxLanes-1:0] probe_lane_busy_o,
  output logic [MaxLanes-1:0] probe_lane_full_o,
  output logic                probe_credit_wait_o
);

  function automatic mcs_cfg_t tb_cfg();
    mcs_cfg_t cfg;
    cfg = DefaultCfg;
    cfg.lanes = `MCS_TB_LANES;
`ifdef MCS_TB_QUEUE_DEPTH
    cfg.result_queue_depth = `MCS_TB_QUEUE_DEPTH;
`endif
`ifdef MCS_TB_LANE_BLOCKS
    cfg.lane_blocks = `MCS_TB_LANE_BLOCKS;
`endif
    return cfg;
  endfunction

  localparam mcs_cfg_t TbCfg = tb_cfg();

  axil_req_t lite_req;
  axil_rsp_t lite_rsp;
  axi_req_t  axi_req;
  axi_rsp_t  axi_rsp;

  // lite request
  always_comb begin
    lite_req = '0;
    lite_req.aw_addr = lite_aw_addr_i;
    lite_req.aw_valid = lite_aw_valid_i;
    lite_req.w_data = lite_w_data_i;
    lite_req.w_strb = lite_w_strb_i;
    lite_req.w_valid = lite_w_valid_i;
    lite_req.b_ready = lite_b_ready_i;
    lite_req.ar_addr = lite_ar_addr_i;
    lite_req.ar_valid = lite_ar_valid_i;
    lite_req.r_ready = lite_r_ready_i;
  end

  assign lite_aw_ready_o = lite_rsp.aw_ready;
  assign lite_w_ready_o = lite_rsp.w_ready;
  assign lite_b_resp_o = lite_rsp.b_resp;
  assign lite_b_valid_o = lite_rsp.b_valid;
  assign lite_ar_ready_o = lite_rsp.ar_ready;
  assign lite_r_data_o = lite_rsp.r_data;
  assign lite_r_resp_o = lite_rsp.r_resp;
  assign lite_r_valid_o = lite_rsp.r_valid;

  // axi4 request
  assign axi_aw_id_o = axi_req.aw.id;
  assign axi_aw_addr_o = axi_req.aw.addr;
  assign axi_aw_len_o = axi_req.aw.len;
  assign axi_aw_size_o = axi_req.aw.size;
  assign axi_aw_burst_o = axi_req.aw.burst;
  assign axi_aw_cache_o = axi_req.aw.cache;
  assign axi_aw_prot_o = axi_req.aw.prot;
  assign axi_aw_valid_o = axi_req.aw_valid;
  assign axi_w_data_o = axi_req.w.data;
  assign axi_w_strb_o = axi_req.w.strb;
  assign axi_w_last_o = axi_req.w.last;
  assign axi_w_valid_o = axi_req.w_valid;
  assign axi_b_ready_o = axi_req.b_ready;
  assign axi_ar_id_o = axi_req.ar.id;
  assign axi_ar_addr_o = axi_req.ar.addr;
  assign axi_ar_len_o = axi_req.ar.len;
  assign axi_ar_size_o = axi_req.ar.size;
  assign axi_ar_burst_o = axi_req.ar.burst;
  assign axi_ar_cache_o = axi_req.ar.cache;
  assign axi_ar_prot_o = axi_req.ar.prot;
  assign axi_ar_valid_o = axi_req.ar_valid;
  assign axi_r_ready_o = axi_req.r_ready;

  // axi4 response
  always_comb begin
    axi_rsp = '0;
    axi_rsp.aw_ready = axi_aw_ready_i;
    axi_rsp.w_ready = axi_w_ready_i;
    axi_rsp.b.id = axi_b_id_i;
    axi_rsp.b.resp = axi_b_resp_i;
    axi_rsp.b_valid = axi_b_valid_i;
    axi_rsp.ar_ready = axi_ar_ready_i;
    axi_rsp.r.id = axi_r_id_i;
    axi_rsp.r.data = axi_r_data_i;
    axi_rsp.r.resp = axi_r_resp_i;
    axi_rsp.r.last = axi_r_last_i;
    axi_rsp.r_valid = axi_r_valid_i;
  end

`ifdef MCS_TB_NETLIST
  // a synthesized netlist has its configuration built in and no parameters
  mcs_top u_top (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .s_axil_req_i(lite_req),
    .s_axil_rsp_o(lite_rsp),
    .m_axi_req_o(axi_req),
    .m_axi_rsp_i(axi_rsp),
    .irq_o(irq_o)
  );

  assign probe_lane_busy_o = '0;
  assign probe_lane_full_o = '0;
  assign probe_credit_wait_o = 1'b0;
`else
  // a lane is full when it holds every block its credits allow, and the dispatcher waits for a
  // credit when it holds a candidate that no lane can take
  always_comb begin
    probe_lane_busy_o = '0;
    probe_lane_full_o = '0;
    for (int unsigned lane = 0; lane < TbCfg.lanes; lane++) begin
      probe_lane_busy_o[lane] = u_top.lane_busy[lane];
      probe_lane_full_o[lane] = u_top.u_dispatch.credit_q[lane] == '0;
    end
    probe_credit_wait_o = u_top.u_dispatch.hold_valid_q && !(|u_top.u_dispatch.eligible);
  end

  mcs_top #(
    .Cfg(TbCfg),
    .axil_req_t(axil_req_t),
    .axil_rsp_t(axil_rsp_t),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_top (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .s_axil_req_i(lite_req),
    .s_axil_rsp_o(lite_rsp),
    .m_axi_req_o(axi_req),
    .m_axi_rsp_i(axi_rsp),
    .irq_o(irq_o)
  );
`endif

endmodule
