module tb_wr_dma
  import mcs_pkg::*;
#(
  localparam int unsigned Clients = WriteClients - 1
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic [        AddrWidth-1:0]                result_base_i,
  input  logic [BigRingIndexWidth-1:0]                result_size_i,
  input  logic [  BigRingPtrWidth-1:0]                result_head_i,
  input  logic [        AddrWidth-1:0]                qlog_base_i,
  input  logic [BigRingIndexWidth-1:0]                qlog_size_i,
  input  logic [        AddrWidth-1:0]                cq_base_i,
  input  logic [        AddrWidth-1:0]                status_addr_i,
  input  logic [  BlockCountWidth-1:0]                block_count_i,
  input  logic [        AddrWidth-1:0]                aggregate_addr_i,
  input  logic [ BucketCountWidth-1:0]                bucket_count_i,
  input  logic [        AddrWidth-1:0]                join_base_i,
  input  logic [        AddrWidth-1:0]                join_size_i,
  input  logic                                        join_phase_b_i,
  input  logic                                        job_start_i,
  input  logic                                        abort_i,
  output logic [       AxiIdWidth-1:0]                aw_id_o,
  output logic [        AddrWidth-1:0]                aw_addr_o,
  output logic [                  7:0]                aw_len_o,
  output logic [                  2:0]                aw_size_o,
  output logic [                  1:0]                aw_burst_o,
  output logic [                  6:0]                aw_cache_prot_o,
  output logic                                        aw_valid_o,
  input  logic                                        aw_ready_i,
  output logic [        DataWidth-1:0]                w_data_o,
  output logic [        BeatBytes-1:0]                w_strb_o,
  output logic                                        w_last_o,
  output logic                                        w_valid_o,
  input  logic                                        w_ready_i,
  input  logic [       AxiIdWidth-1:0]                b_id_i,
  input  logic [                  1:0]                b_resp_i,
  input  logic                                        b_valid_i,
  output logic                                        b_ready_o,
  input  logic                                        res_valid_i,
  input  logic [        DataWidth-1:0]                res_data_i,
  output logic                                        res_ready_o,
  input  logic                                        res_commit_i,
  input  logic                                        res_rewind_i,
  input  logic [          Clients-1:0]                wr_valid_i,
  input  logic [          Clients-1:0][AddrWidth-1:0] wr_addr_i,
  input  logic [          Clients-1:0][DataWidth-1:0] wr_data_i,
  input  logic [          Clients-1:0][BeatBytes-1:0] wr_strb_i,
  output logic [          Clients-1:0]                wr_ready_o,
  output logic [     WriteClients-1:0]                ack_valid_o,
  output logic [     WriteClients-1:0]                ack_error_o,
  output logic [  BigRingPtrWidth-1:0]                result_tail_o,
  output logic [                 31:0]                records_written_o,
  output logic [                 31:0]                records_dropped_o,
  output logic                                        write_error_o,
  output logic                                        idle_o
);

  reg_cfg_t cfg;
  job_t job;
  axi_ax_t aw;
  axi_w_t w;
  axi_b_t b;
  logic [WriteClients-1:1] wr_valid;
  wr_cmd_t [WriteClients-1:1] wr_cmd;
  logic [WriteClients-1:1] wr_ready;

  always_comb begin
    cfg = '0;
    cfg.result_base = result_base_i;
    cfg.result_size = result_size_i;
    cfg.result_head = result_head_i;
    cfg.qlog_base = qlog_base_i;
    cfg.qlog_size = qlog_size_i;
    cfg.cq_base = cq_base_i;
    job = '0;
    job.status_addr = status_addr_i;
    job.block_count = block_count_i;
    job.aggregate_addr = aggregate_addr_i;
    job.bucket_count = bucket_count_i;
    job.join_job = join_phase_b_i;
    job.join_phase_b = join_phase_b_i;
    job.join_base = join_base_i;
    job.join_size = join_size_i;
  end

  assign b = '{id: b_id_i, resp: b_resp_i};

  for (genvar c = 1; c < WriteClients; c++) begin : g_client
    assign wr_valid[c] = wr_valid_i[c-1];
    assign wr_cmd[c] = '{addr: wr_addr_i[c-1], data: wr_data_i[c-1], strb: wr_strb_i[c-1]};
    assign wr_ready_o[c-1] = wr_ready[c];
  end

  mcs_wr_dma #(
    .Cfg(DefaultCfg)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .job_i            (job),
    .job_start_i      (job_start_i),
    .abort_i          (abort_i),
    .aw_o             (aw),
    .aw_valid_o       (aw_valid_o),
    .aw_ready_i       (aw_ready_i),
    .w_o              (w),
    .w_valid_o        (w_valid_o),
    .w_ready_i        (w_ready_i),
    .b_i              (b),
    .b_valid_i        (b_valid_i),
    .b_ready_o        (b_ready_o),
    .res_valid_i      (res_valid_i),
    .res_i            (result_record_t'(res_data_i)),
    .res_ready_o      (res_ready_o),
    .res_commit_i     (res_commit_i),
    .res_rewind_i     (res_rewind_i),
    .wr_valid_i       (wr_valid),
    .wr_cmd_i         (wr_cmd),
    .wr_ready_o       (wr_ready),
    .ack_valid_o      (ack_valid_o),
    .ack_error_o      (ack_error_o),
    .result_tail_o    (result_tail_o),
    .records_written_o(records_written_o),
    .records_dropped_o(records_dropped_o),
    .write_error_o    (write_error_o),
    .idle_o           (idle_o)
  );

  assign aw_id_o = aw.id;
  assign aw_addr_o = aw.addr;
  assign aw_len_o = aw.len;
  assign aw_size_o = aw.size;
  assign aw_burst_o = aw.burst;
  assign aw_cache_prot_o = {aw.cache, aw.prot};
  assign w_data_o = w.data;
  assign w_strb_o = w.strb;
  assign w_last_o = w.last;

endmodule
