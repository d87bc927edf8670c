module mcs_crc32c
  import mcs_pkg::*;
#(
  parameter int unsigned Contexts = 1,
  parameter type tag_t = logic,
  localparam int unsigned ContextWidth = (Contexts > 1) ? $clog2(Contexts) : 1,
  localparam int unsigned ByteCountWidth = $clog2(BeatBytes) + 1
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      in_valid_i,
  input  logic [  ContextWidth-1:0] in_context_i,
  input  logic                      in_first_i,
  input  logic                      in_last_i,
  input  logic [      CrcWidth-1:0] in_seed_i,
  input  logic [     DataWidth-1:0] in_data_i,
  input  logic [ByteCountWidth-1:0] in_bytes_i,
  input  tag_t                      in_tag_i,
  output logic                      out_valid_o,
  output logic [      CrcWidth-1:0] out_state_o,
  output tag_t                      out_tag_o
);

  localparam logic [CrcWidth-1:0] Polynomial = 32'h82f6_3b78;
  localparam int unsigned StateEntries = 2 ** ContextWidth;

  typedef logic [CrcWidth-1:0][CrcWidth-1:0] state_matrix_t;
  typedef logic [CrcWidth-1:0][DataWidth-1:0] data_matrix_t;

  // register after 8 * count zero bits, reflected
  function automatic logic [CrcWidth-1:0] advance(input logic [CrcWidth-1:0] state,
                                                  input int unsigned count);
    logic [CrcWidth-1:0] next;
    next = state;
    for (int unsigned bit_index = 0; bit_index < 8 * count; bit_index++) begin
      next = next[0] ? ((next >> 1) ^ Polynomial) : (next >> 1);
    end
    return next;
  endfunction

  function automatic state_matrix_t state_matrix(input int unsigned count);
    state_matrix_t rows;
    logic [CrcWidth-1:0] column;
    for (int unsigned col = 0; col < CrcWidth; col++) begin
      column = advance(CrcWidth'(1) << col, count);
      for (int unsigned row = 0; row < CrcWidth; row++) begin
        rows[row][col] = column[row];
      end
    end
    return rows;
  endfunction

  // a data bit enters at its byte and then travels through the rest of the beat
  function automatic data_matrix_t data_matrix();
    data_matrix_t rows;
    logic [CrcWidth-1:0] column;
    for (int unsigned col = 0; col < DataWidth; col++) begin
      column = advance(CrcWidth'(1) << (col % 8), BeatBytes - col / 8);
      for (int unsigned row = 0; row < CrcWidth; row++) begin
        rows[row][col] = column[row];
      end
    end
    return rows;
  endfunction

  function automatic logic [CrcWidth-1:0] apply_state(input state_matrix_t rows,
                                                      input logic [CrcWidth-1:0] state);
    logic [CrcWidth-1:0] result;
    for (int unsigned row = 0; row < CrcWidth; row++) begin
      result[row] = ^(rows[row] & state);
    end
    return result;
  endfunction

  function automatic logic [CrcWidth-1:0] apply_data(input data_matrix_t rows,
                                                     input logic [DataWidth-1:0] data);
    logic [CrcWidth-1:0] result;
    for (int unsigned row = 0; row < CrcWidth; row++) begin
      result[row] = ^(rows[row] & data);
    end
    return result;
  endfunction

  localparam data_matrix_t BeatData = data_matrix();
  localparam state_matrix_t Skip32 = state_matrix(32);
  localparam state_matrix_t Skip16 = state_matrix(16);
  localparam state_matrix_t Skip8 = state_matrix(8);
  localparam state_matrix_t Skip4 = state_matrix(4);
  localparam state_matrix_t Skip2 = state_matrix(2);
  localparam state_matrix_t Skip1 = state_matrix(1);

  typedef struct packed {
    logic [ContextWidth-1:0] context_index;
    logic first;
    logic last;
    logic [CrcWidth-1:0] seed;
    logic [ByteCountWidth-1:0] bytes;
    tag_t tag;
  } control_t;

  // align stage
  logic align_valid_q;
  control_t align_control_q;
  logic [DataWidth-1:0] align_data_q;
  logic [ByteCountWidth-1:0] pad_bytes;

  // a short beat is moved to the top so that zero state absorbs the leading pad bytes
  assign pad_bytes = ByteCountWidth'(BeatBytes) - in_bytes_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_valid_q <= 1'b0;
    end else begin
      align_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      align_control_q <= '{
        context_index: in_context_i,
        first: in_first_i,
        last: in_last_i,
        seed: in_seed_i,
        bytes: in_bytes_i,
        tag: in_tag_i
      };
      align_data_q <= in_data_i << {pad_bytes, 3'b000};
    end
  end

  // data term
  logic term_valid_q;
  control_t term_control_q;
  logic [CrcWidth-1:0] term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= align_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (align_valid_q) begin
      term_control_q <= align_control_q;
      term_q <= apply_data(BeatData, align_data_q);
    end
  end

  // state loop
  logic [CrcWidth-1:0] state_q[StateEntries];
  logic [CrcWidth-1:0] loop_base;
  logic finish_valid_q;
  logic [ByteCountWidth-1:0] finish_bytes_q;
  tag_t finish_tag_q;
  logic [CrcWidth-1:0] finish_base_q;
  logic [CrcWidth-1:0] finish_term_q;

  assign loop_base = term_control_q.first ? term_control_q.seed
                                          : state_q[term_control_q.context_index];

  always_ff @(posedge clk_i) begin
    if (term_valid_q) begin
      state_q[term_control_q.context_index] <= apply_state(Skip32, loop_base) ^ term_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_valid_q <= 1'b0;
    end else begin
      finish_valid_q <= term_valid_q && term_control_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (term_valid_q && term_control_q.last) begin
      finish_bytes_q <= term_control_q.bytes;
      finish_tag_q   <= term_control_q.tag;
      finish_base_q  <= loop_base;
      finish_term_q  <= term_q;
    end
  end

  // last beat, coarse byte steps
  logic coarse_valid_q;
  logic [2:0] coarse_bytes_q;
  tag_t coarse_tag_q;
  logic [CrcWidth-1:0] coarse_state_q;
  logic [CrcWidth-1:0] coarse_term_q;
  logic [CrcWidth-1:0] coarse_step[4];

  assign coarse_step[0] = finish_base_q;
  assign coarse_step[1] = finish_bytes_q[5] ? apply_state(Skip32, coarse_step[0]) : coarse_step[0];
  assign coarse_step[2] = finish_bytes_q[4] ? apply_state(Skip16, coarse_step[1]) : coarse_step[1];
  assign coarse_step[3] = finish_bytes_q[3] ? apply_state(Skip8, coarse_step[2]) : coarse_step[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_valid_q <= 1'b0;
    end else begin
      coarse_valid_q <= finish_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish_valid_q) begin
      coarse_bytes_q <= finish_bytes_q[2:0];
      coarse_tag_q   <= finish_tag_q;
      coarse_state_q <= coarse_step[3];
      coarse_term_q  <= finish_term_q;
    end
  end

  // last beat, fine byte steps
  logic [CrcWidth-1:0] fine_step[4];
  logic out_valid_q;
  logic [CrcWidth-1:0] out_state_q;
  tag_t out_tag_q;

  assign fine_step[0] = coarse_state_q;
  assign fine_step[1] = coarse_bytes_q[2] ? apply_state(Skip4, fine_step[0]) : fine_step[0];
  assign fine_step[2] = coarse_bytes_q[1] ? apply_state(Skip2, fine_step[1]) : fine_step[1];
  assign fine_step[3] = coarse_bytes_q[0] ? apply_state(Skip1, fine_step[2]) : fine_step[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= coarse_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (coarse_valid_q) begin
      out_state_q <= fine_step[3] ^ coarse_term_q;
      out_tag_q   <= coarse_tag_q;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_state_o = out_state_q;
  assign out_tag_o   = out_tag_q;

  // input rules
  bytes_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> (in_bytes_i != '0) && (in_bytes_i <= ByteCountWidth'(BeatBytes)));

  short_beat_is_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && (in_bytes_i != ByteCountWidth'(BeatBytes)) |-> in_last_i);

  context_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> 32'(in_context_i) < Contexts);

endmodule
