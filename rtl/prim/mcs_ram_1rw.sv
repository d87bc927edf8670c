module mcs_ram_1rw #(
  parameter int unsigned Width = 256,
  parameter int unsigned Depth = 256,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 en_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [    Width-1:0] wdata_i,
  output logic [    Width-1:0] rdata_o
);

  localparam int unsigned MacroWords = 256;
  localparam int unsigned MacroBits = 256;
  localparam bit UseMacro = (Width * Depth > 4096);

  if (UseMacro) begin : g_macro
    localparam int unsigned Rows = (Depth + MacroWords - 1) / MacroWords;
    localparam int unsigned Cols = (Width + MacroBits - 1) / MacroBits;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*MacroBits-1:0] wdata_padded;
    logic [Rows-1:0][Cols*MacroBits-1:0] rdata_rows;

    logic [RowWidth-1:0] row_select;

    assign wdata_padded = {{(Cols * MacroBits - Width) {1'b0}}, wdata_i};

    if (Rows > 1) begin : g_rows
      assign row_select = RowWidth'(addr_i[AddrWidth-1:8]);
    end else begin : g_one_row
      assign row_select = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_en;

      assign row_en = en_i && (row_select == RowWidth'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (row_en),
          .we_in  (we_i),
          .addr_in(addr_i[7:0]),
          .wd_in  (wdata_padded[col*MacroBits+:MacroBits]),
          .rd_out (rdata_rows[row][col*MacroBits+:MacroBits])
        );
      end
    end

    if (Rows > 1) begin : g_read_mux
      logic [RowWidth-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          read_row_q <= row_select;
        end
      end

      assign rdata_o = rdata_rows[read_row_q][Width-1:0];
    end else begin : g_read_one
      assign rdata_o = rdata_rows[0][Width-1:0];
    end
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  initial
    assert (!UseMacro || AddrWidth >= 8)
    else $fatal(1, "macro-backed ram needs at least 256 words");
`endif

endmodule
