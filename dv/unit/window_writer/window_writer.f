rtl/core/mcs_pkg.sv
rtl/wr_dma/mcs_window_writer.sv
dv/unit/window_writer/tb_window_writer.sv
