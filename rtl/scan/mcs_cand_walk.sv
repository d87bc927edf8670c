module mcs_cand_walk
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg,
  localparam int unsigned MapWidth = 256,
  localparam int unsigned MapBitWidth = $clog2(MapWidth),
  localparam int unsigned MapAddrWidth = BlockIndexWidth - MapBitWidth
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  job_t                                job_i,
  input  logic                                job_start_i,
  input  logic                                abort_i,
  input  logic                                start_i,
  input  logic          [BlockCountWidth-1:0] process_limit_i,
  input  logic          [BlockCountWidth-1:0] aborted_from_i,
  input  logic          [BlockIndexWidth-1:0] last_valid_i,
  output logic                                map_read_o,
  output logic          [   MapAddrWidth-1:0] map_addr_o,
  input  logic          [       MapWidth-1:0] pass_word_i,
  input  logic          [       MapWidth-1:0] mark_word_i,
  output logic                                cmd_valid_o,
  output rd_cmd_t                             cmd_o,
  input  logic                                cmd_ready_i,
  input  logic                                data_valid_i,
  input  rd_data_t                            data_i,
  output logic                                cand_valid_o,
  output block_t                              cand_o,
  input  logic                                cand_ready_i,
  output logic                                status_valid_o,
  output status_event_t                       status_o,
  input  logic                                status_ready_i,
  output logic                                done_o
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
  localparam int unsigned PrefixLevels = MapBitWidth;
  // cycles from the last beat of an entry to its checked result, with margin
  localparam int unsigned CheckDepth = 16;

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
    logic [MaskWidth-1:0] clean_mask;
  } run_t;

  typedef struct packed {
    logic [BlockIndexWidth-1:0] index;
    logic is_cand;
    logic clean;
  } entry_tag_t;

  // The dispatch and join fields of block_t are filled after the scanner, so only the re-check's
  // fields pass the output queue. This keeps the queue in flops, where a push is offered a cycle
  // later, instead of the ram form, which adds two cycles.
  typedef struct packed {
    logic [BlockIndexWidth-1:0] index;
    status_e status;
    logic [TimeWidth-1:0] base_time;
    logic [SampleCountWidth-1:0] sample_count;
    logic [ValueWidth-1:0] min_value;
    logic [ValueWidth-1:0] max_value;
    logic [QualityWidth-1:0] quality_low;
    logic [QualityWidth-1:0] quality_high;
    logic [AddrWidth-1:0] payload_addr;
    logic [PayloadLengthWidth-1:0] payload_length;
    logic [CrcWidth-1:0] block_crc;
    logic [CrcWidth-1:0] header_state;
    logic next_valid;
    logic next_trusted;
    logic [TimeWidth-1:0] next_base;
  } out_entry_t;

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

  // Isolate the lowest one, then encode it with or-trees. The ones below each bit are gathered
  // by a prefix of eight levels, because synthesis built ~bits + 1 as a ripple.
  function automatic logic [MapBitWidth-1:0] lowest_set(input logic [MapWidth-1:0] bits);
    logic [MapWidth-1:0] below;
    logic [MapWidth-1:0] lowest;
    logic [MapBitWidth-1:0] index;
    below = {bits[MapWidth-2:0], 1'b0};
    for (int unsigned level = 0; level < MapBitWidth; level++) begin
      below = below | (below << (2 ** level));
    end
    lowest = bits & ~below;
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
  logic [WordIndexWidth-1:0] follow_word_q;
  logic [MapWidth-1:0] remaining_q;
  logic [MapWidth-1:0] cand_bits_q;
  logic [MapWidth-1:0] clean_bits_q;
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
  logic [MapWidth-1:0] map_cand;
  logic [MapWidth-1:0] word_cand;
  logic [MapWidth-1:0] word_valid;
  logic [MapWidth-1:0] word_reads;
  logic [MapWidth-1:0] follow_carry;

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
    entry_take  = 1'b0;
    build_close = 1'b0;
    if (state_q == WalkScan && remaining_q != '0 && !abort_i) begin
      if (!build_valid_q || entry_appends) begin
        entry_take = 1'b1;
      end else if (close_allowed) begin
        entry_take  = 1'b1;
        build_close = 1'b1;
      end
    end else if (state_q == WalkClose && build_valid_q && !abort_i && close_allowed) begin
      build_close = 1'b1;
    end
  end

  // candidates of the word just read are cut at the walk limit, header-valid blocks only at the
  // block count, because a follower above the limit is still read
  assign map_cand   = pass_word_i & mark_word_i;
  assign word_cand  = map_cand & range_mask(word_q, '0, limit_q);
  assign word_valid = (pass_word_i | mark_word_i) & range_mask(word_q, '0, job_i.block_count);

  // The follower of a candidate is the first header-valid bit above it. A carry is generated at
  // every candidate and propagates through bits that are not header-valid, so the carries of
  // (cand | ~valid) + cand mark the followers. The carries come from a parallel prefix of eight
  // levels, because synthesis built a written add as a ripple of full adders. The prefix takes the
  // bitmap words as they arrive, so that a word still costs two cycles and the candidate stream
  // keeps the timing against the payload reads that the plain throughput was measured with.
  logic [PrefixLevels:0][MapWidth-1:0] group_generate;
  logic [PrefixLevels:0][MapWidth-1:0] group_propagate;
  logic carry_out;

  assign group_generate[0]  = word_cand;
  assign group_propagate[0] = ~word_valid;

  for (genvar level = 0; level < PrefixLevels; level++) begin : g_prefix
    localparam int unsigned Span = 2 ** level;

    assign group_generate[level+1] = group_generate[level]
        | (group_propagate[level] & {group_generate[level][MapWidth-1-Span:0], {Span{1'b0}}});
    assign group_propagate[level+1] = group_propagate[level]
        & {group_propagate[level][MapWidth-1-Span:0], {Span{1'b1}}};
  end

  assign {carry_out, follow_carry} = {
    group_generate[PrefixLevels] | (group_propagate[PrefixLevels] & {MapWidth{carry_q}}), carry_q
  };
  assign word_reads = word_cand | (word_valid & follow_carry);

  // abort walk
  logic [MapBitWidth-1:0] abort_bit;
  logic status_take;

  assign abort_bit   = lowest_set(remaining_q);
  assign status_take = status_valid_o && status_ready_i;

  // candidate pipeline state used by the walk control
  logic out_push;
  logic out_valid;
  logic out_take;
  logic pipeline_idle;
  logic pass_drained;

  assign pipeline_idle = (reserved_q == '0) && !out_valid && (beats_q == '0) && !cmd_valid_q;

  // The drain also waits for the output queue's level. Should the queue take its ram form, its
  // valid trails a push by up to two cycles after the reserve is given back.
  assign pass_drained  = pipeline_idle && (out_level == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkIdle;
      word_q <= '0;
      last_word_q <= '0;
      follow_word_q <= '0;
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
            follow_word_q <= WordIndexWidth'(last_valid_i >> MapBitWidth);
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
          cand_bits_q <= word_cand;
          clean_bits_q <= pass_word_i;
          remaining_q <= word_reads;
          carry_q <= carry_out;
          state_q <= abort_i ? WalkDrain : WalkScan;
        end

        // a candidate still looking for its follower takes the walk past the limit, up to the
        // word of the last header-valid block
        WalkScan: begin
          if (abort_i) begin
            state_q <= WalkDrain;
          end else if (remaining_q == '0) begin
            if (word_q < last_word_q || (carry_q && word_q < follow_word_q)) begin
              word_q  <= word_q + 1'b1;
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
          if ((abort_i || host_abort_q) ? (beats_q == '0) : pass_drained) begin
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
          remaining_q <= map_cand & range_mask(word_q, abort_low_q, aborted_from_q);
          state_q <= AbortEmit;
        end

        AbortEmit: begin
          if (remaining_q == '0) begin
            if (word_q < last_word_q) begin
              word_q  <= word_q + 1'b1;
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
          build_q.clean_mask[build_q.entries] <= clean_bits_q[entry_bit];
        end else begin
          build_q <= '{
            start: entry_index,
            entries: RunWidth'(1),
            cand_mask: MaskWidth'(cand_bits_q[entry_bit]),
            clean_mask: MaskWidth'(clean_bits_q[entry_bit])
          };
        end
      end else if (build_close) begin
        build_valid_q <= 1'b0;
      end
    end
  end

  // command register, the address sum is taken from the builder registers and the directory
  // halves, whose high half is kept incremented beside it
  localparam int unsigned HalfWidth = AddrWidth / 2;

  logic [HalfWidth-1:0] dir_low_q;
  logic [HalfWidth-1:0] dir_high_q;
  logic [HalfWidth-1:0] dir_high_next_q;
  logic [  HalfWidth:0] cmd_low_sum;

  always_ff @(posedge clk_i) begin
    dir_low_q <= job_i.directory_addr[HalfWidth-1:0];
    dir_high_q <= job_i.directory_addr[AddrWidth-1:HalfWidth];
    dir_high_next_q <= dir_high_q + 1'b1;
  end

  assign cmd_low_sum = (HalfWidth + 1)'(dir_low_q) + (HalfWidth + 1)'({build_q.start, 6'd0});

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
      cmd_addr_q <= {
        cmd_low_sum[HalfWidth] ? dir_high_next_q : dir_high_q, cmd_low_sum[HalfWidth-1:0]
      };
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
      clean: run_head.clean_mask[run_entry_q]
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

  // re-check of every entry read
  logic check_valid;
  logic check_waiting;
  block_t out_block;
  out_entry_t push_entry;
  out_entry_t pop_entry;

  mcs_cand_check u_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .job_i         (job_i),
    .job_start_i   (job_start_i),
    .abort_i       (abort_i),
    .last_valid_i  (last_valid_i),
    .beat_valid_i  (data_take && !abort_i),
    .beat_data_i   (data_i.data),
    .beat_error_i  (data_i.error),
    .beat_index_i  (beat_tag.index),
    .beat_is_cand_i(beat_tag.is_cand),
    .beat_clean_i  (beat_tag.clean),
    .waiting_o     (check_waiting),
    .out_valid_o   (check_valid),
    .out_block_o   (out_block)
  );

  assign out_push = check_valid;
  assign push_entry = '{
      index: out_block.index,
      status: out_block.status,
      base_time: out_block.base_time,
      sample_count: out_block.sample_count,
      min_value: out_block.min_value,
      max_value: out_block.max_value,
      quality_low: out_block.quality_low,
      quality_high: out_block.quality_high,
      payload_addr: out_block.payload_addr,
      payload_length: out_block.payload_length,
      block_crc: out_block.block_crc,
      header_state: out_block.header_state,
      next_valid: out_block.next_valid,
      next_trusted: out_block.next_trusted,
      next_base: out_block.next_base
    };

  mcs_fifo #(
    .data_t(out_entry_t),
    .Depth (OutDepth)
  ) u_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (job_start_i || abort_i),
    .push_valid_i(out_push),
    .push_data_i (push_entry),
    // verilator lint_off PINCONNECTEMPTY
    // space was reserved when the command was issued
    .push_ready_o(),
    // verilator lint_on PINCONNECTEMPTY
    .pop_valid_o (out_valid),
    .pop_data_o  (pop_entry),
    .pop_ready_i (cand_ready_i && !abort_i),
    .level_o     (out_level)
  );

  assign cand_o = '{
      index: pop_entry.index,
      status: pop_entry.status,
      seq: '0,
      base_time: pop_entry.base_time,
      sample_count: pop_entry.sample_count,
      min_value: pop_entry.min_value,
      max_value: pop_entry.max_value,
      quality_low: pop_entry.quality_low,
      quality_high: pop_entry.quality_high,
      payload_addr: pop_entry.payload_addr,
      payload_length: pop_entry.payload_length,
      block_crc: pop_entry.block_crc,
      header_state: pop_entry.header_state,
      next_valid: pop_entry.next_valid,
      next_trusted: pop_entry.next_trusted,
      next_base: pop_entry.next_base,
      bucket_pos: '0,
      bucket_edge: '0,
      first_window: '0,
      window_count: '0
    };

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
      index:
      (
      state_q == AbortTail
      ) ?
      tail_index_q[BlockIndexWidth-1:0]
      :
      BlockIndexWidth
      '(
      {word_q, abort_bit}
      ),
      status: StatusAborted,
      offset: '0
    };

  assign done_o = (state_q == WalkDone) && (beats_q == '0);

  // flow rules
  cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i)
    cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(
    cmd_o
  ));

  cand_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i)
    cand_valid_o && !cand_ready_i |=> cand_valid_o && $stable(
    cand_o
  ));

  status_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    status_valid_o && !status_ready_i |=> status_valid_o && $stable(
    status_o
  ));

  out_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(out_level) + 32'(reserved_q) <= OutDepth);

  no_candidate_left_at_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    (state_q == WalkDone) && !abort_i |-> (out_level == '0));

  later_fields_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_push |-> (out_block.seq == '0) && (out_block.bucket_pos == '0)
    && (out_block.bucket_edge == '0) && (out_block.first_window == '0)
    && (out_block.window_count == '0));

  empty_out_offers_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i)
    out_push && (out_level == '0) |=> out_valid);

  data_has_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid_i |-> run_valid);

  candidates_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    out_take |-> BlockCountWidth'(cand_o.index) >= first_unpassed_q);

  last_ends_a_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_take && data_i.last |-> run_pop);

  // followers and the walk's end
  followers_are_header_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == WalkLoad |-> (word_reads & ~word_cand & ~word_valid) == '0);

  candidates_are_header_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == WalkLoad |-> (word_cand & ~word_valid) == '0);

  follower_found_below_last_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    state_q == WalkClose |-> !carry_q || word_q >= follow_word_q);

  waiting_candidate_keeps_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i)
    check_waiting |-> reserved_q != '0);

  // once every run is issued and has returned, the follower is at most the checker's depth away
  follower_not_missing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || job_start_i)
    state_q == WalkDrain && !host_abort_q && beats_q == '0 && !cmd_valid_q && check_waiting
    |-> ##[1:CheckDepth] !check_waiting);

  runs_fit_a_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_o |-> (32'(cmd_run_q.entries) <= EntriesPerBurst) && (RunEntries < OutDepth));

  // The prefix must give the carries of the whole add. The check is kept from synthesis so that
  // its 257-bit adder is not built.
`ifndef SYNTHESIS
  logic [MapWidth-1:0] whole_addend;
  logic [  MapWidth:0] whole_sum;

  assign whole_addend = word_cand | ~word_valid;
  assign whole_sum = {1'b0, whole_addend} + {1'b0, word_cand} + (MapWidth + 1)'(carry_q);

  prefix_is_the_add :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == WalkLoad |->
    {carry_out, follow_carry} == (whole_sum ^ {1'b0, whole_addend ^ word_cand}));
`endif

endmodule
