rtl/lane/mcs_lane_pkg.sv
rtl/lane/mcs_lane_predecode.sv
rtl/lane/mcs_lane_window.sv
rtl/lane/mcs_lane_parse.sv
rtl/lane/mcs_lane_xor.sv
rtl/lane/mcs_lane_extract.sv
rtl/lane/mcs_lane_range.sv
rtl/lane/mcs_lane_decode.sv
rtl/lane/mcs_lane.sv
