module mcs_wr_dma
  import mcs_pkg::*;
#(
  parameter mcs_cfg_t Cfg = DefaultCfg
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // only the structure bounds of the shared structs are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  reg_cfg_t                             cfg_i,
  input  job_t                                 job_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                 job_start_i,
  input  logic                                 abort_i,
  output axi_ax_t                              aw_o,
  output logic                                 aw_valid_o,
  input  logic                                 aw_ready_i,
  output axi_w_t                               w_o,
  output logic                                 w_valid_o,
  input  logic                                 w_ready_i,
  input  axi_b_t                               b_i,
  input  logic                                 b_valid_i,
  output logic                                 b_ready_o,
  input  logic                                 res_valid_i,
  input  result_record_t                       res_i,
  output logic                                 res_ready_o,
  input  logic                                 res_commit_i,
  input  logic                                 res_rewind_i,
  input  logic           [   WriteClients-1:1] wr_valid_i,
  input  wr_cmd_t        [   WriteClients-1:1] wr_cmd_i,
  output logic           [   WriteClients-1:1] wr_ready_o,
  output logic           [   WriteClients-1:0] ack_valid_o,
  output logic           [   WriteClients-1:0] ack_error_o,
  output logic           [BigRingPtrWidth-1:0] result_tail_o,
  output logic           [               31:0] records_written_o,
  output logic           [               31:0] records_dropped_o,
  output logic                                 write_error_o,
  output logic                                 idle_o
);

  localparam int unsigned ClientWidth = $clog2(WriteClients);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned HalfWidth = AddrWidth / 2;
  localparam int unsigned QlogShift = $clog2(QlogEntryBytes);
  localparam int unsigned BucketShift = $clog2(BucketBytes);
  localparam int unsigned TrackDepth = Cfg.write_outstanding;
  localparam int unsigned TrackLevelWidth = $clog2(Cfg.write_outstanding + 1);
  localparam logic [AddrWidth:0] CqRingBytes = (AddrWidth + 1)'(RingEntries * CompletionBytes);
  localparam bit SizesFit = (BigRingIndexWidth + QlogShift < HalfWidth)
      && (BlockCountWidth < HalfWidth) && (BucketCountWidth + BucketShift < HalfWidth - 1)
      && (CqRingBytes < (AddrWidth + 1)'(1) << HalfWidth);

  typedef logic [AddrWidth:0] bound_t;

  typedef struct packed {
    logic [ClientWidth-1:0] client;
    logic local_error;
  } track_t;

  // lowest and highest strobed byte of a beat, the whole beat when no strobe is set
  function automatic logic [BeatShift-1:0] first_byte(input logic [BeatBytes-1:0] strb);
    first_byte = '0;
    for (int i = BeatBytes - 1; i >= 0; i--) begin
      if (strb[i]) begin
        first_byte = BeatShift'(i);
      end
    end
  endfunction

  // end of a structure whose size fits the lower half, where the upper half is the base's
  // or one more, chosen by the lower carry so that no full-width sum follows the job
  function automatic bound_t short_end(input logic [AddrWidth-1:0] base,
                                       input logic [HalfWidth-1:0] size);
    logic [HalfWidth:0] low;
    logic [AddrWidth-HalfWidth:0] high;

    low  = {1'b0, base[HalfWidth-1:0]} + {1'b0, size};
    high = {1'b0, base[AddrWidth-1:HalfWidth]};
    return {low[HalfWidth] ? high + 1'b1 : high, low[HalfWidth-1:0]};
  endfunction

  function automatic logic [BeatShift-1:0] last_byte(input logic [BeatBytes-1:0] strb);
    last_byte = '1;
    if (strb != '0) begin
      for (int i = 0; i < BeatBytes; i++) begin
        if (strb[i]) begin
          last_byte = BeatShift'(i);
        end
      end
    end
  endfunction

  // structure bounds
  bound_t [WriteClients-1:1] start_q;
  bound_t [WriteClients-1:1] end_q;
  logic [HalfWidth-1:0] aggregate_size;
  logic [HalfWidth-1:0] join_low_q;
  logic join_carry_q;
  logic [AddrWidth-HalfWidth:0] join_high;

  // client registers
  logic [WriteClients-1:1] client_valid_q;
  wr_cmd_t [WriteClients-1:1] client_cmd_q;
  logic [WriteClients-1:1] client_inside_q;

  // result ring, unused in the b phase of a join
  logic ring_enable;
  logic ring_res_valid;
  logic ring_valid;
  logic [AddrWidth-1:BeatShift] ring_line;
  result_record_t ring_data;
  logic ring_inside;
  logic ring_ack;
  logic ring_idle;

  // arbitration and issue
  logic [WriteClients-1:0] request;
  logic [WriteClients-1:0] source_valid;
  logic [WriteClients-1:0] source_inside;
  logic [WriteClients-1:0] grant;
  logic [ClientWidth-1:0] grant_index;
  logic [ClientWidth-1:0] last_q;
  logic grant_valid;
  logic [AddrWidth-1:BeatShift] grant_line;
  logic [DataWidth-1:0] grant_data;
  logic [BeatBytes-1:0] grant_strb;
  logic grant_inside;
  logic issue;
  axi_ax_t issue_aw;
  axi_w_t issue_w;
  logic aw_space;
  logic w_space;
  logic [1:0] aw_level;
  logic [1:0] w_level;

  // response tracking
  logic track_space;
  logic track_valid;
  track_t track_head;
  logic track_pop;
  logic [TrackLevelWidth-1:0] track_level;
  logic ack_error;
  logic completion_head;
  logic [WriteClients-1:0] ack_valid_q;
  logic [WriteClients-1:0] ack_error_q;
  logic write_error_q;
  logic idle_q;

  // bounds, stable while a job runs
  assign join_high = {1'b0, job_i.join_base[AddrWidth-1:HalfWidth]}
      + {1'b0, job_i.join_size[AddrWidth-1:HalfWidth]} + (AddrWidth - HalfWidth + 1)'(join_carry_q);
  assign aggregate_size = HalfWidth'(AggregateBytes) + (HalfWidth'(job_i.bucket_count) << BucketShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
      end_q   <= '0;
    end else begin
      start_q[WriteClientStatus] <= {1'b0, job_i.status_addr};
      end_q[WriteClientStatus] <= short_end(job_i.status_addr, HalfWidth'(job_i.block_count));
      start_q[WriteClientQlog] <= {1'b0, cfg_i.qlog_base};
      end_q[WriteClientQlog] <= short_end(
        cfg_i.qlog_base, HalfWidth'(cfg_i.qlog_size) << QlogShift
      );
      start_q[WriteClientAggregate] <= {1'b0, job_i.aggregate_addr};
      end_q[WriteClientAggregate] <= short_end(job_i.aggregate_addr, aggregate_size);
      start_q[WriteClientCompletion] <= {1'b0, cfg_i.cq_base};
      end_q[WriteClientCompletion] <= short_end(cfg_i.cq_base, HalfWidth'(CqRingBytes));
      start_q[WriteClientWindow] <= {1'b0, job_i.join_base};
      end_q[WriteClientWindow] <= {join_high, join_low_q};
    end
  end

  // The join area may exceed the lower half, so its end is a full sum taken over two cycles. The
  // first window write comes long after the job starts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_low_q   <= '0;
      join_carry_q <= 1'b0;
    end else begin
      {join_carry_q, join_low_q} <= {1'b0, job_i.join_base[HalfWidth-1:0]}
          + {1'b0, job_i.join_size[HalfWidth-1:0]};
    end
  end

  // client registers, checked on entry
  for (genvar c = 1; c < WriteClients; c++) begin : g_client
    bound_t low;
    bound_t high;

    assign low = {1'b0, wr_cmd_i[c].addr[AddrWidth-1:BeatShift], first_byte(wr_cmd_i[c].strb)};
    assign high = {1'b0, wr_cmd_i[c].addr[AddrWidth-1:BeatShift], last_byte(wr_cmd_i[c].strb)};

    assign wr_ready_o[c] = !client_valid_q[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        client_valid_q[c] <= 1'b0;
      end else if (wr_valid_i[c] && wr_ready_o[c]) begin
        client_valid_q[c] <= 1'b1;
      end else if (grant[c]) begin
        client_valid_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_valid_i[c] && wr_ready_o[c]) begin
        client_cmd_q[c] <= wr_cmd_i[c];
        client_inside_q[c] <= (low >= start_q[c]) && (high < end_q[c]);
      end
    end

    assign source_valid[c]  = client_valid_q[c];
    assign source_inside[c] = client_inside_q[c];

    beat_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_i[c] |-> wr_cmd_i[c].addr[BeatShift-1:0] == '0);

    command_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_i[c] && !wr_ready_o[c] |=> wr_valid_i[c]);
  end

  // result ring
  assign ring_enable = !job_i.join_phase_b;
  assign ring_res_valid = res_valid_i && ring_enable;

  mcs_wr_ring #(
    .Cfg(Cfg)
  ) u_ring (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_start_i      (job_start_i),
    .abort_i          (abort_i),
    .result_line_i    (cfg_i.result_base[AddrWidth-1:BeatShift]),
    .result_size_i    (cfg_i.result_size),
    .result_head_i    (cfg_i.result_head),
    .res_valid_i      (ring_res_valid),
    .res_i            (res_i),
    .res_ready_o      (res_ready_o),
    .res_commit_i     (res_commit_i && ring_enable),
    .res_rewind_i     (res_rewind_i && ring_enable),
    .write_valid_o    (ring_valid),
    .write_line_o     (ring_line),
    .write_data_o     (ring_data),
    .write_inside_o   (ring_inside),
    .write_pop_i      (grant[WriteClientResult]),
    .ack_i            (ring_ack),
    .result_tail_o    (result_tail_o),
    .records_written_o(records_written_o),
    .records_dropped_o(records_dropped_o),
    .idle_o           (ring_idle)
  );

  assign source_valid[WriteClientResult] = ring_valid;
  assign source_inside[WriteClientResult] = ring_inside;

  // round-robin over the result port and the five clients
  assign request = source_valid & {WriteClients{track_space}}
      & (~source_inside | {WriteClients{aw_space && w_space}});

  always_comb begin
    logic found;
    grant = '0;
    grant_index = '0;
    found = 1'b0;
    for (int unsigned i = 0; i < WriteClients; i++) begin
      if (request[i] && (ClientWidth'(i) > last_q) && !found) begin
        grant[i] = 1'b1;
        grant_index = ClientWidth'(i);
        found = 1'b1;
      end
    end
    for (int unsigned i = 0; i < WriteClients; i++) begin
      if (request[i] && !found) begin
        grant[i] = 1'b1;
        grant_index = ClientWidth'(i);
        found = 1'b1;
      end
    end
  end

  assign grant_valid = |request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= ClientWidth'(WriteClients - 1);
    end else if (grant_valid) begin
      last_q <= grant_index;
    end
  end

  always_comb begin
    grant_line   = ring_line;
    grant_data   = ring_data;
    grant_strb   = '1;
    grant_inside = ring_inside;
    for (int unsigned c = 1; c < WriteClients; c++) begin
      if (grant[c]) begin
        grant_line   = client_cmd_q[c].addr[AddrWidth-1:BeatShift];
        grant_data   = client_cmd_q[c].data;
        grant_strb   = client_cmd_q[c].strb;
        grant_inside = client_inside_q[c];
      end
    end
  end

  assign issue = grant_valid && grant_inside;

  assign issue_aw = '{
      id: '0,
      addr: {grant_line, BeatShift'(0)},
      len: '0,
      size: Size32Bytes,
      burst: BurstIncr,
      cache: '0,
      prot: '0
    };

  assign issue_w = '{data: grant_data, strb: grant_strb, last: 1'b1};

  // aw and w leave independently from their own two-entry queues
  mcs_fifo #(
    .data_t(axi_ax_t),
    .Depth (2)
  ) u_aw_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(issue),
    .push_data_i (issue_aw),
    .push_ready_o(aw_space),
    .pop_valid_o (aw_valid_o),
    .pop_data_o  (aw_o),
    .pop_ready_i (aw_ready_i),
    .level_o     (aw_level)
  );

  mcs_fifo #(
    .data_t(axi_w_t),
    .Depth (2)
  ) u_w_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(issue),
    .push_data_i (issue_w),
    .push_ready_o(w_space),
    .pop_valid_o (w_valid_o),
    .pop_data_o  (w_o),
    .pop_ready_i (w_ready_i),
    .level_o     (w_level)
  );

  // writes that fail their check hold a place here too, so acks keep issue order
  mcs_fifo #(
    .data_t(track_t),
    .Depth (TrackDepth)
  ) u_track (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(grant_valid),
    .push_data_i ('{client: grant_index, local_error: !grant_inside}),
    .push_ready_o(track_space),
    .pop_valid_o (track_valid),
    .pop_data_o  (track_head),
    .pop_ready_i (track_pop),
    .level_o     (track_level)
  );

  assign b_ready_o = track_valid && !track_head.local_error;
  assign track_pop = track_valid && (track_head.local_error || b_valid_i);
  assign ack_error = track_head.local_error || b_i.resp[1];
  assign ring_ack = track_pop && (track_head.client == ClientWidth'(WriteClientResult));
  assign completion_head = (track_head.client == ClientWidth'(WriteClientCompletion));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q   <= '0;
      ack_error_q   <= '0;
      write_error_q <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < WriteClients; c++) begin
        ack_valid_q[c] <= track_pop && (track_head.client == ClientWidth'(c));
        ack_error_q[c] <= track_pop && (track_head.client == ClientWidth'(c)) && ack_error;
      end
      if (track_pop && ack_error && !completion_head) begin
        write_error_q <= 1'b1;
      end else if (job_start_i) begin
        write_error_q <= 1'b0;
      end
    end
  end

  assign ack_valid_o   = ack_valid_q;
  assign ack_error_o   = ack_error_q;
  assign write_error_o = write_error_q;

  // idle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= ring_idle && (client_valid_q == '0) && (wr_valid_i == '0) && !ring_res_valid
          && (aw_level == '0) && (w_level == '0) && (track_level == '0) && !grant_valid;
    end
  end

  assign idle_o = idle_q;

  // checks
  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o && !aw_ready_i |=> aw_valid_o);

  w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o && !w_ready_i |=> w_valid_o);

  b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> track_valid);

  b_id_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> b_i.id == '0);

  issue_inside_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> grant_inside);

  no_ring_write_in_phase_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni || job_start_i)
    job_i.join_phase_b |-> !grant[WriteClientResult]);

  outstanding_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_level <= TrackLevelWidth'(TrackDepth));

`ifndef SYNTHESIS
  initial
    assert (SizesFit)
    else $fatal(1, "structure sizes must fit the lower half of their ends");
`endif

endmodule
