module mcs_dir_scan
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  job_t          job_i,
  input  logic          job_start_i,
  input  logic          abort_i,
  output logic          dir_cmd_valid_o,
  output rd_cmd_t       dir_cmd_o,
  input  logic          dir_cmd_ready_i,
  input  logic          dir_data_valid_i,
  input  rd_data_t      dir_data_i,
  output logic          cand_cmd_valid_o,
  output rd_cmd_t       cand_cmd_o,
  input  logic          cand_cmd_ready_i,
  input  logic          cand_data_valid_i,
  input  rd_data_t      cand_data_i,
  output logic          cand_valid_o,
  output block_t        cand_o,
  input  logic          cand_ready_i,
  output logic          status_valid_o,
  output status_event_t status_o,
  input  logic          status_ready_i,
  output logic          done_o
);

  localparam int unsigned MapWidth = 256;
  localparam int unsigned MapWords = MaxBlocks / MapWidth;
  localparam int unsigned MapBitWidth = $clog2(MapWidth);
  localparam int unsigned MapAddrWidth = $clog2(MapWords);
  localparam int unsigned StatusDepth = 256;
  localparam int unsigned StatusLevelWidth = $clog2(StatusDepth + 1);
  localparam int unsigned CommandDepth = Cfg.read_slots;
  localparam int unsigned CommandCountWidth = $clog2(CommandDepth + 1);
  localparam int unsigned EntriesPerBurst = BurstBytes / HeaderBytes;
  localparam int unsigned EntryCountWidth = $clog2(EntriesPerBurst + 1);
  localparam int unsigned BeatCountWidth = 10;
  localparam int unsigned HalfWidth = AddrWidth / 2;

  typedef enum logic [2:0] {
    ScanIdle,
    ScanDirectory,
    ScanFlush,
    ScanLaunch,
    ScanWalk,
    ScanDone
  } scan_state_e;

  // The job fields feed deep logic in the zone map and the header checks, so the paths from
  // the front end end in this register. Only the start loads below read job_i.
  job_t job_q;

  always_ff @(posedge clk_i) begin
    if (job_start_i) begin
      job_q <= job_i;
    end
  end

  scan_state_e state_q;
  logic walk_start;
  logic walk_done;
  logic [BlockCountWidth-1:0] classified_q;
  logic flag_seen_q;
  logic [BlockCountWidth-1:0] lowest_flag_q;

  // directory commands
  logic dir_cmd_valid_q;
  rd_cmd_t dir_cmd_q;
  logic [BlockCountWidth-1:0] remaining_q;
  logic [AddrWidth-1:0] next_addr_q;
  logic next_carry_q;
  logic [HalfWidth:0] next_low_sum;
  logic [CommandCountWidth-1:0] commands_q;
  logic [BeatCountWidth-1:0] beats_q;
  logic [StatusLevelWidth-1:0] reserved_q;
  logic [StatusLevelWidth-1:0] status_level;
  logic [EntryCountWidth-1:0] to_boundary;
  logic [EntryCountWidth-1:0] cmd_entries;
  logic cmd_load;
  logic cmd_take;
  logic data_take;
  logic classify;

  assign to_boundary = EntryCountWidth'(EntriesPerBurst) - EntryCountWidth'(next_addr_q[9:6]);
  assign cmd_entries = (remaining_q < BlockCountWidth'(to_boundary))
                       ? EntryCountWidth'(remaining_q) : to_boundary;

  // room is held in the status fifo for every header that can arrive
  assign cmd_load = (state_q == ScanDirectory) && !abort_i && !dir_cmd_valid_q
                    && (remaining_q != '0) && (commands_q < CommandCountWidth'(CommandDepth))
                    && ((32'(status_level) + 32'(reserved_q) + EntriesPerBurst) <= StatusDepth);
  assign cmd_take = dir_cmd_valid_q && dir_cmd_ready_i && !abort_i;
  assign data_take = dir_data_valid_i;

  // the high half of the address takes the carry a cycle later, loads are two cycles apart
  assign next_low_sum = (HalfWidth + 1)'(next_addr_q[HalfWidth-1:0])
                      + (HalfWidth + 1)'({cmd_entries, 6'd0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_cmd_valid_q <= 1'b0;
      remaining_q <= '0;
      next_addr_q <= '0;
      next_carry_q <= 1'b0;
      commands_q <= '0;
      beats_q <= '0;
      reserved_q <= '0;
    end else if (job_start_i) begin
      dir_cmd_valid_q <= 1'b0;
      remaining_q <= job_i.block_count;
      next_addr_q <= job_i.directory_addr;
      next_carry_q <= 1'b0;
      commands_q <= '0;
      beats_q <= '0;
      reserved_q <= '0;
    end else begin
      if (abort_i) begin
        dir_cmd_valid_q <= 1'b0;
      end else if (cmd_load) begin
        dir_cmd_valid_q <= 1'b1;
        remaining_q <= remaining_q - BlockCountWidth'(cmd_entries);
      end else if (cmd_take) begin
        dir_cmd_valid_q <= 1'b0;
      end
      if (cmd_load) begin
        next_addr_q[HalfWidth-1:0] <= next_low_sum[HalfWidth-1:0];
        next_carry_q <= next_low_sum[HalfWidth];
      end else if (next_carry_q) begin
        next_addr_q[AddrWidth-1:HalfWidth] <= next_addr_q[AddrWidth-1:HalfWidth] + 1'b1;
        next_carry_q <= 1'b0;
      end
      commands_q <= commands_q + CommandCountWidth'(cmd_load)
                    - CommandCountWidth'(data_take && dir_data_i.last);
      beats_q <= beats_q + (cmd_take ? BeatCountWidth'(dir_cmd_q.beats) : '0)
                 - BeatCountWidth'(data_take);
      reserved_q <= reserved_q + (cmd_load ? StatusLevelWidth'(cmd_entries) : '0)
                    - StatusLevelWidth'(classify);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_load) begin
      dir_cmd_q <= '{addr: next_addr_q, beats: BurstBeatsWidth'({cmd_entries, 1'b0})};
    end
  end

  assign dir_cmd_valid_o = dir_cmd_valid_q && !abort_i;
  assign dir_cmd_o = dir_cmd_q;

  // entry numbering
  logic second_beat_q;
  logic [BlockIndexWidth-1:0] entry_index_q;
  logic check_beat;

  assign check_beat = data_take && (state_q == ScanDirectory) && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_beat_q <= 1'b0;
      entry_index_q <= '0;
    end else if (job_start_i) begin
      second_beat_q <= 1'b0;
      entry_index_q <= '0;
    end else if (check_beat) begin
      second_beat_q <= !second_beat_q;
      if (second_beat_q) begin
        entry_index_q <= entry_index_q + 1'b1;
      end
    end
  end

  // self-contained header checks
  logic entry_valid;
  // verilator lint_off UNUSEDSIGNAL
  // fields checked inside the header checker are not needed again here
  header_t entry_header;
  // verilator lint_on UNUSEDSIGNAL
  status_e entry_status;
  logic [AddrWidth-1:0] entry_packed_end;
  logic [AddrWidth-1:0] entry_rounded_end;
  logic [TimeWidth-1:0] entry_base_end;
  logic [BlockIndexWidth-1:0] entry_index;

  mcs_hdr_check #(
    .tag_t(logic [BlockIndexWidth-1:0])
  ) u_check (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_i            (job_q),
    .restart_i        (job_start_i),
    .beat_valid_i     (check_beat),
    .beat_data_i      (dir_data_i.data),
    .beat_error_i     (dir_data_i.error),
    .beat_tag_i       (entry_index_q),
    .out_valid_o      (entry_valid),
    .out_header_o     (entry_header),
    .out_status_o     (entry_status),
    // verilator lint_off PINCONNECTEMPTY
    // the status already carries the read error and the crc result
    .out_read_error_o (),
    .out_crc_ok_o     (),
    .out_state_o      (),
    // verilator lint_on PINCONNECTEMPTY
    .out_packed_end_o (entry_packed_end),
    .out_rounded_end_o(entry_rounded_end),
    .out_base_end_o   (entry_base_end),
    .out_tag_o        (entry_index)
  );

  // neighbour compares against the nearest header-valid block
  typedef struct packed {
    logic [ValueWidth-1:0] min_value;
    logic [ValueWidth-1:0] max_value;
    logic [QualityWidth-1:0] quality_low;
    logic [QualityWidth-1:0] quality_high;
    logic [TimeWidth-1:0] base_time;
  } zone_fields_t;

  logic entry_header_valid;
  logic last_valid_present_q;
  logic [TimeWidth-1:0] last_valid_base_q;
  logic [AddrWidth-1:0] last_valid_end_q;
  logic previous_header_valid_q;
  logic [BlockIndexWidth-1:0] last_valid_index_q;
  logic [TimeWidth-1:0] previous_base_q;
  logic [AddrWidth-1:0] previous_end_q;
  logic entry_take;

  assign entry_header_valid = entry_status == StatusNone;
  assign entry_take = entry_valid && (state_q == ScanDirectory) && !abort_i;

  logic neighbour_valid_q;
  logic [BlockIndexWidth-1:0] neighbour_index_q;
  status_e neighbour_status_q;
  logic neighbour_header_valid_q;
  logic neighbour_order_fail_q;
  logic neighbour_layout_fail_q;
  logic neighbour_above_previous_q;
  logic [TimeWidth-1:0] neighbour_base_end_q;
  zone_fields_t neighbour_fields_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_present_q <= 1'b0;
      previous_header_valid_q <= 1'b0;
      last_valid_index_q <= '0;
      neighbour_valid_q <= 1'b0;
    end else if (job_start_i) begin
      last_valid_present_q <= 1'b0;
      previous_header_valid_q <= 1'b0;
      last_valid_index_q <= '0;
      neighbour_valid_q <= 1'b0;
    end else begin
      neighbour_valid_q <= entry_take;
      if (entry_take) begin
        previous_header_valid_q <= entry_header_valid;
        if (entry_header_valid) begin
          last_valid_present_q <= 1'b1;
          last_valid_index_q   <= entry_index;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_start_i) begin
      last_valid_end_q <= '0;
    end else if (entry_take && entry_header_valid) begin
      last_valid_end_q <= entry_rounded_end;
    end
    if (entry_take) begin
      if (entry_header_valid) begin
        last_valid_base_q <= entry_header.base_time;
      end
      previous_base_q <= entry_header.base_time;
      previous_end_q <= entry_packed_end;
      neighbour_index_q <= entry_index;
      neighbour_status_q <= entry_status;
      neighbour_header_valid_q <= entry_header_valid;
      neighbour_order_fail_q <= last_valid_present_q
                                && !(entry_header.base_time > last_valid_base_q);
      neighbour_layout_fail_q <= previous_header_valid_q
          ? (entry_header.payload_offset != previous_end_q)
          : ((entry_header.payload_offset[4:0] != '0)
             || (entry_header.payload_offset < last_valid_end_q));
      neighbour_above_previous_q <= entry_header.base_time > previous_base_q;
      neighbour_base_end_q <= entry_base_end;
      neighbour_fields_q <= '{
        min_value: entry_header.min_value,
        max_value: entry_header.max_value,
        quality_low: entry_header.quality_low,
        quality_high: entry_header.quality_high,
        base_time: entry_header.base_time
      };
    end
  end

  // a block waits for the next header, which gives its time span
  status_e neighbour_final;
  logic pending_valid_q;
  logic [BlockIndexWidth-1:0] pending_index_q;
  status_e pending_status_q;
  logic pending_header_valid_q;
  zone_fields_t pending_fields_q;
  logic pending_last_q;
  logic zone_in_valid;
  logic zone_next_valid;

  always_comb begin
    if (neighbour_status_q != StatusNone) begin
      neighbour_final = neighbour_status_q;
    end else if (neighbour_order_fail_q) begin
      neighbour_final = StatusOrder;
    end else if (neighbour_layout_fail_q) begin
      neighbour_final = StatusLayout;
    end else begin
      neighbour_final = StatusNone;
    end
  end

  assign zone_in_valid = !abort_i && pending_valid_q
                         && ((neighbour_valid_q && (state_q == ScanDirectory)) || pending_last_q);
  assign zone_next_valid = neighbour_valid_q && neighbour_header_valid_q && !pending_last_q
                           && neighbour_above_previous_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
      pending_last_q  <= 1'b0;
    end else if (job_start_i || abort_i) begin
      pending_valid_q <= 1'b0;
      pending_last_q  <= 1'b0;
    end else begin
      if (neighbour_valid_q) begin
        pending_valid_q <= 1'b1;
        pending_last_q  <= BlockCountWidth'(neighbour_index_q) == job_q.block_count - 1'b1;
      end else if (zone_in_valid) begin
        pending_valid_q <= 1'b0;
        pending_last_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (neighbour_valid_q) begin
      pending_index_q <= neighbour_index_q;
      pending_status_q <= neighbour_final;
      pending_header_valid_q <= neighbour_header_valid_q;
      pending_fields_q <= neighbour_fields_q;
    end
  end

  // zone map
  typedef struct packed {
    logic [BlockIndexWidth-1:0] index;
    status_e status;
    logic header_valid;
  } zone_tag_t;

  zone_tag_t zone_in_tag;
  logic zone_valid;
  logic zone_pruned;
  zone_tag_t zone_tag;

  assign zone_in_tag = '{
      index: pending_index_q,
      status: pending_status_q,
      header_valid: pending_header_valid_q
    };

  mcs_zone_eval #(
    .tag_t(zone_tag_t)
  ) u_zone (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_i            (job_q),
    .in_valid_i       (zone_in_valid),
    .in_min_value_i   (pending_fields_q.min_value),
    .in_max_value_i   (pending_fields_q.max_value),
    .in_quality_low_i (pending_fields_q.quality_low),
    .in_quality_high_i(pending_fields_q.quality_high),
    .in_base_time_i   (pending_fields_q.base_time),
    .in_next_valid_i  (zone_next_valid),
    .in_next_end_i    (neighbour_base_end_q),
    .in_tag_i         (zone_in_tag),
    .out_valid_o      (zone_valid),
    .out_pruned_o     (zone_pruned),
    .out_tag_o        (zone_tag)
  );

  // classification in block order
  status_e final_status;
  logic candidate;
  logic last_block;
  logic [MapWidth-1:0] pass_gather_q;
  logic [MapWidth-1:0] mark_gather_q;
  logic [MapWidth-1:0] pass_word;
  logic [MapWidth-1:0] mark_word;
  logic [MapBitWidth-1:0] gather_bit;
  logic map_write;
  logic [MapAddrWidth-1:0] map_write_addr;
  logic map_write_q;
  logic [MapAddrWidth-1:0] map_write_addr_q;
  logic flush_write;
  logic dir_push;

  assign classify = zone_valid && (state_q == ScanDirectory) && !abort_i;
  assign candidate = (zone_tag.status == StatusNone) && !zone_pruned;
  assign final_status = (zone_tag.status == StatusNone) ? StatusPruned : zone_tag.status;
  assign last_block = BlockCountWidth'(zone_tag.index) == job_q.block_count - 1'b1;
  assign gather_bit = zone_tag.index[MapBitWidth-1:0];
  assign dir_push = classify && !candidate;

  // two bits per block: pass for a candidate or PRUNED, mark for a candidate or a header-valid
  // block that failed ORDER or LAYOUT
  always_comb begin
    pass_word = pass_gather_q;
    mark_word = mark_gather_q;
    if (classify) begin
      pass_word[gather_bit] = zone_tag.status == StatusNone;
      mark_word[gather_bit] = candidate || (zone_tag.header_valid && (zone_tag.status != StatusNone));
    end
  end

  // the flush writes the word that holds the last classified block
  assign flush_write = (state_q == ScanFlush) && (beats_q == '0)
                       && (classified_q[MapBitWidth-1:0] != '0);
  assign map_write = (classify && ((gather_bit == '1) || last_block)) || flush_write;
  assign map_write_addr = flush_write ? classified_q[BlockIndexWidth-1:MapBitWidth]
                                      : zone_tag.index[BlockIndexWidth-1:MapBitWidth];

  always_ff @(posedge clk_i) begin
    pass_gather_q <= pass_word;
    mark_gather_q <= mark_word;
    map_write_addr_q <= map_write_addr;
  end

  // the word is written a cycle later from the gather registers, which then hold it whole
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_write_q <= 1'b0;
    end else begin
      map_write_q <= map_write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      classified_q  <= '0;
      flag_seen_q   <= 1'b0;
      lowest_flag_q <= '0;
    end else if (job_start_i) begin
      classified_q  <= '0;
      flag_seen_q   <= 1'b0;
      lowest_flag_q <= '0;
    end else if (classify) begin
      classified_q <= classified_q + 1'b1;
      if (!candidate && (final_status != StatusPruned) && !flag_seen_q) begin
        flag_seen_q   <= 1'b1;
        lowest_flag_q <= BlockCountWidth'(zone_tag.index);
      end
    end
  end

  // bitmaps
  logic walk_map_read;
  logic [MapAddrWidth-1:0] walk_map_addr;
  logic [MapWidth-1:0] pass_map_rdata;
  logic [MapWidth-1:0] mark_map_rdata;

  mcs_ram_1rw #(
    .Width(MapWidth),
    .Depth(MapWords)
  ) u_pass_map (
    .clk_i  (clk_i),
    .en_i   (map_write_q || walk_map_read),
    .we_i   (map_write_q),
    .addr_i (map_write_q ? map_write_addr_q : walk_map_addr),
    .wdata_i(pass_gather_q),
    .rdata_o(pass_map_rdata)
  );

  mcs_ram_1rw #(
    .Width(MapWidth),
    .Depth(MapWords)
  ) u_mark_map (
    .clk_i  (clk_i),
    .en_i   (map_write_q || walk_map_read),
    .we_i   (map_write_q),
    .addr_i (map_write_q ? map_write_addr_q : walk_map_addr),
    .wdata_i(mark_gather_q),
    .rdata_o(mark_map_rdata)
  );

  // candidate pass and aborted events
  logic walk_status_valid;
  status_event_t walk_status;
  logic walk_status_ready;
  logic [BlockCountWidth-1:0] process_limit;
  logic [BlockCountWidth-1:0] aborted_from;

  // the walk starts a cycle after the last block so that its flag is counted
  assign walk_start = (state_q == ScanLaunch) || ((state_q == ScanFlush) && (beats_q == '0));
  assign process_limit = (state_q == ScanFlush) ? '0
                       : ((job_q.abort_on_error && flag_seen_q) ? lowest_flag_q
                                                                : job_q.block_count);
  assign aborted_from = (state_q == ScanFlush) ? classified_q : job_q.block_count;

  mcs_cand_walk #(
    .Cfg(Cfg)
  ) u_walk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .job_i          (job_q),
    .job_start_i    (job_start_i),
    .abort_i        (abort_i),
    .start_i        (walk_start),
    .process_limit_i(process_limit),
    .aborted_from_i (aborted_from),
    .last_valid_i   (last_valid_index_q),
    .map_read_o     (walk_map_read),
    .map_addr_o     (walk_map_addr),
    .pass_word_i    (pass_map_rdata),
    .mark_word_i    (mark_map_rdata),
    .cmd_valid_o    (cand_cmd_valid_o),
    .cmd_o          (cand_cmd_o),
    .cmd_ready_i    (cand_cmd_ready_i),
    .data_valid_i   (cand_data_valid_i),
    .data_i         (cand_data_i),
    .cand_valid_o   (cand_valid_o),
    .cand_o         (cand_o),
    .cand_ready_i   (cand_ready_i),
    .status_valid_o (walk_status_valid),
    .status_o       (walk_status),
    .status_ready_i (walk_status_ready),
    .done_o         (walk_done)
  );

  // status events
  logic status_push_ready;
  logic status_push_valid;
  status_event_t status_push;

  assign status_push_valid = dir_push || walk_status_valid;
  assign status_push = dir_push ?
    '{index: zone_tag.index, status: final_status, offset: '0}
    : walk_status;
  assign walk_status_ready = status_push_ready && !dir_push;

  mcs_fifo #(
    .data_t(status_event_t),
    .Depth (StatusDepth)
  ) u_status (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (job_start_i),
    .push_valid_i(status_push_valid),
    .push_data_i (status_push),
    .push_ready_o(status_push_ready),
    .pop_valid_o (status_valid_o),
    .pop_data_o  (status_o),
    .pop_ready_i (status_ready_i),
    .level_o     (status_level)
  );

  // pass sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ScanIdle;
    end else if (job_start_i) begin
      state_q <= ScanDirectory;
    end else begin
      unique case (state_q)
        ScanIdle: begin
        end

        ScanDirectory: begin
          if (abort_i) begin
            state_q <= ScanFlush;
          end else if (classify && last_block) begin
            state_q <= ScanLaunch;
          end
        end

        ScanLaunch: begin
          state_q <= ScanWalk;
        end

        ScanFlush: begin
          if (walk_start) begin
            state_q <= ScanWalk;
          end
        end

        ScanWalk: begin
          if (walk_done) begin
            state_q <= ScanDone;
          end
        end

        ScanDone: begin
        end

        default: begin
          state_q <= ScanIdle;
        end
      endcase
    end
  end

  assign done_o = (state_q == ScanDone) && (status_level == '0) && (beats_q == '0);

  // stream and bookkeeping rules
  dir_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i)
    dir_cmd_valid_o && !dir_cmd_ready_i |=> dir_cmd_valid_o && $stable(
    dir_cmd_o
  ));

  status_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    status_valid_o && !status_ready_i |=> status_valid_o && $stable(
    status_o
  ));

  dir_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dir_push |-> status_push_ready);

  classified_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    classify |-> BlockCountWidth'(zone_tag.index) == classified_q);

  commands_within_1k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dir_cmd_valid_o |-> (11'(dir_cmd_o.addr[9:0]) + 11'({dir_cmd_o.beats, 5'd0})) <= 11'd1024);

  no_dir_data_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dir_data_valid_i |-> beats_q != '0);

  map_port_shared_by_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(map_write_q && walk_map_read));

  address_carry_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_load |-> !next_carry_q);

  // the zone map's bounds settle two cycles after the job register
  job_loaded_before_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i |=> !zone_in_valid && !entry_valid ##1 !zone_in_valid ##1 !zone_in_valid);

  map_codes_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    classify |-> (pass_word[gather_bit] && mark_word[gather_bit]) == candidate);

  map_codes_header_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    classify |-> (pass_word[gather_bit] || mark_word[gather_bit]) == zone_tag.header_valid);

  last_valid_rises :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    entry_take && entry_header_valid && last_valid_present_q |-> entry_index > last_valid_index_q);

  no_walk_event_in_directory_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dir_push && walk_status_valid));

endmodule
