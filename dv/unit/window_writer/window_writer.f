rtl/core/mcs_pkg.sv
rtl/prim/mcs_fifo.sv
rtl/prim/mcs_ram_1r1w.sv
rtl/models/fakeregfile_128x64.sv
rtl/wr_dma/mcs_window_writer.sv
dv/unit/window_writer/tb_window_writer.sv
