module mcs_fifo #(
  parameter type data_t = logic [7:0],
  parameter int unsigned Depth = 4,
  localparam int unsigned LevelWidth = $clog2(Depth + 1)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   flush_i,
  input  logic                   push_valid_i,
  input  data_t                  push_data_i,
  output logic                   push_ready_o,
  output logic                   pop_valid_o,
  output data_t                  pop_data_o,
  input  logic                   pop_ready_i,
  output logic  [LevelWidth-1:0] level_o
);

  localparam int unsigned DataWidth = $bits(data_t);
  localparam bit UseRam = (DataWidth * Depth > 4096);
  localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic push;
  logic pop;

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  if (!UseRam) begin : g_flops
    // padded to a power of two so that no index can point past the array
    data_t mem_q[2**IndexWidth];
    logic [IndexWidth-1:0] write_index_q;
    logic [IndexWidth-1:0] read_index_q;
    logic [LevelWidth-1:0] level_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_index_q <= '0;
        read_index_q <= '0;
        level_q <= '0;
      end else if (flush_i) begin
        write_index_q <= '0;
        read_index_q <= '0;
        level_q <= '0;
      end else begin
        if (push) begin
          write_index_q <= (write_index_q == IndexWidth'(Depth - 1)) ? '0 : write_index_q + 1'b1;
        end
        if (pop) begin
          read_index_q <= (read_index_q == IndexWidth'(Depth - 1)) ? '0 : read_index_q + 1'b1;
        end
        level_q <= level_q + LevelWidth'(push) - LevelWidth'(pop);
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[write_index_q] <= push_data_i;
      end
    end

    assign push_ready_o = (level_q != LevelWidth'(Depth));
    assign pop_valid_o = (level_q != '0);
    assign pop_data_o = mem_q[read_index_q];
    assign level_o = level_q;
  end else begin : g_ram
    logic [IndexWidth-1:0] write_index_q;
    logic [IndexWidth-1:0] read_index_q;
    logic [LevelWidth-1:0] stored_q;
    logic [LevelWidth-1:0] level_q;
    logic read_pending_q;
    logic ram_read;
    logic [DataWidth-1:0] ram_rdata;
    data_t out_q[2];
    logic out_head_q;
    logic [1:0] out_count_q;
    logic [1:0] out_after_pop;

    // keep two words ahead of the consumer because the ram answers a cycle late
    assign out_after_pop = out_count_q - 2'(pop);
    assign ram_read = (stored_q != '0) && ((out_after_pop + 2'(read_pending_q)) < 2'd2) && !flush_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_index_q <= '0;
        read_index_q <= '0;
        stored_q <= '0;
        level_q <= '0;
        read_pending_q <= 1'b0;
        out_head_q <= 1'b0;
        out_count_q <= '0;
      end else if (flush_i) begin
        write_index_q <= '0;
        read_index_q <= '0;
        stored_q <= '0;
        level_q <= '0;
        read_pending_q <= 1'b0;
        out_head_q <= 1'b0;
        out_count_q <= '0;
      end else begin
        if (push) begin
          write_index_q <= (write_index_q == IndexWidth'(Depth - 1)) ? '0 : write_index_q + 1'b1;
        end
        if (ram_read) begin
          read_index_q <= (read_index_q == IndexWidth'(Depth - 1)) ? '0 : read_index_q + 1'b1;
        end
        stored_q <= stored_q + LevelWidth'(push) - LevelWidth'(ram_read);
        level_q <= level_q + LevelWidth'(push) - LevelWidth'(pop);
        read_pending_q <= ram_read;
        if (pop) begin
          out_head_q <= ~out_head_q;
        end
        out_count_q <= out_after_pop + 2'(read_pending_q);
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_pending_q && !flush_i) begin
        out_q[out_head_q^pop^out_after_pop[0]] <= data_t'(ram_rdata);
      end
    end

    mcs_ram_1r1w #(
      .Width(DataWidth),
      .Depth(Depth)
    ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(write_index_q),
      .wdata_i(DataWidth'(push_data_i)),
      .re_i   (ram_read),
      .raddr_i(read_index_q),
      .rdata_o(ram_rdata)
    );

    assign push_ready_o = (level_q != LevelWidth'(Depth));
    assign pop_valid_o = (out_count_q != '0);
    assign pop_data_o = out_q[out_head_q];
    assign level_o = level_q;
  end

  // handshake and occupancy checks, kept from synthesis front ends that take no implication
`ifndef SYNTHESIS
  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i && !push_ready_o |-> !push);

  level_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_o <= LevelWidth'(Depth));

  pop_valid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    pop_valid_o && !pop_ready_i |=> pop_valid_o);
`endif

endmodule
