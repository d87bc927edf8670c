module mcs_part_arbiter
  import mcs_pkg::*;
(
  input  logic    clk_i,
  input  logic    rst_ni,
  input  logic    flush_i,
  input  logic    rec_valid_i,
  input  record_t rec_i,
  output logic    rec_ready_o,
  input  logic    part_valid_i,
  input  record_t part_i,
  output logic    part_ready_o,
  input  logic    sum_valid_i,
  input  logic    sum_ready_i,
  output logic    push_valid_o,
  output record_t push_o,
  input  logic    push_ready_i
);

  localparam int unsigned AheadWidth = 3;

  logic part_allowed;
  logic rec_allowed;
  logic part_push;
  logic end_push;
  logic summary_push;
  logic [AheadWidth-1:0] ahead_q;

  // blocks whose summary has entered the queue but whose block end has not
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else if (flush_i) begin
      ahead_q <= '0;
    end else if (summary_push != end_push) begin
      ahead_q <= summary_push ? ahead_q + 1'b1 : ahead_q - 1'b1;
    end
  end

  // a summary still waiting to enter belongs to a block whose partials are all in
  assign part_allowed = (ahead_q == '0) && !sum_valid_i;
  assign rec_allowed = (rec_i.kind != RecordBlockEnd) || (ahead_q != '0);
  assign part_push = part_valid_i && part_allowed;

  assign push_valid_o = part_push || (rec_valid_i && rec_allowed);
  assign push_o = part_push ? part_i : rec_i;
  assign part_ready_o = push_ready_i && part_allowed;
  assign rec_ready_o = push_ready_i && rec_allowed && !part_push;

  assign end_push = rec_valid_i && rec_ready_o && (rec_i.kind == RecordBlockEnd);
  assign summary_push = sum_valid_i && sum_ready_i;

  rec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    rec_valid_i && !rec_ready_o |=> rec_valid_i && $stable(
    rec_i
  ));

  part_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    part_valid_i && !part_ready_o |=> part_valid_i && $stable(
    part_i
  ));

  part_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    part_valid_i |-> part_i.kind == RecordBucket);

  rec_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_i |-> rec_i.kind != RecordBucket);

  part_not_after_block_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    part_valid_i && part_ready_o |-> ahead_q == '0 && !sum_valid_i);

  block_end_after_summary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_push |-> ahead_q != '0);

  ahead_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) summary_push |-> ahead_q != '1);

endmodule
