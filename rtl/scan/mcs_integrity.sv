module mcs_integrity
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg,
  localparam int unsigned Lanes = Cfg.lanes
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    job_start_i,
  input  logic                    abort_i,
  input  logic                    drain_valid_i,
  input  drain_beat_t             drain_i,
  input  logic        [Lanes-1:0] block_valid_i,
  input  block_t      [Lanes-1:0] block_i,
  output logic        [Lanes-1:0] block_ready_o,
  output logic        [Lanes-1:0] beat_valid_o,
  output lane_beat_t  [Lanes-1:0] beat_o,
  output logic        [Lanes-1:0] verdict_valid_o,
  output logic        [Lanes-1:0] verdict_ok_o
);

  // one entry per lane credit (Cfg.lane_blocks), so a block held by memory never blocks the
  // dispatcher
  localparam int unsigned InfoDepth = Cfg.lane_blocks;
  localparam int unsigned TailWidth = $clog2(BeatBytes);
  localparam int unsigned ByteCountWidth = TailWidth + 1;

  typedef struct packed {
    logic [TailWidth-1:0] tail_bytes;
    logic [CrcWidth-1:0]  header_state;
    logic [CrcWidth-1:0]  block_crc;
  } block_info_t;

  typedef struct packed {
    logic [LaneIdWidth-1:0] lane;
    logic [CrcWidth-1:0] block_crc;
  } crc_tag_t;

  logic flush;
  logic drain_take;
  logic [LaneIdWidth-1:0] drain_lane;
  logic [Lanes-1:0] info_valid;
  block_info_t [Lanes-1:0] info;
  logic [Lanes-1:0] info_pop;
  block_info_t head;
  logic [ByteCountWidth-1:0] beat_bytes;

  assign flush = job_start_i || abort_i;
  // window beats go to the lanes' window queues and carry no payload
  assign drain_take = drain_valid_i && !drain_i.window && !abort_i;
  assign drain_lane = drain_i.lane;

  // block info per lane, in dispatch order
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_info
    block_info_t push_info;

    assign push_info = '{
        tail_bytes: block_i[lane].payload_length[TailWidth-1:0],
        header_state: block_i[lane].header_state,
        block_crc: block_i[lane].block_crc
      };
    assign info_pop[lane] = drain_take && drain_i.last && (drain_lane == LaneIdWidth'(lane));

    mcs_fifo #(
      .data_t(block_info_t),
      .Depth (InfoDepth)
    ) u_info_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .push_valid_i(block_valid_i[lane]),
      .push_data_i (push_info),
      .push_ready_o(block_ready_o[lane]),
      .pop_valid_o (info_valid[lane]),
      .pop_data_o  (info[lane]),
      .pop_ready_i (info_pop[lane]),
      // verilator lint_off PINCONNECTEMPTY
      // the ready already tells when every entry is taken
      .level_o     ()
      // verilator lint_on PINCONNECTEMPTY
    );
  end

  // bytes in this beat
  assign head = info[drain_lane];
  assign beat_bytes = (drain_i.last && (head.tail_bytes != '0)) ? ByteCountWidth'(head.tail_bytes)
                                                                : ByteCountWidth'(BeatBytes);

  // beat to the lane, also the crc input so the alignment shift starts from flops
  logic beat_valid_q;
  logic [LaneIdWidth-1:0] beat_lane_q;
  lane_beat_t beat_q;
  logic [ByteCountWidth-1:0] beat_bytes_q;
  logic [CrcWidth-1:0] beat_seed_q;
  logic [CrcWidth-1:0] beat_block_crc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= drain_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_take) begin
      beat_lane_q <= drain_lane;
      beat_bytes_q <= beat_bytes;
      beat_seed_q <= head.header_state;
      beat_block_crc_q <= head.block_crc;
      beat_q <= '{
        data: drain_i.data,
        bytes: 6'(beat_bytes),
        read_error: drain_i.read_error,
        filler: drain_i.filler,
        first: drain_i.first,
        last: drain_i.last
      };
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_beat
    assign beat_valid_o[lane] = beat_valid_q && !abort_i && (beat_lane_q == LaneIdWidth'(lane));
    assign beat_o[lane] = beat_q;
  end

  // crc per lane, seeded with the header state at the first beat
  logic crc_valid;
  logic [CrcWidth-1:0] crc_state;
  crc_tag_t crc_tag;

  mcs_crc32c #(
    .Contexts(Lanes),
    .tag_t   (crc_tag_t)
  ) u_crc (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (beat_valid_q && !abort_i),
    .in_context_i(beat_lane_q),
    .in_first_i  (beat_q.first),
    .in_last_i   (beat_q.last),
    .in_seed_i   (beat_seed_q),
    .in_data_i   (beat_q.data),
    .in_bytes_i  (beat_bytes_q),
    .in_tag_i    ('{lane: beat_lane_q, block_crc: beat_block_crc_q}),
    .out_valid_o (crc_valid),
    .out_state_o (crc_state),
    .out_tag_o   (crc_tag)
  );

  // verdicts
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_verdict
    assign verdict_valid_o[lane] = crc_valid && !abort_i && (crc_tag.lane == LaneIdWidth'(lane));
    assign verdict_ok_o[lane] = (~crc_state == crc_tag.block_crc);
  end

  // drain beats need the block info of their lane
  beat_has_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_take |-> info_valid[drain_lane]);

  lane_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain_valid_i |-> 32'(drain_lane) < Lanes);

  one_verdict_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(verdict_valid_o));

endmodule
