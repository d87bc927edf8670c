module mcs_bucket_table
  import mcs_pkg::*;
#(
  parameter int unsigned Depth = MaxBuckets,
  localparam int unsigned IndexWidth = $clog2(Depth)
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   job_start_i,
  input  logic                                   value_int_i,
  input  logic                                   part_valid_i,
  input  bucket_partial_t                        part_i,
  output logic                                   idle_o,
  input  logic                                   out_start_i,
  input  logic            [BucketCountWidth-1:0] out_count_i,
  output logic                                   beat_valid_o,
  output logic            [       DataWidth-1:0] beat_o,
  input  logic                                   beat_ready_i
);

  // 65,536 blocks of 65,535 samples
  localparam int unsigned CountWidth = 33;
  // short segments, because the adders follow the ram's row select in one cycle
  localparam int unsigned AddSegment = 8;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutLevelWidth = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [CountWidth-1:0] count;
    logic [TimeWidth-1:0]  time_in_range;
    logic [ValueWidth-1:0] min_value;
    logic [ValueWidth-1:0] max_value;
  } entry_t;

  localparam int unsigned EntryWidth = $bits(entry_t);
  localparam int unsigned CompareSegment = 8;
  localparam int unsigned CompareSegments = ValueWidth / CompareSegment;

  // segment compares side by side, so no full-width borrow follows the ram's row select
  function automatic logic key_less(input logic [ValueWidth-1:0] a, input logic [ValueWidth-1:0] b);
    logic less;

    less = 1'b0;
    for (int unsigned k = 0; k < CompareSegments; k++) begin
      if (a[CompareSegment*k+:CompareSegment] != b[CompareSegment*k+:CompareSegment]) begin
        less = a[CompareSegment*k+:CompareSegment] < b[CompareSegment*k+:CompareSegment];
      end
    end
    return less;
  endfunction

  logic value_int_q;

  // table and written bits
  logic [Depth-1:0] written_q;
  logic table_read;
  logic [IndexWidth-1:0] read_bucket;
  logic [EntryWidth-1:0] ram_rdata;
  entry_t table_entry;
  logic read_written_q;

  // read stage
  logic match_fold;
  logic match_write;

  // fold stage
  logic fold_valid_q;
  bucket_partial_t fold_part_q;
  logic fold_from_write_q;
  logic fold_from_last_q;
  entry_t old_entry;
  logic old_written;
  logic [CountWidth-1:0] count_sum;
  logic [TimeWidth-1:0] time_sum;
  logic [ValueWidth-1:0] part_min_key;
  logic [ValueWidth-1:0] part_max_key;
  logic [ValueWidth-1:0] old_min_key;
  logic [ValueWidth-1:0] old_max_key;
  logic lower;
  logic higher;
  entry_t fold_entry;

  // write stage, and the entry written a cycle before
  logic write_valid_q;
  logic [IndexWidth-1:0] write_bucket_q;
  entry_t write_entry_q;
  logic last_valid_q;
  logic [IndexWidth-1:0] last_bucket_q;
  entry_t last_entry_q;

  // write-out
  logic [BucketCountWidth-1:0] out_left_q;
  logic [IndexWidth-1:0] out_bucket_q;
  logic out_read;
  logic out_read_q;
  logic out_push_ready;
  logic [OutLevelWidth-1:0] out_level;
  entry_t out_push_entry;
  entry_t out_head;

  assign read_bucket = part_valid_i ? part_i.bucket : out_bucket_q;
  assign table_read  = part_valid_i || out_read;

  mcs_ram_1r1w #(
    .Width(EntryWidth),
    .Depth(Depth)
  ) u_ram (
    .clk_i  (clk_i),
    .we_i   (write_valid_q),
    .waddr_i(write_bucket_q),
    .wdata_i(write_entry_q),
    .re_i   (table_read),
    .raddr_i(read_bucket),
    .rdata_o(ram_rdata)
  );

  assign table_entry = entry_t'(ram_rdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_int_q <= 1'b0;
    end else if (job_start_i) begin
      value_int_q <= value_int_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (job_start_i) begin
      written_q <= '0;
    end else if (write_valid_q) begin
      written_q[write_bucket_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_read) begin
      read_written_q <= written_q[read_bucket];
    end
  end

  // read stage, the younger fold stage wins when both match
  assign match_fold  = fold_valid_q && (fold_part_q.bucket == part_i.bucket);
  assign match_write = write_valid_q && (write_bucket_q == part_i.bucket);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_valid_q  <= 1'b0;
      write_valid_q <= 1'b0;
      last_valid_q  <= 1'b0;
    end else if (job_start_i) begin
      fold_valid_q  <= 1'b0;
      write_valid_q <= 1'b0;
      last_valid_q  <= 1'b0;
    end else begin
      fold_valid_q  <= part_valid_i;
      write_valid_q <= fold_valid_q;
      last_valid_q  <= write_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (part_valid_i) begin
      fold_part_q <= part_i;
      fold_from_write_q <= match_fold;
      fold_from_last_q <= match_write && !match_fold;
    end
  end

  // fold stage
  always_comb begin
    if (fold_from_write_q) begin
      old_entry = write_entry_q;
    end else if (fold_from_last_q) begin
      old_entry = last_entry_q;
    end else begin
      old_entry = table_entry;
    end
    old_written = fold_from_write_q || fold_from_last_q || read_written_q;
  end

  mcs_carry_select #(
    .Width  (CountWidth),
    .Segment(AddSegment)
  ) u_count_add (
    .a_i  (old_entry.count),
    .b_i  (CountWidth'(fold_part_q.count)),
    .sum_o(count_sum)
  );

  mcs_carry_select #(
    .Width  (TimeWidth),
    .Segment(AddSegment)
  ) u_time_add (
    .a_i  (old_entry.time_in_range),
    .b_i  (fold_part_q.time_in_range),
    .sum_o(time_sum)
  );

  // committed blocks arrive in block order, so a tie keeps the old extreme
  assign part_min_key = value_key(value_int_q, fold_part_q.min_value);
  assign part_max_key = value_key(value_int_q, fold_part_q.max_value);
  assign old_min_key = value_key(value_int_q, old_entry.min_value);
  assign old_max_key = value_key(value_int_q, old_entry.max_value);
  assign lower = key_less(part_min_key, old_min_key);
  assign higher = key_less(old_max_key, part_max_key);

  always_comb begin
    if (old_written) begin
      fold_entry.count = count_sum;
      fold_entry.time_in_range = time_sum;
      fold_entry.min_value = lower ? fold_part_q.min_value : old_entry.min_value;
      fold_entry.max_value = higher ? fold_part_q.max_value : old_entry.max_value;
    end else begin
      fold_entry.count = CountWidth'(fold_part_q.count);
      fold_entry.time_in_range = fold_part_q.time_in_range;
      fold_entry.min_value = fold_part_q.min_value;
      fold_entry.max_value = fold_part_q.max_value;
    end
  end

  // write stage
  always_ff @(posedge clk_i) begin
    if (fold_valid_q) begin
      write_bucket_q <= fold_part_q.bucket;
      write_entry_q  <= fold_entry;
    end
    if (write_valid_q) begin
      last_bucket_q <= write_bucket_q;
      last_entry_q  <= write_entry_q;
    end
  end

  assign idle_o   = !fold_valid_q && !write_valid_q;

  // write-out, buckets read in order into a small queue ahead of the beats
  assign out_read = (out_left_q != '0) && (32'(out_level) + 32'(out_read_q) < OutDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_left_q   <= '0;
      out_bucket_q <= '0;
      out_read_q   <= 1'b0;
    end else if (job_start_i) begin
      out_left_q   <= '0;
      out_bucket_q <= '0;
      out_read_q   <= 1'b0;
    end else begin
      if (out_start_i) begin
        out_left_q   <= out_count_i;
        out_bucket_q <= '0;
      end else if (out_read) begin
        out_left_q   <= out_left_q - 1'b1;
        out_bucket_q <= out_bucket_q + 1'b1;
      end
      out_read_q <= out_read;
    end
  end

  assign out_push_entry = read_written_q ? table_entry : '0;

  mcs_fifo #(
    .data_t(entry_t),
    .Depth (OutDepth)
  ) u_out_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (job_start_i),
    .push_valid_i(out_read_q),
    .push_data_i (out_push_entry),
    .push_ready_o(out_push_ready),
    .pop_valid_o (beat_valid_o),
    .pop_data_o  (out_head),
    .pop_ready_i (beat_ready_i),
    .level_o     (out_level)
  );

  always_comb begin
    beat_o = '0;
    beat_o[0*8+:64] = 64'(out_head.count);
    beat_o[8*8+:64] = out_head.time_in_range;
    beat_o[16*8+:32] = out_head.min_value;
    beat_o[20*8+:32] = out_head.max_value;
  end

  // assertions
  no_partial_in_write_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    part_valid_i |-> out_left_q == '0 && !out_read_q && !out_start_i);

  partial_has_samples :
  assert property (@(posedge clk_i) disable iff (!rst_ni) part_valid_i |-> part_i.count != '0);

  fold_follows_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    part_valid_i |=> fold_valid_q);

  write_follows_fold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    fold_valid_q |=> write_valid_q && write_bucket_q == $past(
    fold_part_q.bucket
  ));

  written_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    write_valid_q |=> written_q[$past(
    write_bucket_q
  )]);

  forward_from_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fold_valid_q && fold_from_write_q |-> write_valid_q && write_bucket_q == fold_part_q.bucket);

  forward_from_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fold_valid_q && fold_from_last_q |->
      last_valid_q && last_bucket_q == fold_part_q.bucket &&
      !(write_valid_q && write_bucket_q == fold_part_q.bucket));

  count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fold_valid_q && old_written |-> count_sum > old_entry.count);

  one_read_user :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fold_valid_q && out_read_q));

  out_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_read_q |-> out_push_ready);

  no_write_without_partial :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i) write_valid_q |-> $past(
    part_valid_i, 2
  ));

  beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
    beat_o
  ));

endmodule
