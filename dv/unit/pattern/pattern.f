rtl/core/mcs_pkg.sv
rtl/commit/mcs_carry_select.sv
rtl/commit/mcs_pattern.sv
dv/unit/pattern/tb_pattern.sv
