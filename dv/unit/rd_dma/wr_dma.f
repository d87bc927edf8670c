rtl/core/mcs_pkg.sv
rtl/prim/mcs_fifo.sv
rtl/prim/mcs_ram_1r1w.sv
rtl/wr_dma/mcs_wr_ring.sv
rtl/wr_dma/mcs_wr_dma.sv
dv/unit/rd_dma/tb_wr_dma.sv
