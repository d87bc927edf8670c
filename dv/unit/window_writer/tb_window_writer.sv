module tb_window_writer
  import mcs_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            job_start_i,
  input  logic                            join_phase_b_i,
  input  logic [           AddrWidth-1:0] join_base_i,
  input  logic [           AddrWidth-1:0] join_size_i,
  input  logic                            res_valid_i,
  input  logic [           TimeWidth-1:0] res_start_i,
  input  logic [           TimeWidth-1:0] res_end_i,
  input  logic [                    31:0] res_count_i,
  output logic                            res_ready_o,
  input  logic                            res_commit_i,
  input  logic                            res_rewind_i,
  output logic                            wr_valid_o,
  output logic [           AddrWidth-1:0] wr_addr_o,
  output logic [           DataWidth-1:0] wr_data_o,
  output logic [           BeatBytes-1:0] wr_strb_o,
  input  logic                            wr_ready_i,
  input  logic                            ack_valid_i,
  output logic [JoinWindowIndexWidth-1:0] windows_written_o,
  output logic                            join_overflow_o,
  output logic                            commit_done_o,
  output logic                            commit_overflow_o,
  output logic                            room_o,
  output logic                            idle_o
);

  job_t job;
  result_record_t res;
  wr_cmd_t wr_cmd;

  always_comb begin
    job = '0;
    job.job_id = 16'h5a5a;
    job.join_job = 1'b1;
    job.join_phase_b = join_phase_b_i;
    job.join_base = join_base_i;
    job.join_size = join_size_i;
    res = '0;
    res.job_id = 16'h5a5a;
    res.start_time = res_start_i;
    res.end_time = res_end_i;
    res.count = res_count_i;
  end

  mcs_window_writer #(
    .Cfg(DefaultCfg)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_i            (job),
    .job_start_i      (job_start_i),
    .res_valid_i      (res_valid_i),
    .res_i            (res),
    .res_ready_o      (res_ready_o),
    .res_commit_i     (res_commit_i),
    .res_rewind_i     (res_rewind_i),
    .wr_valid_o       (wr_valid_o),
    .wr_cmd_o         (wr_cmd),
    .wr_ready_i       (wr_ready_i),
    .ack_valid_i      (ack_valid_i),
    .windows_written_o(windows_written_o),
    .join_overflow_o  (join_overflow_o),
    .commit_done_o    (commit_done_o),
    .commit_overflow_o(commit_overflow_o),
    .room_o           (room_o),
    .idle_o           (idle_o)
  );

  assign wr_addr_o = wr_cmd.addr;
  assign wr_data_o = wr_cmd.data;
  assign wr_strb_o = wr_cmd.strb;

endmodule
