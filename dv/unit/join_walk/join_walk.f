rtl/core/mcs_pkg.sv
rtl/prim/mcs_ram_1r1w.sv
rtl/prim/mcs_fifo.sv
rtl/models/fakeregfile_128x64.sv
rtl/scan/mcs_join_walk.sv
dv/unit/join_walk/tb_join_walk.sv
