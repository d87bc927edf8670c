rtl/core/mcs_pkg.sv
rtl/pred/mcs_pred_pkg.sv
rtl/commit/mcs_carry_select.sv
rtl/pred/mcs_cross_div.sv
dv/unit/cross_div/tb_cross_div.sv
