module mcs_cand_walk
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg,
  localparam int unsigned MapWidth = 256,
  localparam int unsigned MapBitWidth = $clog2(MapWidth),
  localparam int unsigned MapAddrWidth = BlockIndexWidth - MapBitWidth
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  job_t                       job_i,
  input  logic                       job_start_i,
  input  logic                       abort_i,
  input  logic                       start_i,
  input  logic [BlockCountWidth-1:0] process_limit_i,
  input  logic [BlockCountWidth-1:0] aborted_from_i,
  output logic                       map_read_o,
  output logic [   MapAddrWidth-1:0] map_addr_o,
  input  logic [       MapWidth-1:0] cand_word_i,
  input  logic [       MapWidth-1:0] follow_word_i,
  output logic                       cmd_valid_o,
  output rd_cmd_t                    cmd_o,
  input  logic                       cmd_ready_i,
  input  logic                       data_valid_i,
  input  rd_data_t                   data_i,
  output logic                       cand_valid_o,
  output block_t                     cand_o,
  input  logic                       cand_ready_i,
  output logic                       status_valid_o,
  output status_event_t              status_o,
  input  logic                       status_ready_i,
  output logic                       done_o
);

  localparam int unsigned WordIndexWidth = MapAddrWidth + 1;
  // one short of the output depth, so that the candidate waiting on the next run always fits
  localparam int unsigned RunEntries = 7;
  localparam int unsigned RunWidth = $clog2(RunEntries + 1);
  localparam int unsigned MaskWidth = 2 ** RunWidth;
  localparam int unsigned EntriesPerBurst = BurstBytes / HeaderBytes;
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutLevelWidth = $clog2(OutDepth + 1);
  localparam int unsigned CommandDepth = Cfg.read_slots;
  localparam int unsigned CommandCountWidth = $clog2(CommandDepth + 1);
  localparam int unsigned BeatCountWidth = 10;

  typedef enum logic [3:0] {
    WalkIdle,
    WalkRead,
    WalkLoad,
    WalkScan,
    WalkClose,
    WalkDrain,
    AbortRead,
    AbortLoad,
    AbortEmit,
    AbortTail,
    WalkDone
  } walk_state_e;

  typedef struct packed {
    logic [BlockIndexWidth-1:0] start;
    logic [RunWidth-1:0] entries;
    logic [MaskWidth-1:0] cand_mask;
    logic [MaskWidth-1:0] follow_mask;
  } run_t;

  typedef struct packed {
    logic [BlockIndexWidth-1:0] index;
    logic is_cand;
    logic follow;
  } entry_tag_t;

  function automatic logic [MapWidth-1:0] range_mask(input logic [WordIndexWidth-1:0] word,
                                                     input logic [BlockCountWidth-1:0] low,
                                                     input logic [BlockCountWidth-1:0] high);
    logic [MapWidth-1:0] above_low;
    logic [MapWidth-1:0] below_high;
    if (word > low[BlockCountWidth-1:MapBitWidth]) begin
      above_low = '1;
    end else if (word == low[BlockCountWidth-1:MapBitWidth]) begin
      above_low = '1 << low[MapBitWidth-1:0];
    end else begin
      above_low = '0;
    end
    if (word < high[BlockCountWidth-1:MapBitWidth]) begin
      below_high = '1;
    end else if (word == high[BlockCountWidth-1:MapBitWidth]) begin
      below_high = ~('1 << high[MapBitWidth-1:0]);
    end else begin
      below_high = '0;
    end
    return above_low & below_high;
  endfunction

  // isolate the lowest one, then encode it with or-trees
  function automatic logic [MapBitWidth-1:0] lowest_set(input logic [MapWidth-1:0] bits);
    logic [MapWidth-1:0] lowest;
    logic [MapBitWidth-1:0] index;
    lowest = bits & (~bits + 1'b1);
    for (int unsigned j = 0; j < MapBitWidth; j++) begin
      index[j] = 1'b0;
      for (int unsigned b = 0; b < MapWidth; b++) begin
        if (((b >> j) & 1) == 1) begin
          index[j] = index[j] | lowest[b];
        end
      end
    end
    return index;
  endfunction

  walk_state_e state_q;
  logic [WordIndexWidth-1:0] word_q;
  logic [WordIndexWidth-1:0] last_word_q;
  logic [MapWidth-1:0] remaining_q;
  logic [MapWidth-1:0] cand_bits_q;
  logic [MapWidth-1:0] follow_bits_q;
  logic carry_q;
  logic host_abort_q;
  logic [BlockCountWidth-1:0] limit_q;
  logic [BlockCountWidth-1:0] aborted_from_q;
  logic [BlockCountWidth-1:0] abort_low_q;
  logic [BlockCountWidth-1:0] tail_index_q;
  logic [BlockCountWidth-1:0] first_unpassed_q;

  // run builder and command register
  logic build_valid_q;
  run_t build_q;
  logic cmd_valid_q;
  run_t cmd_run_q;
  logic [AddrWidth-1:0] cmd_addr_q;
  logic [CommandCountWidth-1:0] commands_q;
  logic [BeatCountWidth-1:0] beats_q;
  logic [OutLevelWidth-1:0] reserved_q;
  logic [OutLevelWidth-1:0] out_level;
  logic [OutLevelWidth-1:0] reserved_next;
  logic cmd_take;
  logic [RunWidth-1:0] build_cands;
  logic close_allowed;

  // scan of the current word
  logic [MapBitWidth-1:0] entry_bit;
  logic [BlockIndexWidth-1:0] entry_index;
  logic entry_contiguous;
  logic entry_on_boundary;
  logic entry_appends;
  logic entry_take;
  logic build_close;
  logic [MapWidth-1:0] word_cand;
  logic [MapWidth-1:0] word_reads;

  assign entry_bit = lowest_set(remaining_q);
  assign entry_index = BlockIndexWidth'({word_q, entry_bit});
  assign entry_contiguous = entry_index == (build_q.start + BlockIndexWidth'(build_q.entries));
  assign entry_on_boundary = (job_i.directory_addr[9:6] + entry_index[3:0]) == 4'd0;
  assign entry_appends = build_valid_q && entry_contiguous && !entry_on_boundary
                         && (build_q.entries != RunWidth'(RunEntries));

  assign cmd_take = cmd_valid_q && cmd_ready_i && !abort_i;
  assign build_cands = RunWidth'($countones(build_q.cand_mask));
  assign close_allowed = (!cmd_valid_q || cmd_take)
                         && (commands_q < CommandCountWidth'(CommandDepth - 1))
                         && ((32'(out_level) + 32'(reserved_q) + 32'(build_cands)) <= OutDepth);

  always_comb begin
    entry_take = 1'b0;
    build_close = 1'b0;
    if (state_q == WalkScan && remaining_q != '0 && !abort_i) begin
      if (!build_valid_q || entry_appends) begin
        entry_take = 1'b1;
      end else if (close_allowed) begin
        entry_take = 1'b1;
        build_close = 1'b1;
      end
    end else if (state_q == WalkClose && build_valid_q && !abort_i && close_allowed) begin
      build_close = 1'b1;
    end
  end

  // bits of the word just read, cut at the walk limit
  assign word_cand = cand_word_i & range_mask(word_q, '0, limit_q);
  assign word_reads = word_cand | {word_cand[MapWidth-2:0] & follow_word_i[MapWidth-2:0], carry_q};

  // abort walk
  logic [MapBitWidth-1:0] abort_bit;
  logic status_take;

  assign abort_bit = lowest_set(remaining_q);
  assign status_take = status_valid_o && status_ready_i;

  // candidate pipeline state used by the walk control
  logic out_push;
  logic out_valid;
  logic out_take;
  logic pipeline_idle;

  assign pipeline_idle = (reserved_q == '0) && !out_valid && (beats_q == '0) && !cmd_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkIdle;
      word_q <= '0;
      last_word_q <= '0;
      remaining_q <= '0;
      carry_q <= 1'b0;
      host_abort_q <= 1'b0;
      limit_q <= '0;
      aborted_from_q <= '0;
      abort_low_q <= '0;
      tail_index_q <= '0;
      build_valid_q <= 1'b0;
      build_q <= '0;
    end else if (job_start_i) begin
      state_q <= WalkIdle;
      host_abort_q <= 1'b0;
      build_valid_q <= 1'b0;
      carry_q <= 1'b0;
    end else begin
      unique case (state_q)
        WalkIdle: begin
          if (start_i) begin
            limit_q <= process_limit_i;
            aborted_from_q <= aborted_from_i;
            word_q <= '0;
            last_word_q <= WordIndexWidth'((process_limit_i - 1'b1) >> MapBitWidth);
            carry_q <= 1'b0;
            if (process_limit_i == '0) begin
              state_q <= WalkDrain;
            end else begin
              state_q <= WalkRead;
            end
          end
        end

        WalkRead: begin
          state_q <= abort_i ? WalkDrain : WalkLoad;
        end

        WalkLoad: begin
          remaining_q <= word_reads;
          cand_bits_q <= word_cand;
          follow_bits_q <= follow_word_i;
          carry_q <= word_cand[MapWidth-1] & follow_word_i[MapWidth-1];
          state_q <= abort_i ? WalkDrain : WalkScan;
        end

        WalkScan: begin
          if (abort_i) begin
            state_q <= WalkDrain;
          end else if (remaining_q == '0) begin
            if (word_q < last_word_q || carry_q) begin
              word_q <= word_q + 1'b1;
              state_q <= WalkRead;
            end else begin
              state_q <= WalkClose;
            end
          end
          if (entry_take) begin
            remaining_q[entry_bit] <= 1'b0;
          end
        end

        WalkClose: begin
          if (abort_i) begin
            state_q <= WalkDrain;
          end else if (!build_valid_q || build_close) begin
            state_q <= WalkDrain;
          end
        end

        WalkDrain: begin
          if (abort_i && !host_abort_q) begin
            host_abort_q <= 1'b1;
          end
          if ((abort_i || host_abort_q) ? (beats_q == '0) : pipeline_idle) begin
            abort_low_q <= (abort_i || host_abort_q) ? first_unpassed_q : limit_q;
            word_q <= WordIndexWidth'(((abort_i || host_abort_q) ? first_unpassed_q : limit_q)
                                      >> MapBitWidth);
            last_word_q <= WordIndexWidth'((aborted_from_q - 1'b1) >> MapBitWidth);
            if (((abort_i || host_abort_q) ? first_unpassed_q : limit_q) < aborted_from_q) begin
              state_q <= AbortRead;
            end else begin
              state_q <= AbortTail;
            end
            tail_index_q <= aborted_from_q;
          end
        end

        AbortRead: begin
          state_q <= AbortLoad;
        end

        AbortLoad: begin
          remaining_q <= cand_word_i & range_mask(word_q, abort_low_q, aborted_from_q);
          state_q <= AbortEmit;
        end

        AbortEmit: begin
          if (remaining_q == '0) begin
            if (word_q < last_word_q) begin
              word_q <= word_q + 1'b1;
              state_q <= AbortRead;
            end else begin
              state_q <= AbortTail;
            end
          end else if (status_take) begin
            remaining_q[abort_bit] <= 1'b0;
          end
        end

        AbortTail: begin
          if (tail_index_q >= job_i.block_count) begin
            state_q <= WalkDone;
          end else if (status_take) begin
            tail_index_q <= tail_index_q + 1'b1;
          end
        end

        WalkDone: begin
        end

        default: begin
          state_q <= WalkIdle;
        end
      endcase

      // run builder
      if (abort_i) begin
        build_valid_q <= 1'b0;
      end else if (entry_take) begin
        build_valid_q <= 1'b1;
        if (entry_appends) begin
          build_q.entries <= build_q.entries + 1'b1;
          build_q.cand_mask[build_q.entries] <= cand_bits_q[entry_bit];
          build_q.follow_mask[build_q.entries] <= follow_bits_q[entry_bit];
        end else begin
          build_q <= '{
            start: entry_index,
            entries: RunWidth'(1),
            cand_mask: MaskWidth'(cand_bits_q[entry_bit]),
            follow_mask: MaskWidth'(follow_bits_q[entry_bit])
          };
        end
      end else if (build_close) begin
        build_valid_q <= 1'b0;
      end
    end
  end

  // command register, the address sum is taken from the builder registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else if (job_start_i || abort_i) begin
      cmd_valid_q <= 1'b0;
    end else if (build_close) begin
      cmd_valid_q <= 1'b1;
    end else if (cmd_take) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (build_close) begin
      cmd_run_q <= build_q;
      cmd_addr_q <= job_i.directory_addr + {{(AddrWidth - BlockIndexWidth - 6) {1'b0}},
                                            build_q.start, 6'd0};
    end
  end

  assign cmd_valid_o = cmd_valid_q && !abort_i;
  assign cmd_o = '{addr: cmd_addr_q, beats: BurstBeatsWidth'({cmd_run_q.entries, 1'b0})};

  // runs in flight, in command order
  logic run_valid;
  run_t run_head;
  logic run_pop;
  logic second_beat_q;
  logic [RunWidth-1:0] run_entry_q;
  logic data_take;
  entry_tag_t beat_tag;

  mcs_fifo #(
    .data_t(run_t),
    .Depth (CommandDepth)
  ) u_runs (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (job_start_i),
    .push_valid_i(cmd_take),
    .push_data_i (cmd_run_q),
    // verilator lint_off PINCONNECTEMPTY
    // commands_q keeps the fifo from filling
    .push_ready_o(),
    // verilator lint_on PINCONNECTEMPTY
    .pop_valid_o (run_valid),
    .pop_data_o  (run_head),
    .pop_ready_i (run_pop),
    // verilator lint_off PINCONNECTEMPTY
    .level_o     ()
    // verilator lint_on PINCONNECTEMPTY
  );

  assign data_take = data_valid_i && run_valid;
  assign run_pop = data_take && second_beat_q && (run_entry_q == run_head.entries - 1'b1);
  assign beat_tag = '{
    index: run_head.start + BlockIndexWidth'(run_entry_q),
    is_cand: run_head.cand_mask[run_entry_q],
    follow: run_head.follow_mask[run_entry_q]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_beat_q <= 1'b0;
      run_entry_q <= '0;
      commands_q <= '0;
      beats_q <= '0;
    end else if (job_start_i) begin
      second_beat_q <= 1'b0;
      run_entry_q <= '0;
      commands_q <= '0;
      beats_q <= '0;
    end else begin
      if (data_take) begin
        second_beat_q <= !second_beat_q;
        if (second_beat_q) begin
          run_entry_q <= run_pop ? '0 : run_entry_q + 1'b1;
        end
      end
      commands_q <= commands_q + CommandCountWidth'(cmd_take) - CommandCountWidth'(run_pop);
      beats_q <= beats_q + (cmd_take ? BeatCountWidth'({cmd_run_q.entries, 1'b0}) : '0)
                 - BeatCountWidth'(data_take);
    end
  end

  // header checks on the re-read entries
  logic entry_valid;
  header_t entry_header;
  status_e entry_status;
  logic entry_read_error;
  logic entry_crc_ok;
  logic [CrcWidth-1:0] entry_state;
  logic [AddrWidth-1:0] entry_packed_end;
  entry_tag_t entry_tag;

  mcs_hdr_check #(
    .tag_t(entry_tag_t)
  ) u_check (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_i            (job_i),
    .restart_i        (job_start_i),
    .beat_valid_i     (data_take && !abort_i),
    .beat_data_i      (data_i.data),
    .beat_error_i     (data_i.error),
    .beat_tag_i       (beat_tag),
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
    .out_tag_o        (entry_tag)
  );

  // previous entry of the stream and the candidate waiting for its follower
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
      pending_valid_q <= 1'b0;
    end else if (job_start_i || abort_i) begin
      previous_valid_q <= 1'b0;
      pending_valid_q <= 1'b0;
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
      previous_base_q <= entry_header.base_time;
      previous_end_q <= entry_packed_end;
    end
    if (capture) begin
      pending_follow_q <= entry_tag.follow;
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
  logic [TimeWidth-1:0] release_next_base_q;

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
      release_next_base_q <= entry_header.base_time;
    end
  end

  // neighbour compares and the payload address
  logic compare_valid_q;
  block_t compare_block_q;
  logic compare_changed;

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

  always_ff @(posedge clk_i) begin
    if (release_valid_q) begin
      compare_block_q <= '{
        index: release_index_q,
        status: release_read_error_q ? StatusHeaderReadError
                                     : (compare_changed ? StatusHeaderChanged : StatusNone),
        seq: '0,
        base_time: release_header_q.base_time,
        sample_count: release_header_q.sample_count[SampleCountWidth-1:0],
        min_value: release_header_q.min_value,
        max_value: release_header_q.max_value,
        quality_low: release_header_q.quality_low,
        quality_high: release_header_q.quality_high,
        payload_addr: job_i.window_base + release_header_q.payload_offset,
        payload_length: release_header_q.payload_length[PayloadLengthWidth-1:0],
        block_crc: release_header_q.block_crc,
        header_state: release_state_q,
        next_valid: release_next_usable_q
                    && (release_next_base_q > release_header_q.base_time),
        next_base: release_next_base_q,
        start_bucket: '0,
        bucket_edge: '0
      };
    end
  end

  // still a candidate with the re-read follower
  logic zone_valid;
  logic zone_pruned;
  block_t zone_block;
  block_t out_block;

  mcs_zone_eval #(
    .tag_t(block_t)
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
    .in_next_base_i   (compare_block_q.next_base),
    .in_tag_i         (compare_block_q),
    .out_valid_o      (zone_valid),
    .out_pruned_o     (zone_pruned),
    .out_tag_o        (zone_block)
  );

  always_comb begin
    out_block = zone_block;
    if (zone_block.status == StatusNone && zone_pruned) begin
      out_block.status = StatusHeaderChanged;
    end
  end

  assign out_push = zone_valid && !abort_i && !job_start_i;

  mcs_fifo #(
    .data_t(block_t),
    .Depth (OutDepth)
  ) u_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (job_start_i || abort_i),
    .push_valid_i(out_push),
    .push_data_i (out_block),
    // verilator lint_off PINCONNECTEMPTY
    // space was reserved when the command was issued
    .push_ready_o(),
    // verilator lint_on PINCONNECTEMPTY
    .pop_valid_o (out_valid),
    .pop_data_o  (cand_o),
    .pop_ready_i (cand_ready_i && !abort_i),
    .level_o     (out_level)
  );

  assign cand_valid_o = out_valid && !abort_i;
  assign out_take = cand_valid_o && cand_ready_i;

  // space in the output fifo held for candidates in flight
  assign reserved_next = reserved_q + (build_close ? OutLevelWidth'(build_cands) : '0) - OutLevelWidth'(out_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      first_unpassed_q <= '0;
    end else if (job_start_i) begin
      reserved_q <= '0;
      first_unpassed_q <= '0;
    end else begin
      reserved_q <= abort_i ? '0 : reserved_next;
      if (out_take) begin
        first_unpassed_q <= BlockCountWidth'(cand_o.index) + 1'b1;
      end
    end
  end

  // bitmap reads and aborted events
  assign map_read_o = (state_q == WalkRead) || (state_q == AbortRead);
  assign map_addr_o = word_q[MapAddrWidth-1:0];

  assign status_valid_o = ((state_q == AbortEmit) && (remaining_q != '0))
                          || ((state_q == AbortTail) && (tail_index_q < job_i.block_count));
  assign status_o = '{
    index: (state_q == AbortTail) ? tail_index_q[BlockIndexWidth-1:0]
                                  : BlockIndexWidth'({word_q, abort_bit}),
    status: StatusAborted,
    offset: '0
  };

  assign done_o = (state_q == WalkDone) && (beats_q == '0);

  // flow rules
  cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i)
    cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o));

  cand_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i)
    cand_valid_o && !cand_ready_i |=> cand_valid_o && $stable(cand_o));

  status_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    status_valid_o && !status_ready_i |=> status_valid_o && $stable(status_o));

  out_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(out_level) + 32'(reserved_q) <= OutDepth);

  data_has_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid_i |-> run_valid);

  follower_is_next_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    pending_valid_q && pending_follow_q && entry_valid
    |-> entry_tag.index == pending_index_q + 1'b1);

  candidates_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    out_take |-> BlockCountWidth'(cand_o.index) >= first_unpassed_q);

  last_ends_a_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_take && data_i.last |-> run_pop);

  runs_fit_a_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_o |-> (32'(cmd_run_q.entries) <= EntriesPerBurst) && (RunEntries < OutDepth));

endmodule
