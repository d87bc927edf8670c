module mcs_cand_check
  import mcs_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  job_t                         job_i,
  input  logic                         job_start_i,
  input  logic                         abort_i,
  input  logic   [BlockIndexWidth-1:0] last_valid_i,
  input  logic                         beat_valid_i,
  input  logic   [      DataWidth-1:0] beat_data_i,
  input  logic                         beat_error_i,
  input  logic   [BlockIndexWidth-1:0] beat_index_i,
  input  logic                         beat_is_cand_i,
  input  logic                         beat_clean_i,
  output logic                         waiting_o,
  output logic                         out_valid_o,
  output block_t                       out_block_o
);

  typedef struct packed {
    logic [BlockIndexWidth-1:0] index;
    logic is_cand;
    logic clean;
  } entry_tag_t;

  // header checks on the re-read entries
  logic entry_valid;
  header_t entry_header;
  status_e entry_status;
  logic entry_read_error;
  logic entry_crc_ok;
  logic [CrcWidth-1:0] entry_state;
  logic [AddrWidth-1:0] entry_packed_end;
  logic [TimeWidth-1:0] entry_base_end;
  entry_tag_t entry_tag;

  mcs_hdr_check #(
    .tag_t(entry_tag_t)
  ) u_check (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_i            (job_i),
    .restart_i        (job_start_i),
    .beat_valid_i     (beat_valid_i),
    .beat_data_i      (beat_data_i),
    .beat_error_i     (beat_error_i),
    .beat_tag_i       ('{index: beat_index_i, is_cand: beat_is_cand_i, clean: beat_clean_i}),
    .out_valid_o      (entry_valid),
    .out_header_o     (entry_header),
    .out_status_o     (entry_status),
    .out_read_error_o (entry_read_error),
    .out_crc_ok_o     (entry_crc_ok),
    .out_state_o      (entry_state),
    .out_packed_end_o (entry_packed_end),
    // verilator lint_off PINCONNECTEMPTY
    // only the packed end of the entry just before is compared here
    .out_rounded_end_o(),
    // verilator lint_on PINCONNECTEMPTY
    .out_base_end_o   (entry_base_end),
    .out_tag_o        (entry_tag)
  );

  // Previous entry of the stream and the candidate waiting for its follower. The follower is
  // the next header-valid block, which is always the next entry of the stream, and every
  // candidate below the last header-valid block has one.
  logic previous_valid_q;
  logic [BlockIndexWidth-1:0] previous_index_q;
  logic previous_clean_q;
  logic [TimeWidth-1:0] previous_base_q;
  logic [AddrWidth-1:0] previous_end_q;

  logic pending_valid_q;
  logic pending_follow_q;
  header_t pending_header_q;
  status_e pending_status_q;
  logic pending_read_error_q;
  logic [CrcWidth-1:0] pending_state_q;
  logic [BlockIndexWidth-1:0] pending_index_q;
  logic pending_neighbour_q;
  logic [TimeWidth-1:0] pending_neighbour_base_q;
  logic [AddrWidth-1:0] pending_neighbour_end_q;
  logic release_now;
  logic capture;

  assign capture = entry_valid && entry_tag.is_cand && !abort_i;
  assign release_now = pending_valid_q && (!pending_follow_q || entry_valid) && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid_q <= 1'b0;
      pending_valid_q  <= 1'b0;
    end else if (job_start_i || abort_i) begin
      previous_valid_q <= 1'b0;
      pending_valid_q  <= 1'b0;
    end else begin
      if (entry_valid) begin
        previous_valid_q <= 1'b1;
      end
      if (capture) begin
        pending_valid_q <= 1'b1;
      end else if (release_now) begin
        pending_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_valid) begin
      previous_index_q <= entry_tag.index;
      previous_clean_q <= entry_status == StatusNone;
      previous_base_q  <= entry_header.base_time;
      previous_end_q   <= entry_packed_end;
    end
    if (capture) begin
      pending_follow_q <= entry_tag.index != last_valid_i;
      pending_header_q <= entry_header;
      pending_status_q <= entry_status;
      pending_read_error_q <= entry_read_error;
      pending_state_q <= entry_state;
      pending_index_q <= entry_tag.index;
      pending_neighbour_q <= previous_valid_q && previous_clean_q
                             && (previous_index_q == entry_tag.index - 1'b1);
      pending_neighbour_base_q <= previous_base_q;
      pending_neighbour_end_q <= previous_end_q;
    end
  end

  // released candidate with its follower
  logic release_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // the whole header is carried for simplicity, its reserved fields are dropped later
  header_t release_header_q;
  // verilator lint_on UNUSEDSIGNAL
  status_e release_status_q;
  logic release_read_error_q;
  logic [CrcWidth-1:0] release_state_q;
  logic [BlockIndexWidth-1:0] release_index_q;
  logic release_neighbour_q;
  logic [TimeWidth-1:0] release_neighbour_base_q;
  logic [AddrWidth-1:0] release_neighbour_end_q;
  logic release_next_usable_q;
  logic release_next_adjacent_q;
  logic release_next_clean_q;
  logic [TimeWidth-1:0] release_next_base_q;
  logic [TimeWidth-1:0] release_next_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= release_now && !job_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_now) begin
      release_header_q <= pending_header_q;
      release_status_q <= pending_status_q;
      release_read_error_q <= pending_read_error_q;
      release_state_q <= pending_state_q;
      release_index_q <= pending_index_q;
      release_neighbour_q <= pending_neighbour_q;
      release_neighbour_base_q <= pending_neighbour_base_q;
      release_neighbour_end_q <= pending_neighbour_end_q;
      release_next_usable_q <= pending_follow_q && !entry_read_error && entry_crc_ok;
      release_next_adjacent_q <= entry_tag.index == pending_index_q + 1'b1;
      release_next_clean_q <= entry_tag.clean;
      release_next_base_q <= entry_header.base_time;
      release_next_end_q <= entry_base_end;
    end
  end

  // neighbour compares and the low half of the payload address
  localparam int unsigned HalfWidth = AddrWidth / 2;

  typedef struct packed {
    block_t block;
    logic   address_carry;
    logic   far_bound;
  } zone_tag_t;

  logic compare_valid_q;
  block_t compare_block_q;
  logic compare_carry_q;
  logic compare_far_bound_q;
  logic [TimeWidth-1:0] compare_next_end_q;
  logic compare_changed;
  logic next_above;
  logic release_trusted;
  logic [HalfWidth:0] address_low;

  assign compare_changed = (release_status_q != StatusNone)
      || (release_neighbour_q && !(release_header_q.base_time > release_neighbour_base_q))
      || (release_neighbour_q && (release_header_q.payload_offset != release_neighbour_end_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= release_valid_q && !abort_i && !job_start_i;
    end
  end

  assign next_above = release_next_usable_q && (release_next_base_q > release_header_q.base_time);

  // only block k + 1 itself can be trusted, and the last block trusts the end of the directory
  assign release_trusted = (next_above && release_next_adjacent_q && release_next_clean_q)
                         || (BlockCountWidth'(release_index_q) + 1'b1 == job_i.block_count);

  assign address_low = (HalfWidth + 1)'(job_i.window_base[HalfWidth-1:0])
                     + (HalfWidth + 1)'(release_header_q.payload_offset[HalfWidth-1:0]);

  // the payload address keeps the offset's high half until the zone map is done
  always_ff @(posedge clk_i) begin
    if (release_valid_q) begin
      compare_carry_q <= address_low[HalfWidth];
      compare_far_bound_q <= next_above && !release_next_adjacent_q;
      compare_next_end_q <= release_next_end_q;
      compare_block_q <= '{
        index: release_index_q,
        status:
        release_read_error_q
        ?
        StatusHeaderReadError
        : (
        compare_changed ? StatusHeaderChanged : StatusNone
        ),
        seq: '0,
        base_time: release_header_q.base_time,
        sample_count: release_header_q.sample_count[SampleCountWidth-1:0],
        min_value: release_header_q.min_value,
        max_value: release_header_q.max_value,
        quality_low: release_header_q.quality_low,
        quality_high: release_header_q.quality_high,
        payload_addr: {
          release_header_q.payload_offset[AddrWidth-1:HalfWidth], address_low[HalfWidth-1:0]
        },
        payload_length: release_header_q.payload_length[PayloadLengthWidth-1:0],
        block_crc: release_header_q.block_crc,
        header_state: release_state_q,
        next_valid: next_above,
        next_trusted: release_trusted,
        next_base: release_next_base_q,
        bucket_pos: '0,
        bucket_edge: '0,
        first_window: '0,
        window_count: '0
      };
    end
  end

  // still a candidate with the re-read follower
  zone_tag_t zone_in_tag;
  logic zone_valid;
  logic zone_pruned;
  zone_tag_t zone_tag;
  block_t out_block;

  assign zone_in_tag = '{
      block: compare_block_q,
      address_carry: compare_carry_q,
      far_bound: compare_far_bound_q
    };

  mcs_zone_eval #(
    .tag_t(zone_tag_t)
  ) u_zone (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_i            (job_i),
    .in_valid_i       (compare_valid_q && !abort_i),
    .in_min_value_i   (compare_block_q.min_value),
    .in_max_value_i   (compare_block_q.max_value),
    .in_quality_low_i (compare_block_q.quality_low),
    .in_quality_high_i(compare_block_q.quality_high),
    .in_base_time_i   (compare_block_q.base_time),
    .in_next_valid_i  (compare_block_q.next_valid),
    .in_next_end_i    (compare_next_end_q),
    .in_tag_i         (zone_in_tag),
    .out_valid_o      (zone_valid),
    .out_pruned_o     (zone_pruned),
    .out_tag_o        (zone_tag)
  );

  always_comb begin
    out_block = zone_tag.block;
    out_block.payload_addr[AddrWidth-1:HalfWidth] = job_i.window_base[AddrWidth-1:HalfWidth]
        + zone_tag.block.payload_addr[AddrWidth-1:HalfWidth] + HalfWidth'(zone_tag.address_carry);
    // the directory pass saw the bound of block k + 1, so only a farther one can prune
    if (zone_tag.block.status == StatusNone && zone_pruned) begin
      out_block.status = zone_tag.far_bound ? StatusPruned : StatusHeaderChanged;
    end
  end

  assign out_valid_o = zone_valid && !abort_i && !job_start_i;
  assign out_block_o = out_block;
  assign waiting_o   = pending_valid_q && pending_follow_q;

  follower_above_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    pending_valid_q && pending_follow_q && entry_valid |-> entry_tag.index > pending_index_q);

  follower_at_or_below_last_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    pending_valid_q && pending_follow_q && entry_valid |-> entry_tag.index <= last_valid_i);

  candidate_at_or_below_last_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    capture |-> entry_tag.index <= last_valid_i);

  pruned_only_by_far_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i)
    out_valid_o && out_block_o.status == StatusPruned |->
    out_block_o.next_valid && !out_block_o.next_trusted);

endmodule
