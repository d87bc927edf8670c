rtl/core/mcs_pkg.sv
rtl/commit/mcs_carry_select.sv
rtl/pred/mcs_div64.sv
rtl/pred/mcs_div_port.sv
dv/unit/div64/tb_div_port.sv
