module mcs_result_queue
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg,
  localparam int unsigned QueueLevelWidth = 8
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           flush_i,
  input  logic                           rec_valid_i,
  input  record_t                        rec_i,
  output logic                           rec_ready_o,
  input  logic                           sum_valid_i,
  input  summary_t                       sum_i,
  output logic                           sum_ready_o,
  output logic                           head_rec_valid_o,
  output record_t                        head_rec_o,
  input  logic                           head_rec_pop_i,
  output logic                           head_sum_valid_o,
  output summary_t                       head_sum_o,
  input  logic                           head_sum_pop_i,
  output logic     [QueueLevelWidth-1:0] level_o,
  output logic                           stall_o
);

  localparam int unsigned RecordDepth = Cfg.result_queue_depth;
  localparam int unsigned SummaryDepth = 4;
  localparam int unsigned RecordLevelWidth = $clog2(RecordDepth + 1);
  localparam int unsigned SummaryLevelWidth = $clog2(SummaryDepth + 1);

  logic [ RecordLevelWidth-1:0] record_level;
  logic [SummaryLevelWidth-1:0] summary_level;

  // records
  mcs_fifo #(
    .data_t(record_t),
    .Depth (RecordDepth)
  ) u_record_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(rec_valid_i),
    .push_data_i (rec_i),
    .push_ready_o(rec_ready_o),
    .pop_valid_o (head_rec_valid_o),
    .pop_data_o  (head_rec_o),
    .pop_ready_i (head_rec_pop_i),
    .level_o     (record_level)
  );

  // block summaries
  mcs_fifo #(
    .data_t(summary_t),
    .Depth (SummaryDepth)
  ) u_summary_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(sum_valid_i),
    .push_data_i (sum_i),
    .push_ready_o(sum_ready_o),
    .pop_valid_o (head_sum_valid_o),
    .pop_data_o  (head_sum_o),
    .pop_ready_i (head_sum_pop_i),
    .level_o     (summary_level)
  );

  assign level_o = QueueLevelWidth'(record_level);
  assign stall_o = !rec_ready_o;

  // assertions
  level_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(record_level) < (32'd1 << QueueLevelWidth));

  record_pop_when_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_rec_pop_i |-> head_rec_valid_o);

  summary_pop_when_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_sum_pop_i |-> head_sum_valid_o);

  summary_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(summary_level) <= SummaryDepth);

endmodule
