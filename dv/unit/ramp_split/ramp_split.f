rtl/core/mcs_pkg.sv
rtl/pred/mcs_pred_pkg.sv
rtl/prim/mcs_ram_1r1w.sv
rtl/prim/mcs_fifo.sv
rtl/commit/mcs_carry_select.sv
rtl/models/fakeregfile_128x64.sv
rtl/pred/mcs_cross_div.sv
rtl/pred/mcs_ramp_split.sv
dv/unit/ramp_split/tb_ramp_split.sv
