module tb_rd_dma
  import mcs_pkg::*;
#(
  localparam int unsigned Lanes = DefaultCfg.lanes
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic [  AddrWidth-1:0]                      sq_base_i,
  input  logic [           31:0]                      watchdog_limit_i,
  input  logic [  AddrWidth-1:0]                      window_base_i,
  input  logic [  AddrWidth-1:0]                      window_size_i,
  input  logic [  AddrWidth-1:0]                      join_base_i,
  input  logic [  AddrWidth-1:0]                      join_size_i,
  input  logic                                        join_job_i,
  input  logic                                        join_phase_b_i,
  input  logic                                        job_start_i,
  input  logic                                        abort_i,
  output logic [ AxiIdWidth-1:0]                      ar_id_o,
  output logic [  AddrWidth-1:0]                      ar_addr_o,
  output logic [            7:0]                      ar_len_o,
  output logic [            2:0]                      ar_size_o,
  output logic [            1:0]                      ar_burst_o,
  output logic [            6:0]                      ar_cache_prot_o,
  output logic                                        ar_valid_o,
  input  logic                                        ar_ready_i,
  input  logic [ AxiIdWidth-1:0]                      r_id_i,
  input  logic [  DataWidth-1:0]                      r_data_i,
  input  logic [            1:0]                      r_resp_i,
  input  logic                                        r_last_i,
  input  logic                                        r_valid_i,
  output logic                                        r_ready_o,
  input  logic [ReadClients-1:0]                      cmd_valid_i,
  input  logic [ReadClients-1:0][      AddrWidth-1:0] cmd_addr_i,
  input  logic [ReadClients-1:0][                5:0] cmd_beats_i,
  input  logic                                        cmd_second_i,
  output logic [ReadClients-1:0]                      cmd_ready_o,
  output logic [ReadClients-1:0]                      data_valid_o,
  output logic [ReadClients-1:0][      DataWidth-1:0] data_data_o,
  output logic [ReadClients-1:0]                      data_error_o,
  output logic [ReadClients-1:0]                      data_last_o,
  input  logic [      Lanes-1:0]                      pay_valid_i,
  input  logic [      Lanes-1:0][      AddrWidth-1:0] pay_addr_i,
  input  logic [      Lanes-1:0][               31:0] pay_length_i,
  output logic [      Lanes-1:0]                      pay_ready_o,
  input  logic [      Lanes-1:0]                      line_free_i,
  input  logic [      Lanes-1:0]                      skip_valid_i,
  input  logic [      Lanes-1:0][PayloadPosWidth-1:0] skip_pos_i,
  output logic [      Lanes-1:0]                      mem_wait_o,
  input  logic [      Lanes-1:0]                      win_valid_i,
  input  logic [      Lanes-1:0][      AddrWidth-1:0] win_addr_i,
  input  logic [      Lanes-1:0][               31:0] win_count_i,
  output logic [      Lanes-1:0]                      win_ready_o,
  input  logic [      Lanes-1:0]                      win_line_free_i,
  input  logic [      Lanes-1:0]                      win_skip_valid_i,
  input  logic [      Lanes-1:0][PayloadPosWidth-1:0] win_skip_pos_i,
  output logic [      Lanes-1:0]                      win_mem_wait_o,
  output logic                                        drain_valid_o,
  output logic [LaneIdWidth-1:0]                      drain_lane_o,
  output logic [  DataWidth-1:0]                      drain_data_o,
  output logic                                        drain_read_error_o,
  output logic                                        drain_filler_o,
  output logic                                        drain_first_o,
  output logic                                        drain_last_o,
  output logic                                        drain_window_o,
  output logic                                        idle_o,
  output logic                                        mem_timeout_o,
  output logic [           63:0]                      payload_bytes_o,
  output logic [           63:0]                      header_bytes_o
);

  reg_cfg_t cfg;
  job_t job;
  axi_ax_t ar;
  axi_r_t r;
  rd_cmd_t [ReadClients-1:0] cmd;
  rd_data_t [ReadClients-1:0] data;
  payload_cmd_t [Lanes-1:0] pay;
  payload_skip_t [Lanes-1:0] skip;
  payload_skip_t [Lanes-1:0] win_skip;
  window_cmd_t [Lanes-1:0] win;
  drain_beat_t drain;

  always_comb begin
    cfg = '0;
    cfg.sq_base = sq_base_i;
    cfg.watchdog_limit = watchdog_limit_i;
    job = '0;
    job.window_base = window_base_i;
    job.window_size = window_size_i;
    job.join_base = join_base_i;
    job.join_size = join_size_i;
    job.join_job = join_job_i;
    job.join_phase_b = join_phase_b_i;
  end

  assign r = '{id: r_id_i, data: r_data_i, resp: r_resp_i, last: r_last_i};

  for (genvar c = 0; c < ReadClients; c++) begin : g_client
    assign cmd[c] = '{addr: cmd_addr_i[c], beats: cmd_beats_i[c]};
    assign data_data_o[c] = data[c].data;
    assign data_error_o[c] = data[c].error;
    assign data_last_o[c] = data[c].last;
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    assign pay[l] = '{addr: pay_addr_i[l], length: PayloadLengthWidth'(pay_length_i[l])};
    assign skip[l] = '{pos: skip_pos_i[l]};
    assign win_skip[l] = '{pos: win_skip_pos_i[l]};
    assign win[l] = '{addr: win_addr_i[l], count: JoinWindowIndexWidth'(win_count_i[l])};
  end

  mcs_rd_dma #(
    .Cfg(DefaultCfg)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg),
    .job_i           (job),
    .job_start_i     (job_start_i),
    .abort_i         (abort_i),
    .ar_o            (ar),
    .ar_valid_o      (ar_valid_o),
    .ar_ready_i      (ar_ready_i),
    .r_i             (r),
    .r_valid_i       (r_valid_i),
    .r_ready_o       (r_ready_o),
    .cmd_valid_i     (cmd_valid_i),
    .cmd_i           (cmd),
    .cmd_second_i    (cmd_second_i),
    .cmd_ready_o     (cmd_ready_o),
    .data_valid_o    (data_valid_o),
    .data_o          (data),
    .pay_valid_i     (pay_valid_i),
    .pay_i           (pay),
    .pay_ready_o     (pay_ready_o),
    .line_free_i     (line_free_i),
    .skip_valid_i    (skip_valid_i),
    .skip_i          (skip),
    .mem_wait_o      (mem_wait_o),
    .win_valid_i     (win_valid_i),
    .win_i           (win),
    .win_ready_o     (win_ready_o),
    .win_line_free_i (win_line_free_i),
    .win_skip_valid_i(win_skip_valid_i),
    .win_skip_i      (win_skip),
    .win_mem_wait_o  (win_mem_wait_o),
    .drain_valid_o   (drain_valid_o),
    .drain_o         (drain),
    .idle_o          (idle_o),
    .mem_timeout_o   (mem_timeout_o),
    .payload_bytes_o (payload_bytes_o),
    .header_bytes_o  (header_bytes_o)
  );

  assign ar_id_o = ar.id;
  assign ar_addr_o = ar.addr;
  assign ar_len_o = ar.len;
  assign ar_size_o = ar.size;
  assign ar_burst_o = ar.burst;
  assign ar_cache_prot_o = {ar.cache, ar.prot};

  assign drain_lane_o = drain.lane;
  assign drain_data_o = drain.data;
  assign drain_read_error_o = drain.read_error;
  assign drain_filler_o = drain.filler;
  assign drain_first_o = drain.first;
  assign drain_last_o = drain.last;
  assign drain_window_o = drain.window;

endmodule
