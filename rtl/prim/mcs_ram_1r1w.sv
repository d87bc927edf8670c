module mcs_ram_1r1w #(
  parameter int unsigned Width = 64,
  parameter int unsigned Depth = 128,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [    Width-1:0] wdata_i,
  input  logic                 re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [    Width-1:0] rdata_o
);

  localparam int unsigned MacroWords = 128;
  localparam int unsigned MacroBits = 64;
  localparam int unsigned MacroAddrWidth = 7;
  localparam bit UseMacro = (Width * Depth > 4096);

  if (UseMacro) begin : g_macro
    localparam int unsigned Rows = (Depth + MacroWords - 1) / MacroWords;
    localparam int unsigned Cols = (Width + MacroBits - 1) / MacroBits;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*MacroBits-1:0] wdata_padded;
    logic [Rows-1:0][Cols*MacroBits-1:0] rdata_rows;

    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [MacroAddrWidth-1:0] macro_raddr;

    assign wdata_padded = {{(Cols * MacroBits - Width) {1'b0}}, wdata_i};

    // a shallow array uses the low words of one macro row
    if (AddrWidth >= MacroAddrWidth) begin : g_macro_addr
      assign macro_waddr = waddr_i[MacroAddrWidth-1:0];
      assign macro_raddr = raddr_i[MacroAddrWidth-1:0];
    end else begin : g_short_addr
      assign macro_waddr = MacroAddrWidth'(waddr_i);
      assign macro_raddr = MacroAddrWidth'(raddr_i);
    end

    if (Rows > 1) begin : g_rows
      assign write_row = RowWidth'(waddr_i[AddrWidth-1:7]);
      assign read_row  = RowWidth'(raddr_i[AddrWidth-1:7]);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we_i && (write_row == RowWidth'(row));
      assign row_re = re_i && (read_row == RowWidth'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (row_re),
          .raddr_in (macro_raddr),
          .rdata_out(rdata_rows[row][col*MacroBits+:MacroBits]),
          .wclk     (clk_i),
          .wen_in   (row_we),
          .waddr_in (macro_waddr),
          .wdata_in (wdata_padded[col*MacroBits+:MacroBits]),
          .wmask_in ({MacroBits{1'b1}})
        );
      end
    end

    if (Rows > 1) begin : g_read_mux
      logic [RowWidth-1:0] read_row_q;

      // row select follows the macro's one-cycle read
      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_row_q <= read_row;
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
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
