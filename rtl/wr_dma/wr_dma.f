rtl/wr_dma/mcs_wr_ring.sv
rtl/wr_dma/mcs_window_writer.sv
rtl/wr_dma/mcs_wr_dma.sv
