rtl/rd_dma/mcs_rd_arb.sv
rtl/rd_dma/mcs_rd_split.sv
rtl/rd_dma/mcs_rd_window.sv
rtl/rd_dma/mcs_rd_reasm.sv
rtl/rd_dma/mcs_rd_skip.sv
rtl/rd_dma/mcs_rd_dma.sv
