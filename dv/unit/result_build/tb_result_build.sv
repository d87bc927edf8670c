module tb_result_build
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        job_start_i,
  input  logic                        abort_i,
  input  logic                        join_phase_b_i,
  input  logic                        pattern_job_i,
  input  logic [       TimeWidth-1:0] asof_limit_i,
  input  logic                        block_take_i,
  input  logic                        next_valid_i,
  input  logic                        next_trusted_i,
  input  logic [       TimeWidth-1:0] next_base_i,
  input  logic                        in_valid_i,
  input  logic                        block_end_i,
  input  logic [                 1:0] piece_valid_i,
  input  logic [                 1:0] piece_match_i,
  input  logic [                 1:0] piece_recovery_i,
  input  logic [       TimeWidth-1:0] start0_i,
  input  logic [       TimeWidth-1:0] step0_i,
  input  logic [SampleCountWidth-1:0] count0_i,
  input  logic [       TimeWidth-1:0] start1_i,
  input  logic [       TimeWidth-1:0] step1_i,
  input  logic [SampleCountWidth-1:0] count1_i,
  output logic                        in_ready_o,
  output logic                        rec_valid_o,
  output logic [                 1:0] rec_kind_o,
  output logic [       TimeWidth-1:0] rec_start_o,
  output logic [       TimeWidth-1:0] rec_end_o,
  output logic [  SampleCountWidth:0] rec_count_o,
  output logic                        rec_at_first_o,
  output logic                        rec_at_last_o,
  output logic                        rec_recovery_o,
  input  logic                        rec_ready_i
);

  job_t job;
  block_t block;
  span_word_t word;
  record_t rec;

  always_comb begin
    job = '0;
    job.join_job = join_phase_b_i;
    job.join_phase_b = join_phase_b_i;
    job.asof_limit = asof_limit_i;
    job.pattern_job = pattern_job_i;
    job.recovery_mask = pattern_job_i ? 8'h02 : 8'h00;
    block = '0;
    block.next_valid = next_valid_i;
    block.next_trusted = next_trusted_i;
    block.next_base = next_base_i;
    word = '0;
    word.word.block_end = block_end_i;
    word.word.piece[0].valid = piece_valid_i[0];
    word.word.piece[0].match = piece_match_i[0];
    word.word.piece[0].recovery = piece_recovery_i[0];
    word.word.piece[0].time_start = start0_i;
    word.word.piece[0].step = step0_i;
    word.word.piece[0].count = count0_i;
    word.word.piece[1].valid = piece_valid_i[1];
    word.word.piece[1].match = piece_match_i[1];
    word.word.piece[1].recovery = piece_recovery_i[1];
    word.word.piece[1].time_start = start1_i;
    word.word.piece[1].step = step1_i;
    word.word.piece[1].count = count1_i;
    word.span0 = TimeWidth'(count0_i) * step0_i;
    word.span1 = TimeWidth'(count1_i) * step1_i;
    word.before0 = start0_i - step0_i;
    word.before1 = start1_i - step1_i;
    word.stop0 = start0_i + word.span0;
    word.stop1 = start1_i + word.span1;
  end

  mcs_result_build #(
    .Cfg(DefaultCfg)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_i       (job),
    .job_start_i (job_start_i),
    .abort_i     (abort_i),
    .block_take_i(block_take_i),
    .block_i     (block),
    .in_valid_i  (in_valid_i),
    .in_i        (word),
    .in_ready_o  (in_ready_o),
    .rec_valid_o (rec_valid_o),
    .rec_o       (rec),
    .rec_ready_i (rec_ready_i)
  );

  assign rec_kind_o = rec.kind;
  assign rec_start_o = rec.start_time;
  assign rec_end_o = rec.end_time;
  assign rec_count_o = rec.count;
  assign rec_at_first_o = rec.at_first;
  assign rec_at_last_o = rec.at_last;
  assign rec_recovery_o = rec.recovery;

endmodule
