rtl/core/mcs_pkg.sv
rtl/pred/mcs_pred_pkg.sv
rtl/pred/mcs_float_key.sv
rtl/pred/mcs_pred_setup.sv
dv/unit/ramp_split/tb_value_edges.sv
