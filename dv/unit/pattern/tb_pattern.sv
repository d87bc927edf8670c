module tb_pattern
  import mcs_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 job_start_i,
  input  logic                 pattern_job_i,
  input  logic                 join_phase_b_i,
  input  logic [TimeWidth-1:0] hold_min_i,
  input  logic [TimeWidth-1:0] recovery_wait_i,
  input  logic [         15:0] job_id_i,
  input  logic                 item_valid_i,
  input  logic [          1:0] item_kind_i,
  input  logic                 item_recovery_i,
  input  logic [TimeWidth-1:0] item_start_i,
  input  logic [TimeWidth-1:0] item_end_i,
  input  logic [         31:0] item_first_i,
  input  logic [         31:0] item_last_i,
  input  logic [         31:0] item_count_i,
  input  logic [         15:0] item_job_id_i,
  output logic                 item_ready_o,
  output logic                 res_valid_o,
  output logic [TimeWidth-1:0] res_start_o,
  output logic [TimeWidth-1:0] res_end_o,
  output logic [         31:0] res_first_o,
  output logic [         31:0] res_last_o,
  output logic [         31:0] res_count_o,
  output logic [         15:0] res_job_id_o,
  output logic [         15:0] res_flags_o,
  input  logic                 res_ready_i,
  output logic                 res_commit_o,
  output logic                 res_rewind_o,
  input  logic                 finish_done_i,
  output logic                 finish_done_o
);

  job_t job;
  pattern_item_t item;
  result_record_t res;

  always_comb begin
    job = '0;
    job.job_id = job_id_i;
    job.pattern_job = pattern_job_i;
    job.join_job = join_phase_b_i;
    job.join_phase_b = join_phase_b_i;
    job.hold_min = hold_min_i;
    job.recovery_wait = recovery_wait_i;
    item = '0;
    item.kind = pattern_item_kind_e'(item_kind_i);
    item.recovery = item_recovery_i;
    item.record.start_time = item_start_i;
    item.record.end_time = item_end_i;
    item.record.first_block = item_first_i;
    item.record.last_block = item_last_i;
    item.record.count = item_count_i;
    item.record.job_id = item_job_id_i;
  end

  mcs_pattern #(
    .Cfg(DefaultCfg)
  ) u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .job_i        (job),
    .job_start_i  (job_start_i),
    .item_valid_i (item_valid_i),
    .item_i       (item),
    .item_ready_o (item_ready_o),
    .res_valid_o  (res_valid_o),
    .res_o        (res),
    .res_ready_i  (res_ready_i),
    .res_commit_o (res_commit_o),
    .res_rewind_o (res_rewind_o),
    .finish_done_i(finish_done_i),
    .finish_done_o(finish_done_o)
  );

  assign res_start_o = res.start_time;
  assign res_end_o = res.end_time;
  assign res_first_o = res.first_block;
  assign res_last_o = res.last_block;
  assign res_count_o = res.count;
  assign res_job_id_o = res.job_id;
  assign res_flags_o = res.flags;

endmodule
