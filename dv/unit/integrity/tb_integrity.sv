module tb_integrity
  import mcs_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            job_start_i,
  input  logic            abort_i,
  input  logic            drain_valid_i,
  input  logic [     2:0] drain_lane_i,
  input  logic [   255:0] drain_data_i,
  input  logic            drain_read_error_i,
  input  logic            drain_filler_i,
  input  logic            drain_first_i,
  input  logic            drain_last_i,
  input  logic            drain_window_i,
  input  logic [     7:0] block_valid_i,
  input  logic [8*17-1:0] block_length_i,
  input  logic [8*32-1:0] block_state_i,
  input  logic [8*32-1:0] block_crc_i,
  output logic [     7:0] block_ready_o,
  output logic [     7:0] beat_valid_o,
  output logic [   255:0] beat_data_o,
  output logic [     5:0] beat_bytes_o,
  output logic            beat_first_o,
  output logic            beat_last_o,
  output logic            beat_read_error_o,
  output logic            beat_filler_o,
  output logic [     7:0] verdict_valid_o,
  output logic [     7:0] verdict_ok_o
);

  block_t [7:0] blocks;
  lane_beat_t [7:0] beats;
  lane_beat_t beat;

  always_comb begin
    for (int l = 0; l < 8; l++) begin
      blocks[l] = '0;
      blocks[l].payload_length = block_length_i[17*l+:17];
      blocks[l].header_state = block_state_i[32*l+:32];
      blocks[l].block_crc = block_crc_i[32*l+:32];
    end
    beat = '0;
    for (int l = 0; l < 8; l++) begin
      if (beat_valid_o[l]) beat = beats[l];
    end
  end

  mcs_integrity u_dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .job_start_i(job_start_i),
    .abort_i(abort_i),
    .drain_valid_i(drain_valid_i),
    .drain_i(
    '{
      lane: drain_lane_i,
      data: drain_data_i,
      read_error: drain_read_error_i,
      filler: drain_filler_i,
      first: drain_first_i,
      last: drain_last_i,
      window: drain_window_i
    }
    ),
    .block_valid_i(block_valid_i),
    .block_i(blocks),
    .block_ready_o(block_ready_o),
    .beat_valid_o(beat_valid_o),
    .beat_o(beats),
    .verdict_valid_o(verdict_valid_o),
    .verdict_ok_o(verdict_ok_o)
  );

  assign beat_data_o = beat.data;
  assign beat_bytes_o = beat.bytes;
  assign beat_first_o = beat.first;
  assign beat_last_o = beat.last;
  assign beat_read_error_o = beat.read_error;
  assign beat_filler_o = beat.filler;

endmodule
