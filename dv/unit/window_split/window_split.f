rtl/core/mcs_pkg.sv
rtl/pred/mcs_pred_pkg.sv
rtl/prim/mcs_ram_1r1w.sv
rtl/prim/mcs_fifo.sv
rtl/prim/mcs_skid.sv
rtl/models/fakeregfile_128x64.sv
rtl/commit/mcs_carry_select.sv
rtl/pred/mcs_cross_div.sv
rtl/pred/mcs_window_queue.sv
rtl/pred/mcs_window_part.sv
rtl/pred/mcs_window_split.sv
rtl/err/mcs_watchdog.sv
dv/unit/window_split/tb_window_split.sv
