module mcs_rd_skip
  import mcs_pkg::*;
#(
  parameter  mcs_cfg_t    Cfg       = DefaultCfg,
  localparam int unsigned Lanes     = Cfg.lanes,
  localparam int unsigned Positions = 2 ** PayloadPosWidth
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  input  logic                                           job_start_i,
  input  logic          [Lanes-1:0]                      skip_valid_i,
  input  payload_skip_t [Lanes-1:0]                      skip_i,
  input  logic          [Lanes-1:0]                      extra_valid_i,
  input  payload_skip_t [Lanes-1:0]                      extra_i,
  input  logic          [Lanes-1:0]                      done_i,
  input  logic          [Lanes-1:0][PayloadPosWidth-1:0] done_pos_i,
  output logic          [Lanes-1:0][      Positions-1:0] skipped_o
);

  // the blocks a lane can hold and one more
  localparam int unsigned Window = Cfg.lane_blocks + 1;

  typedef logic [PayloadPosWidth-1:0] pos_t;

  pos_t [Lanes-1:0] next_q;
  logic [Lanes-1:0][Positions-1:0] skipped_q;
  logic [Lanes-1:0] skip_taken;
  logic [Lanes-1:0] extra_taken;

  // a drained payload lies at most lane_blocks positions behind next_q, outside the window
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    pos_t offset;
    pos_t extra_offset;

    assign offset = skip_i[l].pos - next_q[l];
    assign skip_taken[l] = skip_valid_i[l] && (offset < pos_t'(Window));
    assign extra_offset = extra_i[l].pos - next_q[l];
    assign extra_taken[l] = extra_valid_i[l] && (extra_offset < pos_t'(Window));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      skipped_q <= '0;
    end else if (job_start_i) begin
      next_q <= '0;
      skipped_q <= '0;
    end else begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        for (int unsigned p = 0; p < Positions; p++) begin
          // a last beat granted in the skip's own cycle wins, so that skip is ignored
          if (done_i[l] && (done_pos_i[l] == pos_t'(p))) begin
            skipped_q[l][p] <= 1'b0;
          end else if ((skip_taken[l] && (skip_i[l].pos == pos_t'(p)))
              || (extra_taken[l] && (extra_i[l].pos == pos_t'(p)))) begin
            skipped_q[l][p] <= 1'b1;
          end
        end
        if (done_i[l]) begin
          next_q[l] <= next_q[l] + 1'b1;
        end
      end
    end
  end

  assign skipped_o = skipped_q;

  // checks
`ifndef SYNTHESIS
  initial
    assert (Window + Cfg.lane_blocks <= Positions)
    else $fatal(1, "payload positions too few for the skip window and the drained payloads");
`endif

  for (genvar l = 0; l < Lanes; l++) begin : g_check
    payloads_done_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_i[l] && !job_start_i |-> done_pos_i[l] == next_q[l]);

    for (genvar p = 0; p < Positions; p++) begin : g_position
      skipped_not_drained :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        skipped_q[l][p] |-> pos_t'(pos_t'(p) - next_q[l]) < pos_t'(Window));
    end
  end

endmodule
