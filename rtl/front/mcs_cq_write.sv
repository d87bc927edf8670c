module mcs_cq_write
  import mcs_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  start_i,
  input  logic       [           AddrWidth-1:0] cq_base_i,
  input  logic       [        RingPtrWidth-1:0] cq_tail_i,
  input  logic       [                    15:0] job_id_i,
  input  job_code_e                             code_i,
  input  logic       [      RingIndexWidth-1:0] sq_index_i,
  input  logic       [                    31:0] block_count_i,
  input  job_stats_t                            stats_i,
  input  logic                                  join_i,
  input  logic       [JoinWindowIndexWidth-1:0] windows_i,
  input  logic       [     BlockCountWidth-1:0] second_flagged_i,
  output logic                                  cq_valid_o,
  output wr_cmd_t                               cq_cmd_o,
  input  logic                                  cq_ready_i,
  input  logic                                  cq_ack_valid_i,
  input  logic                                  cq_ack_error_i,
  output logic                                  done_o,
  output logic                                  error_o
);

  localparam int unsigned EntryBeats = CompletionBytes / BeatBytes;
  localparam int unsigned EntryShift = $clog2(CompletionBytes);
  localparam int unsigned SlotTop = EntryShift + RingIndexWidth;
  localparam int unsigned HalfWidth = AddrWidth / 2;
  localparam int unsigned BeatShift = $clog2(BeatBytes);

  logic sending_q;
  logic second_beat_q;
  logic [1:0] acks_q;
  logic waiting_q;
  logic error_q;
  logic done_q;
  logic [AddrWidth-1:0] entry_addr_q;
  logic [HalfWidth:0] address_low;
  logic [AddrWidth-1:HalfWidth] base_high_next_q;
  logic [EntryBeats-1:0][DataWidth-1:0] entry_q;
  logic [8*CompletionBytes-1:0] entry;
  logic beat_fire;
  logic last_ack;

  // entry layout
  always_comb begin
    entry = '0;
    entry[8*'h00+:16] = job_id_i;
    entry[8*'h02+:8] = code_i;
    entry[8*'h03] = ~cq_tail_i[RingIndexWidth];
    entry[8*'h03+1] = join_i;
    entry[8*'h04+:16] = 16'(sq_index_i);
    entry[8*'h08+:32] = block_count_i;
    entry[8*'h0c+:32] = 32'(stats_i.blocks_ok);
    entry[8*'h10+:32] = 32'(stats_i.blocks_pruned);
    entry[8*'h14+:32] = 32'(stats_i.blocks_flagged);
    entry[8*'h18+:32] = 32'(stats_i.blocks_aborted);
    entry[8*'h1c+:32] = stats_i.records_written;
    entry[8*'h20+:32] = stats_i.records_dropped;
    entry[8*'h24+:32] = stats_i.qlog_written;
    entry[8*'h28+:64] = stats_i.payload_bytes;
    entry[8*'h30+:64] = stats_i.header_bytes;
    entry[8*'h38+:32] = 32'(windows_i);
    entry[8*'h3c+:32] = 32'(second_flagged_i);
  end

  // the slot is added to the low half, and the high half is picked from a precomputed increment
  assign address_low = {1'b0, cq_base_i[HalfWidth-1:0]}
      + {1'b0, (HalfWidth - SlotTop)'(0), cq_tail_i[RingIndexWidth-1:0], EntryShift'(0)};

  always_ff @(posedge clk_i) begin
    base_high_next_q <= cq_base_i[AddrWidth-1:HalfWidth] + 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      entry_q <= entry;
      entry_addr_q <= {
        address_low[HalfWidth] ? base_high_next_q : cq_base_i[AddrWidth-1:HalfWidth],
        address_low[HalfWidth-1:0]
      };
    end
  end

  // two beats, then both acknowledgements
  assign beat_fire = cq_valid_o && cq_ready_i;
  assign last_ack  = cq_ack_valid_i && acks_q == 2'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q <= 1'b0;
      second_beat_q <= 1'b0;
      waiting_q <= 1'b0;
      acks_q <= '0;
      error_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        sending_q <= 1'b1;
        second_beat_q <= 1'b0;
        waiting_q <= 1'b1;
        acks_q <= '0;
        error_q <= 1'b0;
      end else begin
        if (beat_fire) begin
          second_beat_q <= 1'b1;
          if (second_beat_q) begin
            sending_q <= 1'b0;
          end
        end
        if (cq_ack_valid_i) begin
          acks_q  <= acks_q + 1'b1;
          error_q <= error_q || cq_ack_error_i;
        end
        if (last_ack) begin
          waiting_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign cq_valid_o = sending_q;
  assign cq_cmd_o = '{
      addr: entry_addr_q | AddrWidth'({second_beat_q, BeatShift'(0)}),
      data: entry_q[second_beat_q],
      strb: '1
    };

  assign done_o = done_q;
  assign error_o = error_q;

  // completion write checks
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !waiting_q);

  ack_only_when_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cq_ack_valid_i |-> waiting_q && acks_q < 2'(EntryBeats));

  beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cq_valid_o && !cq_ready_i |=> cq_valid_o && $stable(
    cq_cmd_o
  ));

endmodule
