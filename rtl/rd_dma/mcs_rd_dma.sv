module mcs_rd_dma
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  reg_cfg_t                        cfg_i,
  input  job_t                            job_i,
  input  logic                            job_start_i,
  input  logic                            abort_i,
  output axi_ax_t                         ar_o,
  output logic                            ar_valid_o,
  input  logic                            ar_ready_i,
  input  axi_r_t                          r_i,
  input  logic                            r_valid_i,
  output logic                            r_ready_o,
  input  logic          [ReadClients-1:0] cmd_valid_i,
  input  rd_cmd_t       [ReadClients-1:0] cmd_i,
  input  logic                            cmd_second_i,
  output logic          [ReadClients-1:0] cmd_ready_o,
  output logic          [ReadClients-1:0] data_valid_o,
  output rd_data_t      [ReadClients-1:0] data_o,
  input  logic          [  Cfg.lanes-1:0] pay_valid_i,
  input  payload_cmd_t  [  Cfg.lanes-1:0] pay_i,
  output logic          [  Cfg.lanes-1:0] pay_ready_o,
  input  logic          [  Cfg.lanes-1:0] line_free_i,
  input  logic          [  Cfg.lanes-1:0] skip_valid_i,
  input  payload_skip_t [  Cfg.lanes-1:0] skip_i,
  output logic          [  Cfg.lanes-1:0] mem_wait_o,
  input  logic          [  Cfg.lanes-1:0] win_valid_i,
  input  window_cmd_t   [  Cfg.lanes-1:0] win_i,
  output logic          [  Cfg.lanes-1:0] win_ready_o,
  input  logic          [  Cfg.lanes-1:0] win_line_free_i,
  input  logic          [  Cfg.lanes-1:0] win_skip_valid_i,
  input  payload_skip_t [  Cfg.lanes-1:0] win_skip_i,
  output logic          [  Cfg.lanes-1:0] win_mem_wait_o,
  output logic                            drain_valid_o,
  output drain_beat_t                     drain_o,
  output logic                            idle_o,
  output logic                            mem_timeout_o,
  output logic          [           63:0] payload_bytes_o,
  output logic          [           63:0] header_bytes_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Slots = Cfg.read_slots;
  localparam int unsigned SlotWidth = $clog2(Cfg.read_slots);
  localparam int unsigned Sources = ReadClients + 2 * Cfg.lanes;
  localparam int unsigned SourceWidth = $clog2(ReadClients + 2 * Cfg.lanes);
  localparam int unsigned WindowSource = ReadClients + Cfg.lanes;
  localparam int unsigned CreditWidth = $clog2(Cfg.lane_fifo_lines + 1);
  localparam int unsigned WindowCreditWidth = $clog2(Cfg.window_fifo_lines + 1);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BurstShift = $clog2(BurstBytes);
  localparam int unsigned BurstBeats = BurstBytes / BeatBytes;
  localparam int unsigned Positions = 2 ** PayloadPosWidth;
  localparam int unsigned ChunkWidth = 16;
  localparam int unsigned WindowChunks = AddrWidth / ChunkWidth;
  localparam int unsigned Regions = 3;
  localparam int unsigned RegionJob = 0;
  localparam int unsigned RegionJoin = 1;
  localparam int unsigned RegionJoinBeats = 2;
  localparam int unsigned WindowShift = $clog2(JoinWindowBytes);
  localparam logic [AddrWidth:0] SqRingBytes = (AddrWidth + 1)'(RingEntries * DescriptorBytes);

  typedef logic [BurstBeatsWidth-1:0] beats_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [WindowCreditWidth-1:0] window_credit_t;
  typedef logic [PayloadPosWidth-1:0] pos_t;

  // region bounds
  logic [Regions-1:0][WindowChunks-1:0][ChunkWidth:0] region_sum_q;
  logic [Regions-1:0][WindowChunks-1:0][ChunkWidth:0] region_carried_q;
  logic [Regions-1:0][AddrWidth:0] region_end;
  logic [AddrWidth:0] window_end;
  logic [AddrWidth:0] join_end;
  logic [AddrWidth:0] join_beat_end;
  logic [ChunkWidth-1:0] join_round;
  logic [AddrWidth:0] sq_end_q;

  // header commands
  logic [ReadClients-1:0] hdr_valid_q;
  rd_cmd_t [ReadClients-1:0] hdr_cmd_q;
  logic [ReadClients-1:0] hdr_inside_q;
  logic [ReadClients-1:0] hdr_synthetic;

  // payload bursts
  logic [Lanes-1:0] burst_valid;
  logic [Lanes-1:0][AddrWidth-1:0] burst_addr;
  beats_t [Lanes-1:0] burst_beats;
  logic [Lanes-1:0] burst_first;
  logic [Lanes-1:0] burst_last;
  pos_t [Lanes-1:0] burst_pos;
  logic [Lanes-1:0] burst_skipped;
  logic [Lanes-1:0] burst_grant;
  logic [Lanes-1:0] split_idle;
  credit_t [Lanes-1:0] credit_q;
  logic [Lanes-1:0] starving_q;
  logic [Lanes-1:0] lane_request;
  logic [Lanes-1:0] starving_request;
  logic [Lanes-1:0] window_request;

  // window bursts
  logic [Lanes-1:0] win_burst_valid;
  logic [Lanes-1:0][AddrWidth-1:0] win_burst_addr;
  beats_t [Lanes-1:0] win_burst_beats;
  logic [Lanes-1:0] win_burst_first;
  logic [Lanes-1:0] win_burst_last;
  logic [Lanes-1:0] win_burst_outside;
  pos_t [Lanes-1:0] win_burst_pos;
  logic [Lanes-1:0] win_burst_skipped;
  logic [Lanes-1:0] win_burst_synthetic;
  logic [Lanes-1:0] win_burst_grant;
  logic [Lanes-1:0] win_split_idle;
  window_credit_t [Lanes-1:0] win_credit_q;

  // payload skips
  logic [Lanes-1:0][Positions-1:0] skipped;
  logic [Lanes-1:0] payload_done;
  pos_t [Lanes-1:0] payload_done_pos;
  logic [Lanes-1:0][Positions-1:0] win_skipped;
  logic [Lanes-1:0] window_done;
  pos_t [Lanes-1:0] window_done_pos;

  // issue
  logic [Slots-1:0] slot_busy;
  logic slot_free;
  logic [SlotWidth-1:0] free_slot;
  logic ar_space;
  logic [Sources-1:0] push_ready;
  logic [Sources-1:0] request;
  logic header_request;
  logic [Sources-1:0] arb_request;
  logic grant_valid;
  logic [Sources-1:0] grant;
  logic [SourceWidth-1:0] grant_index;
  logic grant_synthetic;
  logic grant_header;
  logic grant_window;
  logic grant_violation;
  logic [AddrWidth-1:0] grant_addr;
  beats_t grant_beats;
  logic grant_first;
  logic grant_last;
  pos_t grant_pos;
  logic issue;
  axi_ax_t issue_ar;
  logic [1:0] ar_queue_level;
  logic count_restart;
  logic count_payload_q;
  logic count_header_q;
  beats_t count_beats_q;
  logic [63:0] payload_bytes_q;
  logic [63:0] header_bytes_q;
  logic reasm_idle;
  logic idle_q;

  // The join area is a whole number of windows, so the list's last beat may hold the area's
  // last window and 16 bytes past it. List reads are checked against the end rounded up to a
  // whole beat, which adds the odd window in the lowest chunk.
  assign join_round = ChunkWidth'(job_i.join_size[WindowShift]) << WindowShift;

  // region bounds, stable for the whole job
  // each end is registered as chunk sums with and without a carry in, and the carries pick
  // among them after the register, so no 64-bit sum follows the job start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_sum_q <= '0;
      region_carried_q <= '0;
      sq_end_q <= '0;
    end else begin
      sq_end_q <= {1'b0, cfg_i.sq_base} + SqRingBytes;
      if (job_start_i) begin
        for (int unsigned k = 0; k < WindowChunks; k++) begin
          region_sum_q[RegionJob][k] <= {1'b0, job_i.window_base[ChunkWidth*k+:ChunkWidth]}
              + {1'b0, job_i.window_size[ChunkWidth*k+:ChunkWidth]};
          region_carried_q[RegionJob][k] <= {1'b0, job_i.window_base[ChunkWidth*k+:ChunkWidth]}
              + {1'b0, job_i.window_size[ChunkWidth*k+:ChunkWidth]} + (ChunkWidth + 1)'(1);
          region_sum_q[RegionJoin][k] <= {1'b0, job_i.join_base[ChunkWidth*k+:ChunkWidth]}
              + {1'b0, job_i.join_size[ChunkWidth*k+:ChunkWidth]};
          region_carried_q[RegionJoin][k] <= {1'b0, job_i.join_base[ChunkWidth*k+:ChunkWidth]}
              + {1'b0, job_i.join_size[ChunkWidth*k+:ChunkWidth]} + (ChunkWidth + 1)'(1);
          region_sum_q[RegionJoinBeats][k] <= {1'b0, job_i.join_base[ChunkWidth*k+:ChunkWidth]}
              + {1'b0, job_i.join_size[ChunkWidth*k+:ChunkWidth]}
              + ((k == 0) ? {1'b0, join_round} : '0);
          region_carried_q[RegionJoinBeats][k] <= {1'b0, job_i.join_base[ChunkWidth*k+:ChunkWidth]}
              + {1'b0, job_i.join_size[ChunkWidth*k+:ChunkWidth]}
              + ((k == 0) ? {1'b0, join_round} : '0) + (ChunkWidth + 1)'(1);
        end
      end
    end
  end

  always_comb begin
    logic carry;

    for (int unsigned r = 0; r < Regions; r++) begin
      carry = 1'b0;
      for (int unsigned k = 0; k < WindowChunks; k++) begin
        region_end[r][ChunkWidth*k+:ChunkWidth] = carry ? region_carried_q[r][k][ChunkWidth-1:0]
                                                        : region_sum_q[r][k][ChunkWidth-1:0];
        carry = carry ? region_carried_q[r][k][ChunkWidth] : region_sum_q[r][k][ChunkWidth];
      end
      region_end[r][AddrWidth] = carry;
    end
  end

  assign window_end = region_end[RegionJob];
  assign join_end = region_end[RegionJoin];
  assign join_beat_end = region_end[RegionJoinBeats];

  // header command registers, checked on entry
  for (genvar c = 0; c < ReadClients; c++) begin : g_header
    logic [AddrWidth:0] cmd_end;
    logic in_region;

    assign cmd_end = {1'b0, cmd_i[c].addr} + ((AddrWidth + 1)'(cmd_i[c].beats) << BeatShift);

    if (c == ReadClientDescriptor) begin : g_ring
      // the b descriptor of a join job and the extension of a pattern job lie wherever their
      // validated job descriptor points
      assign in_region = cmd_second_i
          || ((cmd_i[c].addr >= cfg_i.sq_base) && (cmd_end <= sq_end_q));
    end else if (c == ReadClientWindowList) begin : g_join
      assign in_region = (cmd_i[c].addr >= job_i.join_base) && (cmd_end <= join_beat_end);
    end else begin : g_window
      assign in_region = (cmd_i[c].addr >= job_i.window_base) && (cmd_end <= window_end);
    end

    assign cmd_ready_o[c] = !hdr_valid_q[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hdr_valid_q[c] <= 1'b0;
      end else if (cmd_valid_i[c] && cmd_ready_o[c]) begin
        hdr_valid_q[c] <= 1'b1;
      end else if (grant[c]) begin
        hdr_valid_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (cmd_valid_i[c] && cmd_ready_o[c]) begin
        hdr_cmd_q[c] <= cmd_i[c];
        hdr_inside_q[c] <= in_region;
      end
    end

    // job reads are answered with error beats once the job aborts
    if (c == ReadClientDescriptor) begin : g_ring_issue
      assign hdr_synthetic[c] = !hdr_inside_q[c];
    end else begin : g_window_issue
      assign hdr_synthetic[c] = !hdr_inside_q[c] || abort_i;
    end

    assign request[c] = hdr_valid_q[c] && push_ready[c]
        && (hdr_synthetic[c] || (slot_free && ar_space));

    command_shape :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i[c] |-> cmd_i[c].beats != '0 && cmd_i[c].beats <= beats_t'(BurstBeats)
          && cmd_i[c].addr[BeatShift-1:0] == '0
          && (beats_t'(cmd_i[c].addr[BurstShift-1:BeatShift]) + cmd_i[c].beats)
             <= beats_t'(BurstBeats));
  end

  // payload splitters and credits
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    // a command per held block, so a lane short of line credit never holds the dispatcher's offer
    mcs_rd_split #(
      .QueueDepth((Cfg.lane_blocks > 1) ? Cfg.lane_blocks - 1 : 1)
    ) u_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (abort_i || job_start_i),
      .window_base_i(job_i.window_base),
      .window_end_i (window_end),
      .pay_valid_i  (pay_valid_i[l]),
      .pay_i        (pay_i[l]),
      .pay_ready_o  (pay_ready_o[l]),
      .burst_valid_o(burst_valid[l]),
      .burst_addr_o (burst_addr[l]),
      .burst_beats_o(burst_beats[l]),
      .burst_first_o(burst_first[l]),
      .burst_last_o (burst_last[l]),
      .burst_pos_o  (burst_pos[l]),
      .burst_grant_i(burst_grant[l]),
      .idle_o       (split_idle[l])
    );

    assign burst_grant[l] = grant[ReadClients+l];

    // a burst of a skipped payload is not read, but still takes credit for its fillers
    assign burst_skipped[l] = skipped[l][burst_pos[l]];

    assign request[ReadClients+l] = burst_valid[l] && !abort_i && push_ready[ReadClients+l]
        && (credit_q[l] >= credit_t'(burst_beats[l]))
        && (burst_skipped[l] || (slot_free && ar_space));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[l] <= credit_t'(Cfg.lane_fifo_lines);
      end else if (job_start_i) begin
        credit_q[l] <= credit_t'(Cfg.lane_fifo_lines);
      end else begin
        credit_q[l] <= credit_q[l] + credit_t'(line_free_i[l])
            - (burst_grant[l] ? credit_t'(burst_beats[l]) : '0);
      end
    end

    // a lane with less than one burst buffered or in flight, from the previous cycle's credit
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        starving_q[l] <= 1'b0;
      end else begin
        starving_q[l] <= credit_q[l] >= credit_t'(Cfg.lane_fifo_lines - BurstBeats);
      end
    end

    credit_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_q[l] <= credit_t'(Cfg.lane_fifo_lines));
  end

  // window splitters and credits
  for (genvar l = 0; l < Lanes; l++) begin : g_window
    mcs_rd_window #(
      .QueueDepth((Cfg.lane_blocks > 1) ? Cfg.lane_blocks - 1 : 1),
      .BurstLines(Cfg.window_fifo_lines)
    ) u_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (abort_i || job_start_i),
      .join_base_i    (job_i.join_base),
      .join_end_i     (join_end),
      .win_valid_i    (win_valid_i[l]),
      .win_i          (win_i[l]),
      .win_ready_o    (win_ready_o[l]),
      .burst_valid_o  (win_burst_valid[l]),
      .burst_addr_o   (win_burst_addr[l]),
      .burst_beats_o  (win_burst_beats[l]),
      .burst_first_o  (win_burst_first[l]),
      .burst_last_o   (win_burst_last[l]),
      .burst_outside_o(win_burst_outside[l]),
      .burst_pos_o    (win_burst_pos[l]),
      .burst_grant_i  (win_burst_grant[l]),
      .idle_o         (win_split_idle[l])
    );

    assign win_burst_grant[l] = grant[WindowSource+l];

    // bursts outside the join area and bursts of skipped blocks take credit but no read
    assign win_burst_skipped[l] = win_skipped[l][win_burst_pos[l]];
    assign win_burst_synthetic[l] = win_burst_skipped[l] || win_burst_outside[l];

    assign request[WindowSource+l] = win_burst_valid[l] && !abort_i && push_ready[WindowSource+l]
        && (win_credit_q[l] >= window_credit_t'(win_burst_beats[l]))
        && (win_burst_synthetic[l] || (slot_free && ar_space));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        win_credit_q[l] <= window_credit_t'(Cfg.window_fifo_lines);
      end else if (job_start_i) begin
        win_credit_q[l] <= window_credit_t'(Cfg.window_fifo_lines);
      end else begin
        win_credit_q[l] <= win_credit_q[l] + window_credit_t'(win_line_free_i[l])
            - (win_burst_grant[l] ? window_credit_t'(win_burst_beats[l]) : '0);
      end
    end

    window_credit_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      win_credit_q[l] <= window_credit_t'(Cfg.window_fifo_lines));
  end

  // lowest free slot
  always_comb begin
    slot_free = 1'b0;
    free_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!slot_busy[s]) begin
        slot_free = 1'b1;
        free_slot = SlotWidth'(s);
      end
    end
  end

  // header clients first, then window reads and lanes about to run dry
  // a header read left behind payload bursts would leave lanes without blocks
  assign header_request = request[ReadClients-1:0] != '0;
  assign lane_request = request[ReadClients+:Lanes];
  assign window_request = request[WindowSource+:Lanes];
  assign starving_request = lane_request & starving_q;

  always_comb begin
    if (header_request) begin
      arb_request = Sources'(request[ReadClients-1:0]);
    end else if ((starving_request != '0) || (window_request != '0)) begin
      arb_request = {window_request, starving_request, ReadClients'(0)};
    end else begin
      arb_request = request;
    end
  end

  // one grant per cycle over header clients and lanes
  mcs_rd_arb #(
    .Requesters(Sources)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .request_i(arb_request),
    .advance_i(1'b1),
    .valid_o  (grant_valid),
    .grant_o  (grant),
    .index_o  (grant_index)
  );

  always_comb begin
    grant_synthetic = 1'b0;
    grant_header = 1'b0;
    grant_window = 1'b0;
    grant_violation = 1'b0;
    grant_addr = '0;
    grant_beats = '0;
    grant_first = 1'b0;
    grant_last = 1'b0;
    grant_pos = '0;
    for (int unsigned c = 0; c < ReadClients; c++) begin
      if (grant[c]) begin
        grant_synthetic = hdr_synthetic[c];
        grant_header = 1'b1;
        grant_addr = hdr_cmd_q[c].addr;
        grant_beats = hdr_cmd_q[c].beats;
        grant_first = 1'b1;
        grant_last = 1'b1;
      end
    end
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (grant[ReadClients+l]) begin
        grant_synthetic = burst_skipped[l];
        grant_pos = burst_pos[l];
        grant_addr = burst_addr[l];
        grant_beats = burst_beats[l];
        grant_first = burst_first[l];
        grant_last = burst_last[l];
      end
    end
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (grant[WindowSource+l]) begin
        grant_synthetic = win_burst_synthetic[l];
        grant_window = 1'b1;
        grant_violation = win_burst_outside[l] && !win_burst_skipped[l];
        grant_pos = win_burst_pos[l];
        grant_addr = win_burst_addr[l];
        grant_beats = win_burst_beats[l];
        grant_first = win_burst_first[l];
        grant_last = win_burst_last[l];
      end
    end
  end

  assign issue = grant_valid && !grant_synthetic;

  assign issue_ar = '{
      id: AxiIdWidth'(free_slot),
      addr: grant_addr,
      len: 8'(grant_beats - 1'b1),
      size: Size32Bytes,
      burst: BurstIncr,
      cache: '0,
      prot: '0
    };

  // two-entry ar queue keeps ar_ready off the grant path
  mcs_fifo #(
    .data_t(axi_ax_t),
    .Depth (2)
  ) u_ar_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(issue),
    .push_data_i (issue_ar),
    .push_ready_o(ar_space),
    .pop_valid_o (ar_valid_o),
    .pop_data_o  (ar_o),
    .pop_ready_i (ar_ready_i),
    .level_o     (ar_queue_level)
  );

  mcs_rd_skip #(
    .Cfg(Cfg)
  ) u_skip (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .job_start_i  (job_start_i),
    .skip_valid_i (skip_valid_i),
    .skip_i       (skip_i),
    .extra_valid_i('0),
    .extra_i      ('0),
    .done_i       (payload_done),
    .done_pos_i   (payload_done_pos),
    .skipped_o    (skipped)
  );

  // A payload skip also completes the windows of its block, and a window skip completes only the
  // windows after the last one its block uses.
  mcs_rd_skip #(
    .Cfg(Cfg)
  ) u_window_skip (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .job_start_i  (job_start_i),
    .skip_valid_i (skip_valid_i),
    .skip_i       (skip_i),
    .extra_valid_i(win_skip_valid_i),
    .extra_i      (win_skip_i),
    .done_i       (window_done),
    .done_pos_i   (window_done_pos),
    .skipped_o    (win_skipped)
  );

  mcs_rd_reasm #(
    .Cfg(Cfg)
  ) u_reasm (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (abort_i),
    .watchdog_limit_i(cfg_i.watchdog_limit),
    .alloc_valid_i   (issue),
    .alloc_slot_i    (free_slot),
    .alloc_beats_i   (grant_beats),
    .slot_busy_o     (slot_busy),
    .push_valid_i    (grant_valid),
    .push_source_i   (grant_index),
    .push_synthetic_i(grant_synthetic),
    .push_slot_i     (free_slot),
    .push_beats_i    (grant_beats),
    .push_first_i    (grant_first),
    .push_last_i     (grant_last),
    .push_pos_i      (grant_pos),
    .push_violation_i(grant_violation),
    .push_ready_o    (push_ready),
    .ar_done_i       (ar_valid_o && ar_ready_i),
    .ar_slot_i       (ar_o.id[SlotWidth-1:0]),
    .skipped_i       (skipped),
    .win_skipped_i   (win_skipped),
    .done_o          (payload_done),
    .done_pos_o      (payload_done_pos),
    .win_done_o      (window_done),
    .win_done_pos_o  (window_done_pos),
    .mem_wait_o      (mem_wait_o),
    .win_mem_wait_o  (win_mem_wait_o),
    .r_i             (r_i),
    .r_valid_i       (r_valid_i),
    .r_ready_o       (r_ready_o),
    .data_valid_o    (data_valid_o),
    .data_o          (data_o),
    .drain_valid_o   (drain_valid_o),
    .drain_o         (drain_o),
    .idle_o          (reasm_idle),
    .mem_timeout_o   (mem_timeout_o)
  );

  // byte counters, one cycle behind the grant
  // every phase counts from zero, and the front end adds the B phase's counts to the A phase's
  assign count_restart = job_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_payload_q <= 1'b0;
      count_header_q  <= 1'b0;
      payload_bytes_q <= '0;
      header_bytes_q  <= '0;
    end else begin
      // descriptor, window list and window reads are not counted
      count_payload_q <= issue && !grant_header && !grant_window && !job_start_i;
      count_header_q  <= issue && grant_header && !grant[ReadClientDescriptor]
          && !grant[ReadClientWindowList] && !job_start_i;
      if (count_restart) begin
        payload_bytes_q <= '0;
        header_bytes_q  <= '0;
      end else begin
        if (count_payload_q) begin
          payload_bytes_q <= payload_bytes_q + (64'(count_beats_q) << BeatShift);
        end
        if (count_header_q) begin
          header_bytes_q <= header_bytes_q + (64'(count_beats_q) << BeatShift);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      count_beats_q <= grant_beats;
    end
  end

  assign payload_bytes_o = payload_bytes_q;
  assign header_bytes_o  = header_bytes_q;

  // idle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= reasm_idle && (hdr_valid_q == '0) && (split_idle == '1) && (ar_queue_level == '0)
          && (pay_valid_i == '0 || abort_i) && (win_split_idle == '1)
          && (win_valid_i == '0 || abort_i) && !grant_valid;
    end
  end

  assign idle_o = idle_q;

  // checks
  ar_within_kib :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> (9'(ar_o.addr[BurstShift-1:BeatShift]) + 9'(ar_o.len)) < 9'(BurstBeats)
        && ar_o.addr[BeatShift-1:0] == '0);

  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && (ar_o == $past(
    ar_o
  )));

  issue_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> slot_free && ar_space);

  no_issue_under_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue && abort_i |-> grant[ReadClientDescriptor]);

  r_always_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 r_ready_o);

`ifndef SYNTHESIS
  initial
    assert (Slots == (1 << AxiIdWidth) && SlotWidth == AxiIdWidth)
    else $fatal(1, "read slots must match the axi id space");
`endif

endmodule
