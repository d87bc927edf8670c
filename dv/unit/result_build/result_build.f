rtl/core/mcs_pkg.sv
rtl/pred/mcs_pred_pkg.sv
rtl/prim/mcs_fifo.sv
rtl/prim/mcs_ram_1r1w.sv
rtl/pred/mcs_result_build.sv
dv/unit/result_build/tb_result_build.sv
