rtl/commit/mcs_dispatch.sv
rtl/commit/mcs_result_queue.sv
rtl/commit/mcs_agg.sv
