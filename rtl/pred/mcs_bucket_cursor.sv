module mcs_bucket_cursor
  import mcs_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  job_t                        job_i,
  input  logic                        job_start_i,
  input  logic                        load_i,
  input  logic [BucketCountWidth-1:0] load_pos_i,
  input  logic [ BucketEdgeWidth-1:0] load_edge_i,
  input  logic                        step_i,
  output logic [BucketCountWidth-1:0] pos_o,
  output logic [ BucketEdgeWidth-1:0] edge_o,
  output logic [ BucketEdgeWidth-1:0] next_edge_o,
  output logic [       TimeWidth-1:0] width_o
);

  localparam int unsigned SumWidth = BucketEdgeWidth + 1;
  localparam logic [BucketEdgeWidth-1:0] EdgeTop = {1'b1, {TimeWidth{1'b0}}};

  logic [BucketCountWidth-1:0] count_q;
  logic [TimeWidth-1:0] width_q;
  logic [BucketCountWidth-1:0] pos_q;
  logic [BucketEdgeWidth-1:0] edge_q;
  logic [BucketEdgeWidth-1:0] next_edge_q;

  logic [BucketEdgeWidth-1:0] step_base;
  logic [BucketCountWidth-1:0] step_pos;
  logic [SumWidth-1:0] edge_sum;
  logic [BucketEdgeWidth-1:0] edge_after;

  // job copies, loaded while the cursor rests at the top edge so that synthesis keeps one per lane
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      width_q <= '0;
    end else if (edge_q == EdgeTop) begin
      count_q <= job_i.bucket_count;
      width_q <= job_i.bucket_width;
    end
  end

  // the high bound one position on is kept ready, so a step is a plain register move
  assign step_base = load_i ? load_edge_i : next_edge_q;
  assign step_pos = load_i ? load_pos_i : pos_q + 1'b1;

  // a step into the position past the last bucket, or past 2^64, holds the edge at 2^64
  assign edge_sum = SumWidth'(step_base) + SumWidth'(width_q);
  assign edge_after = ((step_pos >= count_q) || (edge_sum >= SumWidth'(EdgeTop))) ? EdgeTop :
      edge_sum[BucketEdgeWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
      edge_q <= EdgeTop;
      next_edge_q <= EdgeTop;
    end else if (job_start_i) begin
      pos_q <= '0;
      edge_q <= EdgeTop;
      next_edge_q <= EdgeTop;
    end else if (load_i || step_i) begin
      pos_q <= step_pos;
      edge_q <= step_base;
      next_edge_q <= edge_after;
    end
  end

  assign pos_o = pos_q;
  assign edge_o = edge_q;
  assign next_edge_o = next_edge_q;
  assign width_o = width_q;

  job_copies_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    load_i || step_i || edge_q != EdgeTop |->
    count_q == job_i.bucket_count && width_q == job_i.bucket_width);

  load_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i && !job_start_i |-> load_pos_i <= count_q + 1'b1);

  load_top_edge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i && !job_start_i && load_pos_i == count_q + 1'b1 |-> load_edge_i == EdgeTop);

  no_load_and_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_i && step_i));

  step_below_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_i |-> pos_q <= count_q && edge_q < EdgeTop);

  forward_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !job_start_i && !load_i |=> pos_q >= $past(
    pos_q
  ) && edge_q >= $past(
    edge_q
  ));

  next_edge_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_edge_q >= edge_q);

  top_position_edge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pos_q == count_q + 1'b1 |-> edge_q == EdgeTop);

endmodule
