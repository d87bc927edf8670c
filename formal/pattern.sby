[tasks]
prove
stall
cover

[options]
prove: mode prove
prove: depth 6
stall: mode bmc
stall: depth 17
cover: mode cover
cover: depth 24
timeout 3600

[engines]
prove: smtbmc yices
stall: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang --top fv_pattern mcs_pkg.sv mcs_carry_select.sv mcs_pattern.sv fv_pattern.sv
stall: read_slang -D FV_STALL --top fv_pattern mcs_pkg.sv mcs_carry_select.sv mcs_pattern.sv fv_pattern.sv
cover: read_slang -D FV_COVER --top fv_pattern mcs_pkg.sv mcs_carry_select.sv mcs_pattern.sv fv_pattern.sv
prep -top fv_pattern
flatten
memory_map
zinit
opt -full
opt_dff -sat
opt_clean

[files]
@SRC@/mcs_pkg.sv
@SRC@/mcs_carry_select.sv
@SRC@/mcs_pattern.sv
@SRC@/fv_pattern.sv
