[tasks]
tiling
values
cover
divider

[options]
tiling: mode bmc
tiling: depth 14
values: mode bmc
values: depth 10
cover: mode cover
cover: depth 20
divider: mode prove
divider: depth 8
timeout 3600

[engines]
tiling: abc bmc3
values: abc bmc3
cover: smtbmc boolector
divider: smtbmc yices

[script]
tiling: read_slang -D FV_TILING --top fv_ramp_split mcs_pkg.sv mcs_pred_pkg.sv mcs_ram_1r1w.sv mcs_fifo.sv mcs_carry_select.sv mcs_cross_div.sv mcs_ramp_split.sv fv_ramp_split.sv
values: read_slang -D FV_VALUES --top fv_ramp_split mcs_pkg.sv mcs_pred_pkg.sv mcs_ram_1r1w.sv mcs_fifo.sv mcs_carry_select.sv mcs_cross_div.sv mcs_ramp_split.sv fv_ramp_split.sv
cover: read_slang --top fv_ramp_split mcs_pkg.sv mcs_pred_pkg.sv mcs_ram_1r1w.sv mcs_fifo.sv mcs_carry_select.sv mcs_cross_div.sv mcs_ramp_split.sv fv_ramp_split.sv
divider: read_slang -D FV_DIVIDER --top fv_ramp_split mcs_pkg.sv mcs_pred_pkg.sv mcs_ram_1r1w.sv mcs_fifo.sv mcs_carry_select.sv mcs_cross_div.sv mcs_ramp_split.sv fv_ramp_split.sv
prep -top fv_ramp_split
~divider: cutpoint w:u_dut.u_div.quotient_o w:u_dut.u_div.remainder_o
flatten
memory_map
zinit
opt -full
opt_dff -sat
opt_clean

[files]
@SRC@/mcs_pkg.sv
@SRC@/mcs_pred_pkg.sv
@SRC@/mcs_ram_1r1w.sv
@SRC@/mcs_fifo.sv
@SRC@/mcs_carry_select.sv
@SRC@/mcs_cross_div.sv
@SRC@/mcs_ramp_split.sv
@SRC@/fv_ramp_split.sv
