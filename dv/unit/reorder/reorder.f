rtl/core/mcs_pkg.sv
rtl/prim/mcs_ram_1r1w.sv
rtl/prim/mcs_fifo.sv
rtl/models/fakeregfile_128x64.sv
rtl/commit/mcs_carry_select.sv
rtl/commit/mcs_dispatch.sv
rtl/commit/mcs_result_queue.sv
rtl/commit/mcs_reorder.sv
rtl/commit/mcs_merge.sv
rtl/commit/mcs_pattern.sv
rtl/commit/mcs_bucket_ring.sv
rtl/commit/mcs_bucket_table.sv
rtl/commit/mcs_agg.sv
dv/unit/reorder/tb_reorder.sv
