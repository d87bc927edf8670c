`timescale 1ns / 1ps

module mcs_gate_window_queue_tb;
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
  import mcs_gate_pkg::*;

  localparam string Unit = "mcs_window_queue";

  `include "mcs_gate_reset.svh"

drain_beat_t beat;

  logic block_ready;
  logic line_free;
  logic win_valid;
  logic skip_valid;
  logic [PayloadPosWidth-1:0] wait_pos;

  // data outputs are not checked, so they may stay unknown
  /* verilator lint_off UNUSEDSIGNAL */
  window_token_t win;
  payload_skip_t skip;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat = '0;

  mcs_window_queue u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .flush_i      (1'b0),
    .block_valid_i(1'b0),
    .block_odd_i  (1'b0),
    .block_count_i('0),
    .block_base_i ('0),
    .block_ready_o(block_ready),
    .beat_valid_i (1'b0),
    .beat_i       (beat),
    .line_free_o  (line_free),
    .win_valid_o  (win_valid),
    .win_o        (win),
    .win_ready_i  (1'b0),
    .win_drop_i   (1'b0),
    .skip_valid_o (skip_valid),
    .skip_o       (skip),
    .wait_pos_o   (wait_pos)
  );

  task automatic check_outputs();
    check_known("block_ready_o", $isunknown(block_ready), in_reset);
    check_known("line_free_o", $isunknown(line_free), in_reset);
    check_known("win_valid_o", $isunknown(win_valid), in_reset);
    check_known("skip_valid_o", $isunknown(skip_valid), in_reset);
    check_known("wait_pos_o", $isunknown(wait_pos), in_reset);
  endtask

endmodule
