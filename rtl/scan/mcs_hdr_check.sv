module mcs_hdr_check
  import mcs_pkg::*;
#(
  parameter type tag_t = logic
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // verilator lint_off UNUSEDSIGNAL
  // only the tag, value type and window size of the job are read
  input  job_t                    job_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                    restart_i,
  input  logic                    beat_valid_i,
  input  logic    [DataWidth-1:0] beat_data_i,
  input  logic                    beat_error_i,
  input  tag_t                    beat_tag_i,
  output logic                    out_valid_o,
  output header_t                 out_header_o,
  output status_e                 out_status_o,
  output logic                    out_read_error_o,
  output logic                    out_crc_ok_o,
  output logic    [ CrcWidth-1:0] out_state_o,
  output logic    [AddrWidth-1:0] out_packed_end_o,
  output logic    [AddrWidth-1:0] out_rounded_end_o,
  output logic    [TimeWidth-1:0] out_base_end_o,
  output tag_t                    out_tag_o
);

  localparam logic [CrcWidth-1:0] CrcSeed = '1;
  localparam int unsigned ByteCountWidth = $clog2(BeatBytes) + 1;
  localparam int unsigned PendingDepth = 4;

  // both crc fields lie in the second beat, at bytes 12 to 19
  localparam logic [DataWidth-1:0] SecondBeatMask = ~(DataWidth'(64'hffff_ffff_ffff_ffff) << 96);

  // beat pairing
  logic second_beat_q;
  logic [DataWidth-1:0] first_data_q;
  logic first_error_q;
  logic [DataWidth-1:0] crc_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_beat_q <= 1'b0;
    end else if (restart_i) begin
      second_beat_q <= 1'b0;
    end else if (beat_valid_i) begin
      second_beat_q <= !second_beat_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i && !second_beat_q) begin
      first_data_q  <= beat_data_i;
      first_error_q <= beat_error_i;
    end
  end

  assign crc_data = second_beat_q ? (beat_data_i & SecondBeatMask) : beat_data_i;

  // header crc, leaves the register un-inverted
  logic crc_valid;
  logic [CrcWidth-1:0] crc_state;

  mcs_crc32c #(
    .Contexts(1)
  ) u_crc (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (beat_valid_i && !restart_i),
    .in_context_i(1'b0),
    .in_first_i  (!second_beat_q),
    .in_last_i   (second_beat_q),
    .in_seed_i   (CrcSeed),
    .in_data_i   (crc_data),
    .in_bytes_i  (ByteCountWidth'(BeatBytes)),
    .in_tag_i    (1'b0),
    .out_valid_o (crc_valid),
    .out_state_o (crc_state),
    // verilator lint_off PINCONNECTEMPTY
    // results come back in header order, so no tag is needed
    .out_tag_o   ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // field stage
  logic field_valid_q;
  header_t field_header_q;
  logic field_read_error_q;
  tag_t field_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      field_valid_q <= 1'b0;
    end else begin
      field_valid_q <= beat_valid_i && second_beat_q && !restart_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i && second_beat_q) begin
      field_header_q <= unpack_header({beat_data_i, first_data_q});
      field_read_error_q <= first_error_q || beat_error_i;
      field_tag_q <= beat_tag_i;
    end
  end

  // field checks and the low halves of the end sums
  localparam int unsigned HalfWidth = AddrWidth / 2;

  logic check_valid_q;
  header_t check_header_q;
  logic check_read_error_q;
  logic check_magic_ok_q;
  logic check_tag_ok_q;
  logic check_type_ok_q;
  logic check_bounds_ok_q;
  logic [HalfWidth+1:0] check_packed_low_q;
  logic [HalfWidth+1:5] check_rounded_low_q;
  logic [HalfWidth:0] check_base_low_q;
  tag_t check_tag_q;
  logic bounds_ok;
  logic [7:0] expected_type;

  assign expected_type = job_i.value_int ? ValueTypeInt : ValueTypeFloat;
  assign bounds_ok = (field_header_q.sample_count != '0)
                  && (field_header_q.sample_count <= 32'd65535)
                  && (field_header_q.payload_length != '0)
                  && (field_header_q.payload_length <= 32'd65536)
                  && (field_header_q.quality_low <= field_header_q.quality_high)
                  && (value_key(
    job_i.value_int, field_header_q.min_value
  ) <= value_key(
    job_i.value_int, field_header_q.max_value
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= field_valid_q && !restart_i;
    end
  end

  // 64-bit sums are split over two stages, each half a 32-bit adder with its carry
  always_ff @(posedge clk_i) begin
    if (field_valid_q) begin
      check_header_q <= field_header_q;
      check_read_error_q <= field_read_error_q;
      check_magic_ok_q <= field_header_q.magic == BlockMagic;
      check_tag_ok_q <= field_header_q.tag == job_i.tag;
      check_type_ok_q <= field_header_q.value_type == expected_type;
      check_bounds_ok_q <= bounds_ok;
      check_packed_low_q <= (HalfWidth + 2)'(field_header_q.payload_offset[HalfWidth-1:0])
                          + (HalfWidth + 2)'({field_header_q.payload_length[31:5], 5'd0})
                          + (HalfWidth + 2)'({|field_header_q.payload_length[4:0], 5'd0});
      check_rounded_low_q <= (HalfWidth - 3)'(((HalfWidth + 2)'(field_header_q.payload_offset[HalfWidth-1:0])
                                               + (HalfWidth + 2)'(field_header_q.payload_length)
                                               + (HalfWidth + 2)'(31)) >> 5);
      check_base_low_q <= (HalfWidth + 1)'(field_header_q.base_time[HalfWidth-1:0])
                        - (HalfWidth + 1)'(1);
      check_tag_q <= field_tag_q;
    end
  end

  // high halves of the end sums
  logic high_valid_q;
  header_t high_header_q;
  logic high_read_error_q;
  logic high_magic_ok_q;
  logic high_tag_ok_q;
  logic high_type_ok_q;
  logic high_bounds_ok_q;
  logic [AddrWidth:0] high_packed_end_q;
  logic [AddrWidth-1:0] high_rounded_end_q;
  logic [TimeWidth-1:0] high_base_end_q;
  tag_t high_tag_q;
  logic [HalfWidth:0] offset_high;

  assign offset_high = (HalfWidth + 1)'(check_header_q.payload_offset[AddrWidth-1:HalfWidth]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_valid_q <= 1'b0;
    end else begin
      high_valid_q <= check_valid_q && !restart_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_q) begin
      high_header_q <= check_header_q;
      high_read_error_q <= check_read_error_q;
      high_magic_ok_q <= check_magic_ok_q;
      high_tag_ok_q <= check_tag_ok_q;
      high_type_ok_q <= check_type_ok_q;
      high_bounds_ok_q <= check_bounds_ok_q;
      high_packed_end_q <= {
        offset_high + (HalfWidth + 1)'(check_packed_low_q[HalfWidth+1:HalfWidth]),
        check_packed_low_q[HalfWidth-1:0]
      };
      high_rounded_end_q <= {
        check_header_q.payload_offset[AddrWidth-1:HalfWidth]
                             + HalfWidth'(check_rounded_low_q[HalfWidth+1:HalfWidth]),
        check_rounded_low_q[HalfWidth-1:5],
        5'd0
      };
      high_base_end_q <= {
        check_header_q.base_time[TimeWidth-1:HalfWidth] - HalfWidth'(check_base_low_q[HalfWidth]),
        check_base_low_q[HalfWidth-1:0]
      };
      high_tag_q <= check_tag_q;
    end
  end

  // window compare, then wait for the crc
  typedef struct packed {
    header_t header;
    logic read_error;
    logic magic_ok;
    logic tag_ok;
    logic type_ok;
    logic bounds_ok;
    logic window_ok;
    logic [AddrWidth-1:0] packed_end;
    logic [AddrWidth-1:0] rounded_end;
    logic [TimeWidth-1:0] base_end;
    tag_t tag;
  } pending_t;

  pending_t pending_push;
  pending_t pending_head;
  logic pending_valid;
  logic pending_ready;

  assign pending_push = '{
      header: high_header_q,
      read_error: high_read_error_q,
      magic_ok: high_magic_ok_q,
      tag_ok: high_tag_ok_q,
      type_ok: high_type_ok_q,
      bounds_ok: high_bounds_ok_q,
      window_ok: high_packed_end_q <= (AddrWidth + 1)'(job_i.window_size),
      packed_end: high_packed_end_q[AddrWidth-1:0],
      rounded_end: high_rounded_end_q,
      base_end: high_base_end_q,
      tag: high_tag_q
    };

  mcs_fifo #(
    .data_t(pending_t),
    .Depth (PendingDepth)
  ) u_pending (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (restart_i),
    .push_valid_i(high_valid_q && !restart_i),
    .push_data_i (pending_push),
    .push_ready_o(pending_ready),
    .pop_valid_o (pending_valid),
    .pop_data_o  (pending_head),
    .pop_ready_i (crc_valid),
    // verilator lint_off PINCONNECTEMPTY
    .level_o     ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // first failing check wins
  logic out_valid_q;
  header_t out_header_q;
  status_e out_status_q;
  logic out_read_error_q;
  logic out_crc_ok_q;
  logic [CrcWidth-1:0] out_state_q;
  logic [AddrWidth-1:0] out_packed_end_q;
  logic [AddrWidth-1:0] out_rounded_end_q;
  logic [TimeWidth-1:0] out_base_end_q;
  tag_t out_tag_q;
  logic crc_ok;
  status_e status;

  assign crc_ok = (~crc_state == pending_head.header.header_crc);

  always_comb begin
    if (pending_head.read_error) begin
      status = StatusDirReadError;
    end else if (!pending_head.magic_ok) begin
      status = StatusBadMagic;
    end else if (!crc_ok) begin
      status = StatusHeaderCrc;
    end else if (!pending_head.tag_ok) begin
      status = StatusWrongTag;
    end else if (!pending_head.type_ok) begin
      status = StatusBadValueType;
    end else if (!pending_head.bounds_ok) begin
      status = StatusBounds;
    end else if (!pending_head.window_ok) begin
      status = StatusWindow;
    end else begin
      status = StatusNone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= crc_valid && !restart_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (crc_valid) begin
      out_header_q <= pending_head.header;
      out_status_q <= status;
      out_read_error_q <= pending_head.read_error;
      out_crc_ok_q <= crc_ok;
      out_state_q <= crc_state;
      out_packed_end_q <= pending_head.packed_end;
      out_rounded_end_q <= pending_head.rounded_end;
      out_base_end_q <= pending_head.base_end;
      out_tag_q <= pending_head.tag;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_header_o = out_header_q;
  assign out_status_o = out_status_q;
  assign out_read_error_o = out_read_error_q;
  assign out_crc_ok_o = out_crc_ok_q;
  assign out_state_o = out_state_q;
  assign out_packed_end_o = out_packed_end_q;
  assign out_rounded_end_o = out_rounded_end_q;
  assign out_base_end_o = out_base_end_q;
  assign out_tag_o = out_tag_q;

  // the crc of every header finds its fields waiting
  crc_meets_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni || restart_i) crc_valid |-> pending_valid);

  // at most two headers wait for the crc
  fields_never_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) high_valid_q |-> pending_ready);

endmodule
