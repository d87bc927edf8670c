rtl/core/mcs_pkg.sv
rtl/prim/mcs_fifo.sv
rtl/prim/mcs_ram_1r1w.sv
rtl/models/fakeregfile_128x64.sv
rtl/rd_dma/mcs_rd_arb.sv
rtl/rd_dma/mcs_rd_split.sv
rtl/rd_dma/mcs_rd_window.sv
rtl/rd_dma/mcs_rd_reasm.sv
rtl/rd_dma/mcs_rd_skip.sv
rtl/rd_dma/mcs_rd_dma.sv
dv/unit/rd_dma/tb_rd_dma.sv
