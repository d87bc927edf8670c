rtl/core/mcs_pkg.sv
rtl/prim/mcs_ram_1r1w.sv
rtl/prim/mcs_fifo.sv
rtl/commit/mcs_carry_select.sv
rtl/models/fakeregfile_128x64.sv
rtl/lane/mcs_lane_pkg.sv
rtl/lane/mcs_lane_predecode.sv
rtl/lane/mcs_lane_window.sv
rtl/lane/mcs_lane_parse.sv
rtl/lane/mcs_lane_xor.sv
rtl/lane/mcs_lane_extract.sv
rtl/lane/mcs_lane_range.sv
rtl/lane/mcs_lane_decode.sv
rtl/lane/mcs_lane.sv
dv/unit/lane/tb_lane.sv
