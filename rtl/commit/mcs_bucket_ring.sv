module mcs_bucket_ring
  import mcs_pkg::*;
#(
  parameter int unsigned Depth = MaxBuckets,
  localparam int unsigned IndexWidth = $clog2(Depth),
  localparam int unsigned PointerWidth = IndexWidth + 1
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            job_start_i,
  input  logic            push_i,
  input  bucket_partial_t push_partial_i,
  output logic            full_o,
  input  logic            commit_i,
  input  logic            rewind_i,
  output logic            part_valid_o,
  output bucket_partial_t part_o,
  output logic            drained_o
);

  localparam int unsigned PartialWidth = $bits(bucket_partial_t);

  logic [PointerWidth-1:0] write_q;
  logic [PointerWidth-1:0] mark_q;
  logic [PointerWidth-1:0] read_q;
  logic [PointerWidth-1:0] write_next;
  logic [PointerWidth-1:0] read_next;
  logic [PointerWidth-1:0] occupancy;
  logic [PointerWidth-1:0] committed;
  logic full_q;
  logic drain;
  logic read_valid_q;
  logic part_valid_q;
  bucket_partial_t part_q;
  logic [PartialWidth-1:0] ram_rdata;

  assign occupancy = write_q - read_q;
  assign committed = mark_q - read_q;
  assign drain = (read_q != mark_q);
  assign full_o = full_q;

  always_comb begin
    write_next = write_q;
    if (rewind_i) begin
      write_next = mark_q;
    end else if (push_i) begin
      write_next = write_q + 1'b1;
    end
    read_next = drain ? read_q + 1'b1 : read_q;
  end

  mcs_ram_1r1w #(
    .Width(PartialWidth),
    .Depth(Depth)
  ) u_ram (
    .clk_i  (clk_i),
    .we_i   (push_i),
    .waddr_i(write_q[IndexWidth-1:0]),
    .wdata_i(push_partial_i),
    .re_i   (drain),
    .raddr_i(read_q[IndexWidth-1:0]),
    .rdata_o(ram_rdata)
  );

  // pointers, and a registered full flag that keeps the pointer compare off the ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      mark_q <= '0;
      read_q <= '0;
      full_q <= 1'b0;
      read_valid_q <= 1'b0;
      part_valid_q <= 1'b0;
    end else if (job_start_i) begin
      write_q <= '0;
      mark_q <= '0;
      read_q <= '0;
      full_q <= 1'b0;
      read_valid_q <= 1'b0;
      part_valid_q <= 1'b0;
    end else begin
      write_q <= write_next;
      read_q  <= read_next;
      full_q  <= (write_next - read_next) == PointerWidth'(Depth);
      if (commit_i) begin
        mark_q <= write_q;
      end
      read_valid_q <= drain;
      part_valid_q <= read_valid_q;
    end
  end

  // the ram answers a cycle after the read, and its data is registered before the table
  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      part_q <= bucket_partial_t'(ram_rdata);
    end
  end

  assign part_valid_o = part_valid_q;
  assign part_o = part_q;
  assign drained_o = !drain && !read_valid_q && !part_valid_q;

  // assertions
  occupancy_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(occupancy) <= Depth);

  mark_between_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed <= occupancy);

  full_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    full_q == (occupancy == PointerWidth'(Depth)));

  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);

  one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(push_i && commit_i) && !(push_i && rewind_i) && !(commit_i && rewind_i));

  rewind_drops_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    rewind_i |=> write_q == mark_q);

  rewind_keeps_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    rewind_i |=> mark_q == $past(
    mark_q
  ));

  commit_takes_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    commit_i |=> write_q == mark_q);

  drain_within_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain |-> committed != '0);

  read_follows_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    drain |=> read_valid_q ##1 part_valid_q);

endmodule
