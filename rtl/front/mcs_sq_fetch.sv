module mcs_sq_fetch
  import mcs_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              start_i,
  input  logic                              second_i,
  input  logic                              extension_i,
  input  logic      [        AddrWidth-1:0] base_i,
  input  logic      [   RingIndexWidth-1:0] index_i,
  input  logic      [BigRingIndexWidth-1:0] result_size_i,
  output logic                              rd_cmd_valid_o,
  output rd_cmd_t                           rd_cmd_o,
  output logic                              rd_second_o,
  input  logic                              rd_cmd_ready_i,
  input  logic                              rd_data_valid_i,
  input  rd_data_t                          rd_data_i,
  output logic                              data_done_o,
  output logic                              done_o,
  output job_code_e                         code_o,
  output job_t                              job_o,
  output logic      [                 15:0] job_id_o,
  output logic      [                 31:0] block_count_o,
  output logic                              join_o,
  output logic                              pattern_o,
  output logic      [        AddrWidth-1:0] second_addr_o,
  output logic      [        AddrWidth-1:0] join_base_o,
  output logic      [        AddrWidth-1:0] join_size_o,
  output logic      [        TimeWidth-1:0] asof_limit_o
);

  localparam int unsigned DescriptorBeats = DescriptorBytes / BeatBytes;
  localparam int unsigned BeatIndexWidth = $clog2(DescriptorBeats);
  localparam int unsigned TermBytes = 20;
  localparam int unsigned ProductBase = 'h50;
  localparam int unsigned TermBase = 'h60;
  localparam int unsigned MaxBlockCount = MaxBlocks;
  localparam int unsigned FlagJoin = 3;
  localparam int unsigned FlagPattern = 4;
  localparam int unsigned FlagReservedLow = 5;
  localparam int unsigned SecondFlagReservedLow = 2;
  localparam int unsigned WindowRecordShift = $clog2(JoinWindowBytes);
  localparam logic [7:0] KindLimit = 8'd2;
  localparam logic [7:0] KindQuality = 8'd2;
  localparam int unsigned CheckStages = 4;
  localparam int unsigned HalfWidth = AddrWidth / 2;
  localparam int unsigned DescriptorShift = $clog2(DescriptorBytes);
  localparam int unsigned SlotTop = DescriptorShift + RingIndexWidth;
  localparam int unsigned DirectorySpanWidth = 32 + $clog2(HeaderBytes);
  localparam int unsigned ExtensionBytes = 32;
  localparam int unsigned ExtensionBeats = ExtensionBytes / BeatBytes;
  localparam int unsigned ExtensionShift = $clog2(2 * ExtensionBytes);
  localparam int unsigned ExtensionMaskByte = 'h10;

  logic [1:0] address_stage_q;
  logic [AddrWidth-1:0] base_q;
  logic second_q;
  logic extension_q;
  logic [HalfWidth:0] address_low_q;
  logic cmd_valid_q;
  logic [AddrWidth-1:0] cmd_addr_q;
  logic [RingIndexWidth-1:0] index_q;
  logic [BeatIndexWidth-1:0] beat_q;
  logic receiving_q;
  logic read_error_q;
  logic [DescriptorBeats-1:0][DataWidth-1:0] raw_q;
  // reserved descriptor bytes are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic [8*DescriptorBytes-1:0] raw;
  /* verilator lint_on UNUSEDSIGNAL */

  // descriptor fields
  logic [15:0] job_id;
  logic [7:0] flags;
  logic [7:0] version;
  logic [31:0] tag;
  logic [63:0] window_base;
  logic [63:0] window_size;
  logic [63:0] directory_addr;
  logic [31:0] block_count;
  logic [15:0] bucket_count;
  logic [7:0] term_count;
  logic [7:0] product_count;
  logic [63:0] bucket_origin;
  logic [63:0] bucket_width;
  logic [AddrWidth:0] aggregate_end;
  logic [63:0] status_addr;
  logic [63:0] aggregate_addr;
  logic [63:0] second_addr;
  logic [63:0] join_base;
  logic [63:0] join_size;
  logic [MaxTerms-1:0][7:0] term_kind;
  logic [MaxTerms-1:0][63:0] term_low;
  logic [MaxTerms-1:0][63:0] term_high;
  logic [MaxProducts-1:0][MaxTerms-1:0] use_mask;
  logic [MaxProducts-1:0][MaxTerms-1:0] negate_mask;
  logic [MaxTerms-1:0] term_present;
  logic [MaxProducts-1:0] product_present;
  logic [MaxTerms-1:0] term_used;
  logic [MaxTerms-1:0] term_present_q;
  logic [MaxProducts-1:0] product_present_q;

  // pattern extension
  logic [TimeWidth-1:0] hold_min_q;
  logic [TimeWidth-1:0] recovery_wait_q;
  logic [MaxProducts-1:0] recovery_mask_q;
  logic extension_reserved_q;
  logic [MaxProducts-1:0] recovery_present;
  logic extension_error;

  // validation pipeline
  logic [CheckStages-1:0] check_q;
  logic done_q;
  logic simple_error;
  logic simple_error_q;
  logic mask_error;
  logic field_error_q;
  logic [DirectorySpanWidth-1:0] directory_span;
  logic [HalfWidth:0] window_low_q;
  logic [HalfWidth:0] directory_low_q;
  logic [AddrWidth:0] window_end_q;
  logic [AddrWidth:0] directory_end_q;
  logic [HalfWidth:0] join_low_q;
  logic [AddrWidth:0] join_end_q;
  logic window_overflow_q;
  logic join_overflow_q;
  logic below_high_q;
  logic below_equal_q;
  logic below_low_q;
  logic beyond_high_q;
  logic beyond_equal_q;
  logic beyond_low_q;
  logic descriptor_error_q;
  job_code_e code;

  // read command, its address summed in two 32-bit halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_stage_q <= '0;
      cmd_valid_q <= 1'b0;
      receiving_q <= 1'b0;
      beat_q <= '0;
      read_error_q <= 1'b0;
      second_q <= 1'b0;
      extension_q <= 1'b0;
    end else begin
      address_stage_q <= {address_stage_q[0], start_i};
      if (start_i) begin
        second_q <= second_i;
        extension_q <= extension_i;
        receiving_q <= 1'b1;
        beat_q <= '0;
        read_error_q <= 1'b0;
      end else begin
        if (address_stage_q[1]) begin
          cmd_valid_q <= 1'b1;
        end else if (rd_cmd_ready_i) begin
          cmd_valid_q <= 1'b0;
        end
        if (rd_data_valid_i) begin
          beat_q <= beat_q + 1'b1;
          read_error_q <= read_error_q || rd_data_i.error;
          if (rd_data_i.last) begin
            receiving_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      base_q  <= base_i;
      index_q <= index_i;
    end
    if (address_stage_q[0]) begin
      address_low_q <= {1'b0, base_q[HalfWidth-1:0]}
          + {1'b0, (HalfWidth - SlotTop)'(0), index_q, DescriptorShift'(0)};
    end
    if (address_stage_q[1]) begin
      cmd_addr_q <= {
        base_q[AddrWidth-1:HalfWidth] + HalfWidth'(address_low_q[HalfWidth]),
        address_low_q[HalfWidth-1:0]
      };
    end
  end

  assign rd_cmd_valid_o = cmd_valid_q;
  assign rd_cmd_o = '{
      addr: cmd_addr_q,
      beats: BurstBeatsWidth'(extension_q ? ExtensionBeats : DescriptorBeats)
    };
  assign rd_second_o = second_q || extension_q;

  // beats that returned an error are stored as zero so the completion stays deterministic
  always_ff @(posedge clk_i) begin
    if (rd_data_valid_i && !extension_q) begin
      raw_q[beat_q] <= rd_data_i.error ? '0 : rd_data_i.data;
    end
  end

  // the extension lands beside the job descriptor, which stays whole for the job fields
  always_ff @(posedge clk_i) begin
    if (rd_data_valid_i && extension_q) begin
      hold_min_q <= rd_data_i.error ? '0 : rd_data_i.data[8*'h00+:TimeWidth];
      recovery_wait_q <= rd_data_i.error ? '0 : rd_data_i.data[8*'h08+:TimeWidth];
      recovery_mask_q <= rd_data_i.error ? '0 : rd_data_i.data[8*ExtensionMaskByte+:MaxProducts];
      extension_reserved_q <= !rd_data_i.error
          && rd_data_i.data[DataWidth-1:8*(ExtensionMaskByte+1)] != '0;
    end
  end

  assign raw = raw_q;

  // field extraction
  assign job_id = raw[8*'h00+:16];
  assign flags = raw[8*'h02+:8];
  assign version = raw[8*'h03+:8];
  assign tag = raw[8*'h04+:32];
  assign window_base = raw[8*'h08+:64];
  assign window_size = raw[8*'h10+:64];
  assign directory_addr = raw[8*'h18+:64];
  assign block_count = raw[8*'h20+:32];
  assign bucket_count = raw[8*'h24+:16];
  assign term_count = raw[8*'h26+:8];
  assign product_count = raw[8*'h27+:8];
  assign bucket_origin = raw[8*'h28+:64];
  assign bucket_width = raw[8*'h30+:64];
  assign status_addr = raw[8*'h38+:64];
  assign aggregate_addr = raw[8*'h40+:64];
  assign second_addr = raw[8*'h48+:64];

  // a B descriptor holds its join area where the job descriptor holds the bucket origin and width
  assign join_base = raw[8*'h28+:64];
  assign join_size = raw[8*'h30+:64];

  for (genvar t = 0; t < MaxTerms; t++) begin : g_term
    assign term_kind[t] = raw[8*(TermBase+TermBytes*t)+:8];
    assign term_low[t] = raw[8*(TermBase+TermBytes*t+4)+:64];
    assign term_high[t] = raw[8*(TermBase+TermBytes*t+12)+:64];
    assign term_present[t] = (term_count > 8'(t));
  end

  for (genvar p = 0; p < MaxProducts; p++) begin : g_product
    assign use_mask[p] = raw[8*(ProductBase+2*p)+:8];
    assign negate_mask[p] = raw[8*(ProductBase+2*p+1)+:8];
    assign product_present[p] = (product_count > 8'(p));
  end

  // the aggregate area and its buckets must end at or below 2^64
  assign aggregate_end = {1'b0, aggregate_addr} + (AddrWidth + 1)'(AggregateBytes)
                       + ((AddrWidth + 1)'(bucket_count) << $clog2(BucketBytes));

  // single-field rules, registered in the first stage
  always_comb begin
    simple_error = 1'b0;
    if (version != DescriptorVersion) begin
      simple_error = 1'b1;
    end
    if (block_count == '0 || block_count > MaxBlockCount) begin
      simple_error = 1'b1;
    end
    if (term_count > 8'(MaxTerms) || product_count == '0 || product_count > 8'(MaxProducts)) begin
      simple_error = 1'b1;
    end
    if (window_base[4:0] != '0 || window_size == '0) begin
      simple_error = 1'b1;
    end
    if (directory_addr[5:0] != '0) begin
      simple_error = 1'b1;
    end
    if (second_q) begin
      // join area in place of buckets and aggregates
      if (job_id != '0 || flags[7:SecondFlagReservedLow] != '0 || bucket_count != '0
          || second_addr != '0) begin
        simple_error = 1'b1;
      end
      if (join_base[4:0] != '0 || join_size == '0 || join_size[WindowRecordShift-1:0] != '0) begin
        simple_error = 1'b1;
      end
    end else begin
      if (flags[7:FlagReservedLow] != '0) begin
        simple_error = 1'b1;
      end
      if (bucket_count > 16'(MaxBuckets) || (bucket_count != '0 && bucket_width == '0)) begin
        simple_error = 1'b1;
      end
      if (aggregate_addr[4:0] != '0 || aggregate_end > {1'b1, {AddrWidth{1'b0}}}) begin
        simple_error = 1'b1;
      end
      if (flags[FlagJoin] && (second_addr == '0 || second_addr[DescriptorShift-1:0] != '0)) begin
        simple_error = 1'b1;
      end
      if (flags[FlagPattern] && (flags[FlagJoin] || second_addr == '0
          || second_addr[ExtensionShift-1:0] != '0)) begin
        simple_error = 1'b1;
      end
    end
  end

  // term and product rules from the registered count masks, in the second stage
  always_comb begin
    term_used = '0;
    for (int p = 0; p < MaxProducts; p++) begin
      if (product_present_q[p]) begin
        term_used |= use_mask[p];
      end
    end
  end

  always_comb begin
    mask_error = 1'b0;
    for (int t = 0; t < MaxTerms; t++) begin
      if (term_used[t] && term_kind[t] > KindLimit) begin
        mask_error = 1'b1;
      end
      if (term_used[t] && term_kind[t] == KindQuality
          && (term_low[t][63:8] != '0 || term_high[t][63:8] != '0)) begin
        mask_error = 1'b1;
      end
    end
    for (int p = 0; p < MaxProducts; p++) begin
      if (product_present_q[p] && ((use_mask[p] | negate_mask[p]) & ~term_present_q) != '0) begin
        mask_error = 1'b1;
      end
    end
  end

  // extension rules against the registered product count, in the second stage
  assign recovery_present = recovery_mask_q & product_present_q;
  assign extension_error = extension_q && (recovery_present == '0
      || recovery_present == product_present_q || (recovery_mask_q & ~product_present_q) != '0
      || extension_reserved_q);

  // window and join area rules, split into 32-bit halves over four stages
  assign directory_span = {block_count, {$clog2(HeaderBytes) {1'b0}}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= '0;
      done_q  <= 1'b0;
    end else begin
      check_q <= {check_q[CheckStages-2:0], rd_data_valid_i && rd_data_i.last};
      done_q  <= check_q[CheckStages-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_q[0]) begin
      simple_error_q <= simple_error;
      term_present_q <= term_present;
      product_present_q <= product_present;
      window_low_q <= {1'b0, window_base[HalfWidth-1:0]} + {1'b0, window_size[HalfWidth-1:0]};
      directory_low_q <= {1'b0, directory_addr[HalfWidth-1:0]}
          + {1'b0, directory_span[HalfWidth-1:0]};
      join_low_q <= {1'b0, join_base[HalfWidth-1:0]} + {1'b0, join_size[HalfWidth-1:0]};
    end
    if (check_q[1]) begin
      field_error_q <= simple_error_q || mask_error || extension_error;
      window_end_q <= {
        {1'b0, window_base[AddrWidth-1:HalfWidth]} + {1'b0, window_size[AddrWidth-1:HalfWidth]}
            + (HalfWidth + 1)'(window_low_q[HalfWidth]),
        window_low_q[HalfWidth-1:0]
      };
      directory_end_q <= {
        {1'b0, directory_addr[AddrWidth-1:HalfWidth]}
            + (HalfWidth + 1)'(directory_span[DirectorySpanWidth-1:HalfWidth])
            + (HalfWidth + 1)'(directory_low_q[HalfWidth]),
        directory_low_q[HalfWidth-1:0]
      };
      join_end_q <= {
        {1'b0, join_base[AddrWidth-1:HalfWidth]} + {1'b0, join_size[AddrWidth-1:HalfWidth]}
            + (HalfWidth + 1)'(join_low_q[HalfWidth]),
        join_low_q[HalfWidth-1:0]
      };
    end
    if (check_q[2]) begin
      window_overflow_q <= window_end_q[AddrWidth] && window_end_q[AddrWidth-1:0] != '0;
      join_overflow_q <= second_q && join_end_q[AddrWidth] && join_end_q[AddrWidth-1:0] != '0;
      below_high_q <= directory_addr[AddrWidth-1:HalfWidth] < window_base[AddrWidth-1:HalfWidth];
      below_equal_q <= directory_addr[AddrWidth-1:HalfWidth] == window_base[AddrWidth-1:HalfWidth];
      below_low_q <= directory_addr[HalfWidth-1:0] < window_base[HalfWidth-1:0];
      beyond_high_q <= directory_end_q[AddrWidth:HalfWidth] > window_end_q[AddrWidth:HalfWidth];
      beyond_equal_q <= directory_end_q[AddrWidth:HalfWidth] == window_end_q[AddrWidth:HalfWidth];
      beyond_low_q <= directory_end_q[HalfWidth-1:0] > window_end_q[HalfWidth-1:0];
    end
    if (check_q[3]) begin
      descriptor_error_q <= field_error_q || window_overflow_q || join_overflow_q
          || below_high_q || (below_equal_q && below_low_q)
          || beyond_high_q || (beyond_equal_q && beyond_low_q);
    end
  end

  always_comb begin
    code = JobOk;
    if (read_error_q) begin
      code = JobReadError;
    end else if (descriptor_error_q) begin
      code = JobDescriptorError;
    end else if (result_size_i < BigRingIndexWidth'(MinResultRecords)) begin
      code = JobConfigError;
    end
  end

  assign data_done_o = check_q[0];
  assign done_o = done_q;
  assign code_o = code;

  // completion fields, none of them from a failed read
  assign job_id_o = read_error_q ? '0 : job_id;
  assign block_count_o = read_error_q ? '0 : block_count;
  assign join_o = !second_q && !read_error_q && flags[FlagJoin];
  assign pattern_o = !second_q && flags[FlagPattern];
  assign second_addr_o = second_addr;
  assign join_base_o = join_base;
  assign join_size_o = join_size;
  assign asof_limit_o = aggregate_addr;

  // validated job, terms and products past their counts zeroed
  always_comb begin
    job_o = '0;
    job_o.job_id = job_id;
    job_o.sq_index = index_q;
    job_o.value_int = flags[0];
    job_o.nan_ordered = flags[1];
    job_o.abort_on_error = flags[2];
    job_o.tag = tag;
    job_o.window_base = window_base;
    job_o.window_size = window_size;
    job_o.directory_addr = directory_addr;
    job_o.block_count = block_count[BlockCountWidth-1:0];
    job_o.bucket_count = bucket_count[BucketCountWidth-1:0];
    job_o.bucket_origin = bucket_origin;
    job_o.bucket_width = bucket_width;
    job_o.status_addr = status_addr;
    job_o.aggregate_addr = aggregate_addr;
    job_o.term_count = term_count[3:0];
    job_o.product_count = product_count[3:0];
    for (int t = 0; t < MaxTerms; t++) begin
      if (term_present_q[t]) begin
        job_o.terms[t].kind = term_kind_e'(term_kind[t][1:0]);
        job_o.terms[t].low  = term_low[t];
        job_o.terms[t].high = term_high[t];
      end
    end
    for (int p = 0; p < MaxProducts; p++) begin
      if (product_present_q[p]) begin
        job_o.products[p].use_mask = use_mask[p];
        job_o.products[p].negate_mask = negate_mask[p];
      end
    end
    if (extension_q) begin
      job_o.pattern_job = 1'b1;
      job_o.pattern_addr = second_addr;
      job_o.hold_min = hold_min_q;
      job_o.recovery_wait = recovery_wait_q;
      job_o.recovery_mask = recovery_mask_q;
    end
  end

  // fetch protocol checks
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> address_stage_q == '0 && !cmd_valid_q && !receiving_q && check_q == '0 && !done_q);

  data_only_when_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_data_valid_i |-> receiving_q && !cmd_valid_q);

  last_on_final_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_data_valid_i |-> rd_data_i.last == (beat_q == BeatIndexWidth'(
      extension_q ? ExtensionBeats - 1 : DescriptorBeats - 1
    )));

  one_kind_of_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !(second_i && extension_i));

  command_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_q && !rd_cmd_ready_i |=> cmd_valid_q && $stable(
    cmd_addr_q
  ));

endmodule
