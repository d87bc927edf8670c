module mcs_qlog
  import mcs_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  job_start_i,
  input  logic          [                 15:0] job_id_i,
  input  logic                                  second_tag_i,
  input  logic          [        AddrWidth-1:0] base_i,
  input  logic          [BigRingIndexWidth-1:0] size_i,
  input  logic          [  BigRingPtrWidth-1:0] head_i,
  input  logic                                  entry_valid_i,
  output logic                                  entry_ready_o,
  input  status_event_t                         entry_i,
  output logic                                  qlog_valid_o,
  output wr_cmd_t                               qlog_cmd_o,
  input  logic                                  qlog_ready_i,
  input  logic                                  qlog_ack_valid_i,
  output logic          [  BigRingPtrWidth-1:0] tail_o,
  output logic          [                 31:0] drops_o,
  output logic                                  drop_event_o,
  output logic          [                 31:0] written_o,
  output logic                                  idle_o
);

  localparam int unsigned EntryShift = $clog2(QlogEntryBytes);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned EntryBits = 8 * QlogEntryBytes;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned SlotTop = EntryShift + BigRingIndexWidth;
  localparam int unsigned HalfWidth = AddrWidth / 2;

  typedef struct packed {
    logic [AddrWidth-1:BeatShift] line;
    logic upper;
    logic [15:0] job_id;
    logic second_tag;
    status_e status;
    logic [BlockIndexWidth-1:0] index;
    logic [PayloadLengthWidth-1:0] offset;
  } entry_t;

  logic [BigRingPtrWidth-1:0] issue_q;
  logic [BigRingPtrWidth-1:0] visible_q;
  logic [31:0] drops_q;
  logic drop_event_q;
  logic [31:0] written_q;
  logic log_full;
  logic take;
  logic drop;
  logic push;
  logic [HalfWidth:0] address_low;
  logic [AddrWidth-1:0] base_q;
  logic [AddrWidth-1:HalfWidth] base_high_next_q;
  logic [AddrWidth-1:0] entry_addr;
  logic push_q;
  entry_t push_entry;
  entry_t pop_entry;
  logic queue_ready;
  logic pop_valid;
  logic [EntryBits-1:0] entry_bytes;
  logic [$clog2(QueueDepth+1)-1:0] queue_level;

  function automatic logic [BigRingPtrWidth-1:0] advance(input logic [BigRingPtrWidth-1:0] pointer,
                                                         input logic [BigRingIndexWidth-1:0] size);
    logic phase;
    logic [BigRingIndexWidth-1:0] index;
    phase = pointer[BigRingIndexWidth];
    index = pointer[BigRingIndexWidth-1:0];
    if (index >= size - 1'b1) begin
      advance = {~phase, {BigRingIndexWidth{1'b0}}};
    end else begin
      advance = {phase, index + 1'b1};
    end
  endfunction

  // full when the phases differ and the indices meet
  assign log_full = (issue_q[BigRingIndexWidth] != head_i[BigRingIndexWidth])
      && (issue_q[BigRingIndexWidth-1:0] == head_i[BigRingIndexWidth-1:0]);

  assign entry_ready_o = queue_ready;
  assign take = entry_valid_i && entry_ready_o;
  assign drop = take && (size_i == '0 || log_full);
  assign push = take && !drop;

  // the slot is added to the low half, and the high half is picked from a precomputed increment
  assign address_low = {1'b0, base_q[HalfWidth-1:0]}
      + {1'b0, (HalfWidth - SlotTop)'(0), issue_q[BigRingIndexWidth-1:0], EntryShift'(0)};
  assign entry_addr = {
    address_low[HalfWidth] ? base_high_next_q : base_q[AddrWidth-1:HalfWidth],
    address_low[HalfWidth-1:0]
  };

  always_ff @(posedge clk_i) begin
    base_q <= base_i;
    base_high_next_q <= base_q[AddrWidth-1:HalfWidth] + 1'b1;
  end

  always_comb begin
    push_entry = '0;
    push_entry.line = entry_addr[AddrWidth-1:BeatShift];
    push_entry.upper = entry_addr[EntryShift];
    push_entry.job_id = job_id_i;
    push_entry.second_tag = second_tag_i;
    push_entry.status = entry_i.status;
    push_entry.index = entry_i.index;
    // directory and candidate-pass codes carry no payload offset
    push_entry.offset = (entry_i.status < StatusPayloadReadError) ? '0 : entry_i.offset;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      visible_q <= '0;
      drops_q <= '0;
      drop_event_q <= 1'b0;
      push_q <= 1'b0;
      written_q <= '0;
    end else begin
      // both counters follow their registered pulses to keep the decision off the adders
      drop_event_q <= drop;
      push_q <= push;
      if (drop_event_q) begin
        drops_q <= drops_q + 32'd1;
      end
      if (push) begin
        issue_q <= advance(issue_q, size_i);
      end
      if (qlog_ack_valid_i) begin
        visible_q <= advance(visible_q, size_i);
      end
      if (job_start_i) begin
        written_q <= '0;
      end else if (push_q) begin
        written_q <= written_q + 32'd1;
      end
    end
  end

  // write queue
  mcs_fifo #(
    .data_t(entry_t),
    .Depth (QueueDepth)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(push),
    .push_data_i (push_entry),
    .push_ready_o(queue_ready),
    .pop_valid_o (pop_valid),
    .pop_data_o  (pop_entry),
    .pop_ready_i (qlog_ready_i),
    .level_o     (queue_level)
  );

  always_comb begin
    entry_bytes = '0;
    entry_bytes[8*'h00+:16] = pop_entry.job_id;
    entry_bytes[8*'h02+:8] = pop_entry.status;
    entry_bytes[8*'h03] = pop_entry.second_tag;
    entry_bytes[8*'h04+:32] = 32'(pop_entry.index);
    entry_bytes[8*'h08+:32] = 32'(pop_entry.offset);
  end

  assign qlog_valid_o = pop_valid;
  assign qlog_cmd_o = '{
      addr: {pop_entry.line, BeatShift'(0)},
      data: pop_entry.upper ? {entry_bytes, EntryBits'(0)} : {EntryBits'(0), entry_bytes},
      strb:
      pop_entry.upper
      ?
      {{QlogEntryBytes{1'b1}}, {QlogEntryBytes{1'b0}}}
      : {
      {QlogEntryBytes{1'b0}}
      ,
      {QlogEntryBytes{1'b1}}
      }
    };

  assign tail_o = visible_q;
  assign drops_o = drops_q;
  assign drop_event_o = drop_event_q;
  assign written_o = written_q;
  assign idle_o = (queue_level == '0) && !push_q;

  // log checks
  base_settled_at_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> $stable(base_i));

  never_write_into_full_log :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> size_i != '0 && !log_full);

  ack_only_when_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qlog_ack_valid_i |-> visible_q != issue_q);

endmodule
