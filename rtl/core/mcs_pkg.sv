package mcs_pkg;

  // configuration
  typedef struct packed {
    int unsigned lanes;
    int unsigned read_slots;
    int unsigned ring_entries;
    int unsigned lane_fifo_lines;
    int unsigned result_queue_depth;
    int unsigned blocks_in_flight;
    int unsigned write_outstanding;
    int unsigned terms;
    int unsigned products;
    int unsigned max_buckets;
    int unsigned lane_blocks;
    int unsigned window_fifo_lines;
  } mcs_cfg_t;

  localparam mcs_cfg_t DefaultCfg = '{
    lanes: 8,
    read_slots: 16,
    ring_entries: 64,
    lane_fifo_lines: 128,
    result_queue_depth: 128,
    blocks_in_flight: 64,
    write_outstanding: 256,
    terms: 8,
    products: 8,
    max_buckets: 1024,
    lane_blocks: 4,
    window_fifo_lines: 16
  };

  // fixed widths
  localparam int unsigned AddrWidth = 64;
  localparam int unsigned DataWidth = 256;
  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned LiteAddrWidth = 12;
  localparam int unsigned LiteDataWidth = 32;
  localparam int unsigned TimeWidth = 64;
  localparam int unsigned ValueWidth = 32;
  localparam int unsigned QualityWidth = 8;
  localparam int unsigned CrcWidth = 32;
  localparam int unsigned MaxLanes = 8;
  localparam int unsigned LaneIdWidth = 3;
  localparam int unsigned MaxTerms = 8;
  localparam int unsigned MaxProducts = 8;
  localparam int unsigned MaxValueEdges = 2 * MaxTerms;
  localparam int unsigned ValueEdgeWidth = ValueWidth + 1;
  localparam int unsigned MaxBlocks = 65536;
  localparam int unsigned BlockIndexWidth = 16;
  localparam int unsigned BlockCountWidth = 17;
  localparam int unsigned SampleCountWidth = 16;
  localparam int unsigned PayloadLengthWidth = 17;
  localparam int unsigned SeqWidth = 7;
  localparam int unsigned MaxBuckets = 1024;
  localparam int unsigned BucketIndexWidth = 10;
  localparam int unsigned BucketCountWidth = 11;
  localparam int unsigned BucketEdgeWidth = 65;
  localparam int unsigned PayloadPosWidth = 4;
  localparam int unsigned RingEntries = 64;
  localparam int unsigned RingIndexWidth = 6;
  localparam int unsigned RingPtrWidth = 7;
  localparam int unsigned BigRingIndexWidth = 24;
  localparam int unsigned BigRingPtrWidth = 25;
  localparam int unsigned MinResultRecords = 32769;
  localparam int unsigned BurstBytes = 1024;
  localparam int unsigned BurstBeatsWidth = 6;
  localparam int unsigned DescriptorBytes = 256;
  localparam int unsigned HeaderBytes = 64;
  localparam int unsigned CompletionBytes = 64;
  localparam int unsigned ResultRecordBytes = 32;
  localparam int unsigned QlogEntryBytes = 16;
  localparam int unsigned AggregateBytes = 64;
  localparam int unsigned BucketBytes = 32;
  localparam int unsigned JoinWindowBytes = 16;
  localparam int unsigned JoinWindowIndexWidth = 32;

  localparam logic [31:0] BlockMagic = 32'h4253_434d;
  localparam logic [7:0] DescriptorVersion = 8'd1;
  localparam logic [31:0] IdValue = 32'h4553_434d;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // axi4 master
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } axi_ax_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [BeatBytes-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [DataWidth-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;
    axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] Size32Bytes = 3'd5;

  // axi4-lite slave
  typedef struct packed {
    logic [LiteAddrWidth-1:0] aw_addr;
    logic [2:0] aw_prot;
    logic aw_valid;
    logic [LiteDataWidth-1:0] w_data;
    logic [LiteDataWidth/8-1:0] w_strb;
    logic w_valid;
    logic b_ready;
    logic [LiteAddrWidth-1:0] ar_addr;
    logic [2:0] ar_prot;
    logic ar_valid;
    logic r_ready;
  } axil_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic [1:0] b_resp;
    logic b_valid;
    logic ar_ready;
    logic [LiteDataWidth-1:0] r_data;
    logic [1:0] r_resp;
    logic r_valid;
  } axil_rsp_t;

  // register offsets
  localparam logic [LiteAddrWidth-1:0] RegId = 12'h000;
  localparam logic [LiteAddrWidth-1:0] RegVersion = 12'h004;
  localparam logic [LiteAddrWidth-1:0] RegCtrl = 12'h008;
  localparam logic [LiteAddrWidth-1:0] RegStatus = 12'h00c;
  localparam logic [LiteAddrWidth-1:0] RegIrqStatus = 12'h010;
  localparam logic [LiteAddrWidth-1:0] RegIrqEnable = 12'h014;
  localparam logic [LiteAddrWidth-1:0] RegIrqCoalesce = 12'h018;
  localparam logic [LiteAddrWidth-1:0] RegWatchdog = 12'h01c;
  localparam logic [LiteAddrWidth-1:0] RegSqBaseLo = 12'h020;
  localparam logic [LiteAddrWidth-1:0] RegSqBaseHi = 12'h024;
  localparam logic [LiteAddrWidth-1:0] RegSqTail = 12'h028;
  localparam logic [LiteAddrWidth-1:0] RegSqHead = 12'h02c;
  localparam logic [LiteAddrWidth-1:0] RegCqBaseLo = 12'h030;
  localparam logic [LiteAddrWidth-1:0] RegCqBaseHi = 12'h034;
  localparam logic [LiteAddrWidth-1:0] RegCqHead = 12'h038;
  localparam logic [LiteAddrWidth-1:0] RegCqTail = 12'h03c;
  localparam logic [LiteAddrWidth-1:0] RegRrBaseLo = 12'h040;
  localparam logic [LiteAddrWidth-1:0] RegRrBaseHi = 12'h044;
  localparam logic [LiteAddrWidth-1:0] RegRrSize = 12'h048;
  localparam logic [LiteAddrWidth-1:0] RegRrHead = 12'h04c;
  localparam logic [LiteAddrWidth-1:0] RegRrTail = 12'h050;
  localparam logic [LiteAddrWidth-1:0] RegQlBaseLo = 12'h058;
  localparam logic [LiteAddrWidth-1:0] RegQlBaseHi = 12'h05c;
  localparam logic [LiteAddrWidth-1:0] RegQlSize = 12'h060;
  localparam logic [LiteAddrWidth-1:0] RegQlHead = 12'h064;
  localparam logic [LiteAddrWidth-1:0] RegQlTail = 12'h068;
  localparam logic [LiteAddrWidth-1:0] RegQlDrops = 12'h06c;
  localparam logic [LiteAddrWidth-1:0] RegAbort = 12'h070;
  localparam logic [LiteAddrWidth-1:0] RegJobsDone = 12'h074;

  // status register and interrupt bits
  localparam int unsigned StatusBusyBit = 0;
  localparam int unsigned StatusMemTimeoutBit = 1;
  localparam int unsigned StatusCqWriteErrorBit = 2;
  localparam int unsigned StatusHaltedBit = 3;
  localparam int unsigned IrqCompletionBit = 0;
  localparam int unsigned IrqFatalBit = 1;
  localparam int unsigned IrqQlogDropBit = 2;
  localparam int unsigned IrqBits = 3;

  // block status codes, one byte each in the status array
  typedef enum logic [7:0] {
    StatusNone = 8'h00,
    StatusOk = 8'h01,
    StatusPruned = 8'h02,
    StatusAborted = 8'h03,
    StatusDirReadError = 8'h10,
    StatusBadMagic = 8'h11,
    StatusHeaderCrc = 8'h12,
    StatusWrongTag = 8'h13,
    StatusBadValueType = 8'h14,
    StatusBounds = 8'h15,
    StatusOrder = 8'h16,
    StatusWindow = 8'h17,
    StatusLayout = 8'h18,
    StatusHeaderReadError = 8'h20,
    StatusHeaderChanged = 8'h21,
    StatusPayloadReadError = 8'h28,
    StatusJoinWindows = 8'h29,
    StatusUnknownSegment = 8'h30,
    StatusTruncated = 8'h31,
    StatusBadVarint = 8'h32,
    StatusZeroCount = 8'h33,
    StatusCountOverflow = 8'h34,
    StatusZeroStep = 8'h35,
    StatusValueRange = 8'h36,
    StatusQualityRange = 8'h37,
    StatusTimeOrder = 8'h38,
    StatusSampleCount = 8'h39,
    StatusTrailingBytes = 8'h3a,
    StatusBadXor = 8'h3b,
    StatusCrcMismatch = 8'h40,
    StatusWatchdog = 8'h48
  } status_e;

  // job completion codes
  typedef enum logic [7:0] {
    JobOk = 8'h00,
    JobDescriptorError = 8'h01,
    JobConfigError = 8'h02,
    JobAborted = 8'h03,
    JobPolicyAborted = 8'h04,
    JobWriteError = 8'h05,
    JobReadError = 8'h06,
    JobJoinOverflow = 8'h07,
    JobWindowReadError = 8'h08
  } job_code_e;

  // payload segment tags
  localparam logic [7:0] TagRun = 8'h01;
  localparam logic [7:0] TagLiteral = 8'h02;
  localparam logic [7:0] TagStep = 8'h03;
  localparam logic [7:0] TagQuality = 8'h04;
  localparam logic [7:0] TagXor = 8'h05;
  localparam logic [7:0] TagLinear = 8'h06;
  localparam logic [7:0] TagEnd = 8'h0f;

  // descriptor enumerations
  localparam logic [7:0] ValueTypeFloat = 8'd0;
  localparam logic [7:0] ValueTypeInt = 8'd1;

  typedef enum logic [1:0] {
    TermValue = 2'd0,
    TermTime = 2'd1,
    TermQuality = 2'd2,
    TermInvalid = 2'd3
  } term_kind_e;

  typedef struct packed {
    term_kind_e kind;
    logic [TimeWidth-1:0] low;
    logic [TimeWidth-1:0] high;
  } term_t;

  typedef struct packed {
    logic [MaxTerms-1:0] use_mask;
    logic [MaxTerms-1:0] negate_mask;
  } product_t;

  // validated job, held stable by the front end from job_start until job_done
  typedef struct packed {
    logic [15:0] job_id;
    logic [RingIndexWidth-1:0] sq_index;
    logic value_int;
    logic nan_ordered;
    logic abort_on_error;
    logic [31:0] tag;
    logic [AddrWidth-1:0] window_base;
    logic [AddrWidth-1:0] window_size;
    logic [AddrWidth-1:0] directory_addr;
    logic [BlockCountWidth-1:0] block_count;
    logic [BucketCountWidth-1:0] bucket_count;
    logic [TimeWidth-1:0] bucket_origin;
    logic [TimeWidth-1:0] bucket_width;
    logic [AddrWidth-1:0] status_addr;
    logic [AddrWidth-1:0] aggregate_addr;
    logic [3:0] term_count;
    logic [3:0] product_count;
    term_t [MaxTerms-1:0] terms;
    product_t [MaxProducts-1:0] products;
    logic join_job;
    logic join_phase_b;
    logic abort_at_start;
    logic [AddrWidth-1:0] join_base;
    logic [AddrWidth-1:0] join_size;
    logic [TimeWidth-1:0] asof_limit;
    logic [JoinWindowIndexWidth-1:0] window_total;
    logic pattern_job;
    logic [AddrWidth-1:0] pattern_addr;
    logic [TimeWidth-1:0] hold_min;
    logic [TimeWidth-1:0] recovery_wait;
    logic [MaxProducts-1:0] recovery_mask;
  } job_t;

  // as-of join window, end exclusive
  typedef struct packed {
    logic [TimeWidth-1:0] end_time;
    logic [TimeWidth-1:0] start_time;
  } window_t;

  localparam int unsigned JoinWindowsPerBeat = BeatBytes / JoinWindowBytes;

  // register settings seen by the units
  typedef struct packed {
    logic enable;
    logic [AddrWidth-1:0] sq_base;
    logic [AddrWidth-1:0] cq_base;
    logic [AddrWidth-1:0] result_base;
    logic [BigRingIndexWidth-1:0] result_size;
    logic [BigRingPtrWidth-1:0] result_head;
    logic [AddrWidth-1:0] qlog_base;
    logic [BigRingIndexWidth-1:0] qlog_size;
    logic [BigRingPtrWidth-1:0] qlog_head;
    logic [31:0] watchdog_limit;
    logic [7:0] coalesce_count;
    logic [23:0] coalesce_timeout;
  } reg_cfg_t;

  // directory entry as stored in memory
  typedef struct packed {
    logic [31:0] magic;
    logic [31:0] tag;
    logic [TimeWidth-1:0] base_time;
    logic [31:0] sample_count;
    logic [7:0] value_type;
    logic [7:0] quality_low;
    logic [7:0] quality_high;
    logic [7:0] reserved0;
    logic [ValueWidth-1:0] min_value;
    logic [ValueWidth-1:0] max_value;
    logic [63:0] payload_offset;
    logic [31:0] payload_length;
    logic [CrcWidth-1:0] block_crc;
    logic [CrcWidth-1:0] header_crc;
  } header_t;

  function automatic header_t unpack_header(input logic [8*HeaderBytes-1:0] bytes);
    header_t header;
    header.magic = bytes[0*8+:32];
    header.tag = bytes[4*8+:32];
    header.base_time = bytes[8*8+:64];
    header.sample_count = bytes[16*8+:32];
    header.value_type = bytes[20*8+:8];
    header.quality_low = bytes[21*8+:8];
    header.quality_high = bytes[22*8+:8];
    header.reserved0 = bytes[23*8+:8];
    header.min_value = bytes[24*8+:32];
    header.max_value = bytes[28*8+:32];
    header.payload_offset = bytes[32*8+:64];
    header.payload_length = bytes[40*8+:32];
    header.block_crc = bytes[44*8+:32];
    header.header_crc = bytes[48*8+:32];
    return header;
  endfunction

  // header bytes with both crc fields taken as zero, the input of both crcs
  function automatic logic [8*HeaderBytes-1:0] crc_masked_header(
    input logic [8*HeaderBytes-1:0] bytes);
    logic [8*HeaderBytes-1:0] masked;
    masked = bytes;
    masked[44*8+:64] = '0;
    return masked;
  endfunction

  // float total-order key, negative zero folded onto positive zero
  function automatic logic [ValueWidth-1:0] float_key(input logic [ValueWidth-1:0] bits);
    logic [ValueWidth-1:0] folded;
    folded = (bits == 32'h8000_0000) ? 32'h0000_0000 : bits;
    return folded[31] ? ~folded : (folded | 32'h8000_0000);
  endfunction

  function automatic logic is_nan(input logic [ValueWidth-1:0] bits);
    return (bits[30:23] == 8'hff) && (bits[22:0] != '0);
  endfunction

  // ordered key for either value type; integers are offset-binary
  function automatic logic [ValueWidth-1:0] value_key(input logic value_int,
                                                      input logic [ValueWidth-1:0] bits);
    return value_int ? (bits ^ 32'h8000_0000) : float_key(bits);
  endfunction

  // read dma
  localparam int unsigned ReadClients = 4;
  localparam int unsigned ReadClientDescriptor = 0;
  localparam int unsigned ReadClientDirectory = 1;
  localparam int unsigned ReadClientCandidate = 2;
  localparam int unsigned ReadClientWindowList = 3;

  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [BurstBeatsWidth-1:0] beats;
  } rd_cmd_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic error;
    logic last;
  } rd_data_t;

  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [PayloadLengthWidth-1:0] length;
  } payload_cmd_t;

  // a filler beat stands in for a beat of a skipped payload and carries no data
  typedef struct packed {
    logic [LaneIdWidth-1:0] lane;
    logic [DataWidth-1:0] data;
    logic read_error;
    logic filler;
    logic first;
    logic last;
    logic window;
  } drain_beat_t;

  // window reads of one block, from the dispatcher to the read dma
  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [JoinWindowIndexWidth-1:0] count;
  } window_cmd_t;

  // window beat into a lane; valid marks the windows of the beat that belong to the block
  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [JoinWindowsPerBeat-1:0] valid;
    logic read_error;
    logic last;
  } window_beat_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [5:0] bytes;
    logic read_error;
    logic filler;
    logic first;
    logic last;
  } lane_beat_t;

  // payload skip from a lane whose block timed out
  typedef struct packed {
    logic [PayloadPosWidth-1:0] pos;
  } payload_skip_t;

  // candidate and dispatched block
  typedef struct packed {
    logic [BlockIndexWidth-1:0] index;
    status_e status;
    logic [SeqWidth-1:0] seq;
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
    logic [BucketCountWidth-1:0] bucket_pos;
    logic [BucketEdgeWidth-1:0] bucket_edge;
    logic [JoinWindowIndexWidth-1:0] first_window;
    logic [JoinWindowIndexWidth-1:0] window_count;
  } block_t;

  typedef struct packed {
    logic [SeqWidth-1:0] seq;
    logic [LaneIdWidth-1:0] lane;
    logic [BlockIndexWidth-1:0] index;
    status_e status;
  } order_t;

  // lane decode output
  typedef enum logic [1:0] {
    ElemRun = 2'd0,
    ElemSamples = 2'd1,
    ElemEnd = 2'd2,
    ElemLinear = 2'd3
  } elem_kind_e;

  // job value edges: low bound and high bound plus one of every integer value term, signed
  typedef logic signed [ValueEdgeWidth-1:0] value_edge_t;

  // a linear element keeps its first sample in value0, its last in value1, and marks
  // crossing when a value edge lies above the lower end and at or below the upper end
  typedef struct packed {
    elem_kind_e kind;
    logic [SampleCountWidth-1:0] count;
    logic [ValueWidth-1:0] value0;
    logic [ValueWidth-1:0] value1;
    logic [ValueWidth-1:0] slope;
    logic crossing;
    logic [TimeWidth-1:0] time_start;
    logic [TimeWidth-1:0] step;
    logic [QualityWidth-1:0] quality;
    status_e status;
    logic [PayloadLengthWidth-1:0] offset;
    logic [BucketCountWidth-1:0] bucket_pos;
    logic [BucketEdgeWidth-1:0] bucket_edge;
    logic [1:0] in_window;
  } elem_t;

  // predicate output, one run or linear piece or up to two samples; a linear piece holds its
  // first sample in value, its last in value_last and their signed sum in value_sum
  // match is the hold class and recovery the recovery class; a job without the pattern flag
  // has no recovery products, so its match is the predicate as before
  typedef struct packed {
    logic valid;
    logic match;
    logic recovery;
    logic [TimeWidth-1:0] time_start;
    logic [TimeWidth-1:0] step;
    logic [SampleCountWidth-1:0] count;
    logic [ValueWidth-1:0] value;
    logic linear;
    logic [ValueWidth-1:0] value_last;
    logic [ValueWidth:0] value_sum;
    logic [BucketCountWidth-1:0] bucket_pos;
  } piece_t;

  typedef struct packed {
    logic block_end;
    piece_t [1:0] piece;
    status_e status;
    logic [PayloadLengthWidth-1:0] offset;
  } pred_out_t;

  // result queue
  typedef enum logic [1:0] {
    RecordInterval = 2'd0,
    RecordBucket   = 2'd1,
    RecordBlockEnd = 2'd2
  } record_kind_e;

  typedef struct packed {
    record_kind_e kind;
    logic [TimeWidth-1:0] start_time;
    logic [TimeWidth-1:0] end_time;
    logic [SampleCountWidth:0] count;
    logic at_first;
    logic at_last;
    logic recovery;
    logic [BucketIndexWidth-1:0] bucket;
  } record_t;

  // one block's share of one bucket
  typedef struct packed {
    logic [BucketIndexWidth-1:0] bucket;
    logic [SampleCountWidth:0] count;
    logic [TimeWidth-1:0] time_in_range;
    logic [ValueWidth-1:0] min_value;
    logic [ValueWidth-1:0] max_value;
  } bucket_partial_t;

  // a bucket record keeps time in range in start_time and the extremes in end_time
  function automatic record_t bucket_record(input bucket_partial_t partial);
    record_t record;
    record = '0;
    record.kind = RecordBucket;
    record.bucket = partial.bucket;
    record.count = partial.count;
    record.start_time = partial.time_in_range;
    record.end_time = {partial.max_value, partial.min_value};
    return record;
  endfunction

  // the kind and interval flags are not part of a partial
  // verilator lint_off UNUSEDSIGNAL
  function automatic bucket_partial_t record_partial(input record_t record);
    bucket_partial_t partial;
    partial.bucket = record.bucket;
    partial.count = record.count;
    partial.time_in_range = record.start_time;
    partial.max_value = record.end_time[TimeWidth-1:ValueWidth];
    partial.min_value = record.end_time[ValueWidth-1:0];
    return partial;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  typedef struct packed {
    status_e status;
    logic [PayloadLengthWidth-1:0] offset;
    logic [SampleCountWidth:0] count;
    logic [TimeWidth-1:0] time_in_range;
    logic [ValueWidth-1:0] min_value;
    logic [ValueWidth-1:0] max_value;
    logic [TimeWidth-1:0] first_time;
    logic [ValueWidth-1:0] first_value;
    logic [TimeWidth-1:0] last_time;
    logic [ValueWidth-1:0] last_value;
    logic [63:0] sum;
    logic sum_overflow;
  } summary_t;

  // commit stream from reorder
  typedef enum logic [1:0] {
    CommitStart = 2'd0,
    CommitRecord = 2'd1,
    CommitEnd = 2'd2
  } commit_kind_e;

  typedef struct packed {
    commit_kind_e kind;
    logic [BlockIndexWidth-1:0] index;
    record_t record;
    summary_t summary;
  } commit_t;

  // block status event to the error manager
  typedef struct packed {
    logic [BlockIndexWidth-1:0] index;
    status_e status;
    logic [PayloadLengthWidth-1:0] offset;
  } status_event_t;

  // write dma
  localparam int unsigned WriteClients = 6;
  localparam int unsigned WriteClientResult = 0;
  localparam int unsigned WriteClientStatus = 1;
  localparam int unsigned WriteClientQlog = 2;
  localparam int unsigned WriteClientAggregate = 3;
  localparam int unsigned WriteClientCompletion = 4;
  localparam int unsigned WriteClientWindow = 5;

  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [DataWidth-1:0] data;
    logic [BeatBytes-1:0] strb;
  } wr_cmd_t;

  // per-job counters for the completion entry
  typedef struct packed {
    logic [BlockCountWidth-1:0] blocks_ok;
    logic [BlockCountWidth-1:0] blocks_pruned;
    logic [BlockCountWidth-1:0] blocks_flagged;
    logic [BlockCountWidth-1:0] blocks_aborted;
    logic [31:0] records_written;
    logic [31:0] records_dropped;
    logic [31:0] qlog_written;
    logic [63:0] payload_bytes;
    logic [63:0] header_bytes;
  } job_stats_t;

  // result ring record as written to memory; an episode record holds its recovery start in
  // last_block and first_block, high word first
  typedef struct packed {
    logic [15:0] flags;
    logic [15:0] job_id;
    logic [31:0] count;
    logic [31:0] last_block;
    logic [31:0] first_block;
    logic [TimeWidth-1:0] end_time;
    logic [TimeWidth-1:0] start_time;
  } result_record_t;

  localparam int unsigned EpisodeFlagEpisode = 0;
  localparam int unsigned EpisodeFlagJoined = 1;

  // result stream from the merge to the pattern unit
  typedef enum logic [1:0] {
    ItemInterval = 2'd0,
    ItemStart = 2'd1,
    ItemCommit = 2'd2,
    ItemRewind = 2'd3
  } pattern_item_kind_e;

  typedef struct packed {
    pattern_item_kind_e kind;
    logic recovery;
    result_record_t record;
  } pattern_item_t;

endpackage
