module mcs_rd_reasm
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg,
  localparam int unsigned Slots = Cfg.read_slots,
  localparam int unsigned SlotWidth = $clog2(Cfg.read_slots),
  localparam int unsigned Sources = ReadClients + 2 * Cfg.lanes,
  localparam int unsigned SourceWidth = $clog2(ReadClients + 2 * Cfg.lanes),
  localparam int unsigned Positions = 2 ** PayloadPosWidth
) (
  input  logic                                                   clk_i,
  input  logic                                                   rst_ni,
  input  logic                                                   abort_i,
  input  logic        [               31:0]                      watchdog_limit_i,
  input  logic                                                   alloc_valid_i,
  input  logic        [      SlotWidth-1:0]                      alloc_slot_i,
  input  logic        [BurstBeatsWidth-1:0]                      alloc_beats_i,
  output logic        [          Slots-1:0]                      slot_busy_o,
  input  logic                                                   push_valid_i,
  input  logic        [    SourceWidth-1:0]                      push_source_i,
  input  logic                                                   push_synthetic_i,
  input  logic        [      SlotWidth-1:0]                      push_slot_i,
  input  logic        [BurstBeatsWidth-1:0]                      push_beats_i,
  input  logic                                                   push_first_i,
  input  logic                                                   push_last_i,
  input  logic        [PayloadPosWidth-1:0]                      push_pos_i,
  input  logic                                                   push_violation_i,
  output logic        [        Sources-1:0]                      push_ready_o,
  input  logic                                                   ar_done_i,
  input  logic        [      SlotWidth-1:0]                      ar_slot_i,
  input  logic        [      Cfg.lanes-1:0][      Positions-1:0] skipped_i,
  input  logic        [      Cfg.lanes-1:0][      Positions-1:0] win_skipped_i,
  output logic        [      Cfg.lanes-1:0]                      done_o,
  output logic        [      Cfg.lanes-1:0][PayloadPosWidth-1:0] done_pos_o,
  output logic        [      Cfg.lanes-1:0]                      win_done_o,
  output logic        [      Cfg.lanes-1:0][PayloadPosWidth-1:0] win_done_pos_o,
  output logic        [      Cfg.lanes-1:0]                      mem_wait_o,
  output logic        [      Cfg.lanes-1:0]                      win_mem_wait_o,
  input  axi_r_t                                                 r_i,
  input  logic                                                   r_valid_i,
  output logic                                                   r_ready_o,
  output logic        [    ReadClients-1:0]                      data_valid_o,
  output rd_data_t    [    ReadClients-1:0]                      data_o,
  output logic                                                   drain_valid_o,
  output drain_beat_t                                            drain_o,
  output logic                                                   idle_o,
  output logic                                                   mem_timeout_o
);

  localparam int unsigned BurstBeats = BurstBytes / BeatBytes;
  localparam int unsigned BeatIndexWidth = $clog2(BurstBeats);
  localparam int unsigned BufferWords = Slots * BurstBeats;
  localparam int unsigned BufferAddrWidth = SlotWidth + BeatIndexWidth;
  localparam int unsigned ClientQueueDepth = 16;
  localparam int unsigned LaneQueueDepth = 8;
  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Drains = 2 * Cfg.lanes;
  localparam int unsigned WindowSource = ReadClients + Cfg.lanes;
  localparam int unsigned AgeWidth = 34;

  typedef logic [BurstBeatsWidth-1:0] beats_t;

  typedef struct packed {
    logic synthetic;
    logic [SlotWidth-1:0] slot;
    beats_t beats;
    logic first;
    logic last;
    logic [PayloadPosWidth-1:0] pos;
    logic violation;
  } entry_t;

  // slot table
  logic [Slots-1:0] slot_busy_q;
  logic [Slots-1:0] slot_done_q;
  logic [Slots-1:0] slot_closing_q;
  beats_t [Slots-1:0] slot_count_q;
  beats_t [Slots-1:0] slot_beats_q;
  logic [Slots-1:0] slot_issued_q;
  logic [Slots-1:0] slot_orphan_q;
  logic [Slots-1:0] orphan_free;
  logic [Slots-1:0][AgeWidth-1:0] slot_age_q;
  logic [AgeWidth-1:0] age_limit;
  logic timeout_enable;
  logic [Slots-1:0] slot_late_q;
  logic mem_timeout_q;

  // r capture and buffer write
  logic r_ready_q;
  logic r_valid_q;
  axi_r_t r_q;
  logic [SlotWidth-1:0] r_slot;
  logic [Slots-1:0] r_hit_q;
  logic [Slots-1:0] write_hit;
  logic write_en;
  logic write_final;
  logic [BufferAddrWidth-1:0] write_addr;
  logic write_q;
  logic [BufferAddrWidth-1:0] write_addr_q;
  logic [DataWidth-1:0] write_data_q;
  logic write_error_q;

  // destination queues
  logic [Sources-1:0] queue_push;
  logic [Sources-1:0] queue_valid;
  entry_t [Sources-1:0] queue_head;
  logic [Sources-1:0] queue_pop;
  logic [Sources-1:0] queue_empty;
  entry_t push_entry;

  // destination heads
  logic [Sources-1:0] head_valid_q;
  entry_t [Sources-1:0] head_q;
  beats_t [Sources-1:0] cursor_q;
  logic [Sources-1:0] final_q;
  logic [Sources-1:0] ready_q;
  logic [Sources-1:0] ready_stay;
  logic [Sources-1:0] ready_step;
  logic [Sources-1:0] ready_load;
  logic [Sources-1:0] head_skipped;
  logic [Sources-1:0] head_filler;
  logic [Sources-1:0] head_violation;
  logic [Sources-1:0] beat_request;
  logic [Sources-1:0] skip_request;

  // payload and window destinations of the lanes, payload first
  logic [Drains-1:0][Positions-1:0] drain_skipped;
  logic [Drains-1:0] skip_ready_q;
  logic [Drains-1:0] mem_wait_q;
  logic [Drains-1:0] drain_done;
  logic [Drains-1:0][PayloadPosWidth-1:0] drain_done_pos;

  // reader
  logic select_valid;
  logic [Sources-1:0] select_grant;
  logic [SourceWidth-1:0] select_index;
  logic select_synthetic;
  logic select_filler;
  logic select_violation;
  logic [SlotWidth-1:0] select_slot;
  logic select_first;
  logic select_last;
  beats_t select_cursor;
  beats_t select_beats;
  logic select_final;
  logic free_en;
  logic free_q;
  logic [SlotWidth-1:0] free_slot_q;
  logic release_en;
  logic release_q;
  logic [SlotWidth-1:0] release_slot_q;
  logic read_en;
  logic [BufferAddrWidth-1:0] read_addr;

  // output stages
  logic fetch_valid_q;
  logic fetch_read_q;
  logic [BufferAddrWidth-1:0] fetch_addr_q;
  logic [SourceWidth-1:0] fetch_source_q;
  logic [Sources-1:0] fetch_grant_q;
  logic fetch_unread_q;
  logic fetch_violation_q;
  logic fetch_start_q;
  logic fetch_first_q;
  logic fetch_final_q;
  logic fetch_last_q;
  logic stage_valid_q;
  logic [SourceWidth-1:0] stage_source_q;
  logic [Sources-1:0] stage_grant_q;
  logic stage_unread_q;
  logic stage_violation_q;
  logic stage_start_q;
  logic stage_first_q;
  logic stage_final_q;
  logic stage_last_q;
  logic [DataWidth-1:0] buffer_rdata;
  logic error_rdata;
  logic beat_error;
  logic run_error;
  logic [Sources-1:0] sticky_q;
  logic [Drains-1:0] open_q;
  logic [$clog2(Drains)-1:0] open_index;
  logic [ReadClients-1:0] out_valid_q;
  logic drain_valid_q;
  logic [DataWidth-1:0] out_data_q;
  logic out_error_q;
  logic out_final_q;
  logic [LaneIdWidth-1:0] out_lane_q;
  logic out_read_error_q;
  logic out_filler_q;
  logic out_first_q;
  logic out_last_q;
  logic out_window_q;

  // r capture, with the slot decoded on the way in to keep the id off a wide fan-out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_hit_q   <= '0;
    end else begin
      r_ready_q <= 1'b1;
      r_valid_q <= r_valid_i && r_ready_q;
      r_hit_q   <= (r_valid_i && r_ready_q) ? (Slots'(1) << r_i.id[SlotWidth-1:0]) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && r_ready_q) begin
      r_q <= r_i;
    end
  end

  assign r_ready_o = r_ready_q;
  assign r_slot = r_q.id[SlotWidth-1:0];
  assign write_hit = r_hit_q & slot_busy_q & ~slot_done_q;
  assign write_en = write_hit != '0;
  assign write_final = (write_hit & slot_closing_q) != '0;
  assign write_addr = {r_slot, slot_count_q[r_slot][BeatIndexWidth-1:0]};

  // The buffer is written one cycle after the slot table counts the beat, which keeps the slot
  // multiplexer apart from the write decoder. The reader reads a beat two cycles after its
  // count at the earliest, so the word is in place.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_en) begin
      write_addr_q  <= write_addr;
      write_data_q  <= r_q.data;
      write_error_q <= r_q.resp[1];
    end
  end

  // beat index of a slot written by the next cycle, counting this cycle's write
  function automatic logic beat_written(input beats_t count, input logic hit, input beats_t index);
    return (count > index) || (hit && (count == index));
  endfunction

  // A slot is freed one cycle after its final read. A slot whose burst was skipped is released
  // by the reader and freed once its own last beat has arrived, because the read cannot be
  // cancelled.
  assign free_en = select_valid && select_final && !select_filler;
  assign release_en = select_valid && select_final && select_filler && !select_synthetic;
  assign orphan_free = slot_orphan_q & slot_done_q;
  assign age_limit = {watchdog_limit_i, 2'b00};
  assign timeout_enable = (watchdog_limit_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= 1'b0;
      release_q <= 1'b0;
    end else begin
      free_q <= free_en;
      release_q <= release_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (free_en) begin
      free_slot_q <= select_slot;
    end
    if (release_en) begin
      release_slot_q <= select_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      slot_done_q <= '0;
      slot_closing_q <= '0;
      slot_count_q <= '0;
      slot_beats_q <= '0;
      slot_issued_q <= '0;
      slot_orphan_q <= '0;
      slot_age_q <= '0;
      slot_late_q <= '0;
      mem_timeout_q <= 1'b0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        // A zero limit would mark every issued read late, so a mark is taken only under a
        // nonzero limit. The ages keep counting and a new limit applies to them at once.
        slot_late_q[s] <= timeout_enable && slot_busy_q[s] && slot_issued_q[s] && !slot_done_q[s]
            && (slot_age_q[s] > age_limit);
        if (alloc_valid_i && (alloc_slot_i == SlotWidth'(s))) begin
          slot_busy_q[s] <= 1'b1;
          slot_done_q[s] <= 1'b0;
          slot_count_q[s] <= '0;
          slot_closing_q[s] <= (alloc_beats_i == beats_t'(1));
          slot_beats_q[s] <= alloc_beats_i;
          slot_issued_q[s] <= 1'b0;
          slot_orphan_q[s] <= 1'b0;
          slot_age_q[s] <= '0;
        end else begin
          if (ar_done_i && (ar_slot_i == SlotWidth'(s))) begin
            slot_issued_q[s] <= 1'b1;
          end
          if (write_hit[s]) begin
            slot_count_q[s]   <= slot_count_q[s] + 1'b1;
            slot_closing_q[s] <= ((slot_count_q[s] + beats_t'(2)) == slot_beats_q[s]);
            if (slot_closing_q[s]) begin
              slot_done_q[s] <= 1'b1;
            end
          end
          if ((free_q && (free_slot_q == SlotWidth'(s))) || orphan_free[s]) begin
            slot_busy_q[s]   <= 1'b0;
            slot_done_q[s]   <= 1'b0;
            slot_orphan_q[s] <= 1'b0;
          end else if (release_q && (release_slot_q == SlotWidth'(s))) begin
            slot_orphan_q[s] <= 1'b1;
          end
          // the read timeout counts from the ar handshake
          if (slot_busy_q[s] && slot_issued_q[s] && !slot_done_q[s] && (slot_age_q[s] != '1)) begin
            slot_age_q[s] <= slot_age_q[s] + 1'b1;
          end
        end
      end
      if (timeout_enable && (slot_late_q != '0)) begin
        mem_timeout_q <= 1'b1;
      end
    end
  end

  assign slot_busy_o = slot_busy_q;
  assign mem_timeout_o = mem_timeout_q;

  // destination queues, one per header client, per lane and per lane's window queue
  assign push_entry = '{
      synthetic: push_synthetic_i,
      slot: push_slot_i,
      beats: push_beats_i,
      first: push_first_i,
      last: push_last_i,
      pos: push_pos_i,
      violation: push_violation_i
    };

  assign drain_skipped = {win_skipped_i, skipped_i};

  for (genvar i = 0; i < Sources; i++) begin : g_queue
    localparam int unsigned Depth = (i < ReadClients) ? ClientQueueDepth : LaneQueueDepth;
    logic [$clog2(Depth+1)-1:0] level;

    assign queue_push[i] = push_valid_i && (push_source_i == SourceWidth'(i));

    mcs_fifo #(
      .data_t(entry_t),
      .Depth (Depth)
    ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(queue_push[i]),
      .push_data_i (push_entry),
      .push_ready_o(push_ready_o[i]),
      .pop_valid_o (queue_valid[i]),
      .pop_data_o  (queue_head[i]),
      .pop_ready_i (queue_pop[i]),
      .level_o     (level)
    );

    assign queue_empty[i] = (level == '0);

    // The head entry sits in a register with its cursor, and its ready bit is computed a
    // cycle ahead from the slot counts, so the reader's arbiter starts from flops.
    assign queue_pop[i] = queue_valid[i] && (!head_valid_q[i] || (select_grant[i] && final_q[i]));
    assign ready_stay[i] = head_q[i].synthetic || beat_written(
      slot_count_q[head_q[i].slot], write_hit[head_q[i].slot], cursor_q[i]
    );
    assign ready_step[i] = head_q[i].synthetic || beat_written(
      slot_count_q[head_q[i].slot], write_hit[head_q[i].slot], cursor_q[i] + 1'b1
    );
    assign ready_load[i] = queue_head[i].synthetic || beat_written(
      slot_count_q[queue_head[i].slot], write_hit[queue_head[i].slot], '0
    );

    // a skipped payload's or window read's beats leave as fillers without waiting for their slot
    if (i >= ReadClients) begin : g_lane
      localparam int unsigned Drain = i - ReadClients;

      assign head_skipped[i] = drain_skipped[Drain][head_q[i].pos];

      // Registered so that the position lookup stays off the reader's arbiter. A skip therefore
      // starts the fillers of a head whose beat has not arrived one cycle later.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          skip_ready_q[Drain] <= 1'b0;
        end else if (queue_pop[i]) begin
          skip_ready_q[Drain] <= drain_skipped[Drain][queue_head[i].pos];
        end else if (select_grant[i] && final_q[i]) begin
          skip_ready_q[Drain] <= 1'b0;
        end else begin
          skip_ready_q[Drain] <= head_valid_q[i] && head_skipped[i];
        end
      end

      assign skip_request[i] = skip_ready_q[Drain];

      // the lane's oldest undrained beat waits for an issued read
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          mem_wait_q[Drain] <= 1'b0;
        end else if (head_valid_q[i]) begin
          mem_wait_q[Drain] <= !head_filler[i] && slot_issued_q[head_q[i].slot]
              && (slot_count_q[head_q[i].slot] <= cursor_q[i]);
        end else begin
          mem_wait_q[Drain] <= queue_valid[i] && !queue_head[i].synthetic
              && !drain_skipped[Drain][queue_head[i].pos] && slot_issued_q[queue_head[i].slot]
              && (slot_count_q[queue_head[i].slot] == '0);
        end
      end

      assign drain_done[Drain] = select_grant[i] && final_q[i] && head_q[i].last;
      assign drain_done_pos[Drain] = head_q[i].pos;
    end else begin : g_client
      assign head_skipped[i] = 1'b0;
      assign skip_request[i] = 1'b0;
    end

    // a window read outside the join area leaves as error beats, unless its block is skipped
    assign head_filler[i] = head_q[i].synthetic || head_skipped[i];
    assign head_violation[i] = head_q[i].violation && !head_skipped[i];
    assign beat_request[i] = ready_q[i] || skip_request[i];
  end

  assign mem_wait_o = mem_wait_q[Lanes-1:0];
  assign win_mem_wait_o = mem_wait_q[Drains-1:Lanes];
  assign done_o = drain_done[Lanes-1:0];
  assign done_pos_o = drain_done_pos[Lanes-1:0];
  assign win_done_o = drain_done[Drains-1:Lanes];
  assign win_done_pos_o = drain_done_pos[Drains-1:Lanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      cursor_q <= '0;
      final_q <= '0;
      ready_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Sources; i++) begin
        if (queue_pop[i]) begin
          head_valid_q[i] <= 1'b1;
          cursor_q[i] <= '0;
          final_q[i] <= (queue_head[i].beats == beats_t'(1));
          ready_q[i] <= ready_load[i];
        end else if (select_grant[i] && final_q[i]) begin
          head_valid_q[i] <= 1'b0;
          ready_q[i] <= 1'b0;
        end else if (select_grant[i]) begin
          cursor_q[i] <= cursor_q[i] + 1'b1;
          final_q[i]  <= ((cursor_q[i] + beats_t'(2)) == head_q[i].beats);
          ready_q[i]  <= ready_step[i];
        end else begin
          ready_q[i] <= head_valid_q[i] && ready_stay[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Sources; i++) begin
      if (queue_pop[i]) begin
        head_q[i] <= queue_head[i];
      end
    end
  end

  // one beat per cycle from any destination whose next beat is in the buffer
  mcs_rd_arb #(
    .Requesters(Sources)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .request_i(beat_request),
    .advance_i(1'b1),
    .valid_o  (select_valid),
    .grant_o  (select_grant),
    .index_o  (select_index)
  );

  always_comb begin
    select_synthetic = 1'b0;
    select_filler = 1'b0;
    select_violation = 1'b0;
    select_slot = '0;
    select_first = 1'b0;
    select_last = 1'b0;
    select_cursor = '0;
    select_beats = '0;
    select_final = 1'b0;
    for (int unsigned i = 0; i < Sources; i++) begin
      if (select_grant[i]) begin
        select_synthetic = head_q[i].synthetic;
        select_filler = head_filler[i];
        select_violation = head_violation[i];
        select_slot = head_q[i].slot;
        select_first = head_q[i].first;
        select_last = head_q[i].last;
        select_cursor = cursor_q[i];
        select_beats = head_q[i].beats;
        select_final = final_q[i];
      end
    end
  end

  // buffer read, one cycle after the grant
  assign read_en   = select_valid && !select_filler;
  assign read_addr = {select_slot, select_cursor[BeatIndexWidth-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_read_q  <= 1'b0;
    end else begin
      fetch_valid_q <= select_valid;
      fetch_read_q  <= read_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_valid) begin
      fetch_addr_q <= read_addr;
      fetch_source_q <= select_index;
      fetch_grant_q <= select_grant;
      fetch_unread_q <= select_filler;
      fetch_violation_q <= select_violation;
      fetch_start_q <= (select_cursor == '0);
      fetch_first_q <= select_first && (select_cursor == '0);
      fetch_final_q <= select_final;
      fetch_last_q <= select_last && select_final;
    end
  end

  mcs_ram_1r1w #(
    .Width(DataWidth),
    .Depth(BufferWords)
  ) u_buffer (
    .clk_i  (clk_i),
    .we_i   (write_q),
    .waddr_i(write_addr_q),
    .wdata_i(write_data_q),
    .re_i   (fetch_read_q),
    .raddr_i(fetch_addr_q),
    .rdata_o(buffer_rdata)
  );

  mcs_ram_1r1w #(
    .Width(1),
    .Depth(BufferWords)
  ) u_error (
    .clk_i  (clk_i),
    .we_i   (write_q),
    .waddr_i(write_addr_q),
    .wdata_i(write_error_q),
    .re_i   (fetch_read_q),
    .raddr_i(fetch_addr_q),
    .rdata_o(error_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      stage_source_q <= fetch_source_q;
      stage_grant_q <= fetch_grant_q;
      stage_unread_q <= fetch_unread_q;
      stage_violation_q <= fetch_violation_q;
      stage_start_q <= fetch_start_q;
      stage_first_q <= fetch_first_q;
      stage_final_q <= fetch_final_q;
      stage_last_q <= fetch_last_q;
    end
  end

  // error marking
  assign beat_error = !stage_unread_q && error_rdata;
  assign run_error  = beat_error || (!stage_start_q && ((sticky_q & stage_grant_q) != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q <= '0;
      out_valid_q <= '0;
      drain_valid_q <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < Sources; i++) begin
        if (stage_valid_q && stage_grant_q[i]) begin
          sticky_q[i] <= run_error;
        end
      end
      for (int unsigned c = 0; c < ReadClients; c++) begin
        out_valid_q[c] <= stage_valid_q && (stage_source_q == SourceWidth'(c));
      end
      drain_valid_q <= stage_valid_q && (stage_source_q >= SourceWidth'(ReadClients)) && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      out_data_q <= stage_unread_q ? '0 : buffer_rdata;
      out_error_q <= beat_error || stage_unread_q;
      out_final_q <= stage_final_q;
      out_lane_q <= (stage_source_q >= SourceWidth'(WindowSource))
          ? LaneIdWidth'(stage_source_q - SourceWidth'(WindowSource))
          : LaneIdWidth'(stage_source_q - SourceWidth'(ReadClients));
      out_read_error_q <= (run_error && !stage_unread_q) || stage_violation_q;
      out_filler_q <= stage_unread_q && !stage_violation_q;
      out_first_q <= stage_first_q;
      out_last_q <= stage_last_q;
      out_window_q <= stage_source_q >= SourceWidth'(WindowSource);
    end
  end

  for (genvar c = 0; c < ReadClients; c++) begin : g_data
    assign data_o[c] = '{data: out_data_q, error: out_error_q, last: out_final_q};
  end

  assign data_valid_o = out_valid_q;
  assign drain_valid_o = drain_valid_q;
  assign drain_o = '{
      lane: out_lane_q,
      data: out_data_q,
      read_error: out_read_error_q,
      filler: out_filler_q,
      first: out_first_q,
      last: out_last_q,
      window: out_window_q
    };

  // payload and window framing on the drain, for the checks only
  assign open_index = out_window_q ? $clog2(
    Drains
  )'(Lanes + 32'(out_lane_q)) : $clog2(
    Drains
  )'(out_lane_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (abort_i) begin
      open_q <= '0;
    end else if (drain_valid_q) begin
      open_q[open_index] <= !out_last_q;
    end
  end

  assign idle_o = (slot_busy_q == '0) && (queue_empty == '1) && (head_valid_q == '0) && !fetch_valid_q
      && !stage_valid_q && (out_valid_q == '0) && !drain_valid_q && !r_valid_q && !write_q;

  // checks
  beat_for_open_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_q |-> slot_busy_q[r_slot] && !slot_done_q[r_slot]);

  closing_matches_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_en |-> write_final == ((slot_count_q[r_slot] + 1'b1) == slot_beats_q[r_slot]));

  last_on_final_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_en |-> r_q.last == write_final);

  no_read_of_written_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_q && fetch_read_q |-> write_addr_q != fetch_addr_q);

  alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i |-> !slot_busy_q[alloc_slot_i]);

  alloc_beats_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i |-> alloc_beats_i != '0 && alloc_beats_i <= beats_t'(BurstBeats));

  free_done_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_en |-> slot_done_q[select_slot]);

  // a slot is freed once, by its final read or after its release by a skip, never both
  free_busy_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_q |-> slot_busy_q[free_slot_q] && slot_done_q[free_slot_q]
        && !slot_orphan_q[free_slot_q]);

  release_busy_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_q |-> slot_busy_q[release_slot_q] && !slot_orphan_q[release_slot_q]
        && !(free_q && (free_slot_q == release_slot_q)));

  orphan_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_orphan_q & ~slot_busy_q) == '0);

  skipped_slot_not_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_en |-> !slot_orphan_q[select_slot] && !(release_q && (release_slot_q == select_slot)));

  one_first_per_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    drain_valid_o && drain_o.first |-> !open_q[open_index]);

  one_last_per_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    drain_valid_o && drain_o.last |-> open_q[open_index] || drain_o.first);

  beat_inside_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    drain_valid_o && !drain_o.first |-> open_q[open_index]);

  filler_carries_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain_valid_o && drain_o.filler |-> drain_o.data == '0 && !drain_o.read_error);

  violation_carries_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_q && stage_violation_q |-> stage_unread_q
        && (stage_source_q >= SourceWidth'(WindowSource)));

  ready_with_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ready_q & ~head_valid_q) == '0);

  // a head asks as a filler only while its payload is still skipped
  skip_request_still_skipped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (skip_request & ~(head_valid_q & head_skipped)) == '0);

  final_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    select_valid |-> select_final == (select_cursor == (select_beats - 1'b1)));

  read_written_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_en |-> slot_busy_q[select_slot]
        && (select_cursor < slot_count_q[select_slot]));

  push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_valid_i |-> push_ready_o[push_source_i]);

  push_real_to_busy_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_valid_i && !push_synthetic_i |-> slot_busy_q[push_slot_i] || alloc_valid_i);

  for (genvar l = 0; l < Drains; l++) begin : g_check
    localparam int unsigned Source = ReadClients + l;

    // fillers only for skipped payloads and windows, and no real beat once skipped
    filler_only_when_skipped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      select_grant[Source] && head_filler[Source] && !head_q[Source].violation
          |-> drain_skipped[l][head_q[Source].pos]);

    no_real_beat_when_skipped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      select_grant[Source] && drain_skipped[l][head_q[Source].pos] |-> !read_en);
  end

  one_beat_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({out_valid_q, drain_valid_q}));

  no_late_mark_when_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !timeout_enable |=> slot_late_q == '0);

endmodule
