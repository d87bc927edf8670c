rtl/core/mcs_pkg.sv
rtl/pred/mcs_pred_pkg.sv
rtl/pred/mcs_agg_lane.sv
dv/unit/agg_lane/tb_agg_lane.sv
