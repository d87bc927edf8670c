rtl/core/mcs_pkg.sv
rtl/commit/mcs_carry_select.sv
rtl/pred/mcs_div64.sv
dv/unit/div64/tb_div64.sv
