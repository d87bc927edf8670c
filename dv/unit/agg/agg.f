rtl/core/mcs_pkg.sv
rtl/prim/mcs_ram_1r1w.sv
rtl/prim/mcs_fifo.sv
rtl/models/fakeregfile_128x64.sv
rtl/models/fakeram7_256x256.sv
rtl/commit/mcs_carry_select.sv
rtl/commit/mcs_bucket_ring.sv
rtl/commit/mcs_bucket_table.sv
rtl/commit/mcs_agg.sv
dv/unit/agg/tb_agg.sv
