# The splitter's parts are checked by bounded model check to depth 12, in which the first part
# of a cut element reaches the output at step 11. The divider is proven by k-induction. The cover
# task also lets end elements through, so that a timed-out block can end.
[tasks]
bounded
cover
divider

[options]
bounded: mode bmc
bounded: depth 12
cover: mode cover
cover: depth 16
divider: mode prove
divider: depth 8
timeout 3600

[engines]
bounded: abc bmc3
cover: smtbmc boolector
divider: smtbmc yices

[script]
bounded: read_slang --top fv_window_split mcs_pkg.sv mcs_pred_pkg.sv mcs_ram_1r1w.sv mcs_fifo.sv mcs_skid.sv mcs_carry_select.sv mcs_cross_div.sv mcs_window_part.sv mcs_window_split.sv fv_window_split.sv
cover: read_slang -D FV_COVER --top fv_window_split mcs_pkg.sv mcs_pred_pkg.sv mcs_ram_1r1w.sv mcs_fifo.sv mcs_skid.sv mcs_carry_select.sv mcs_cross_div.sv mcs_window_part.sv mcs_window_split.sv fv_window_split.sv
divider: read_slang -D FV_DIVIDER --top fv_window_split mcs_pkg.sv mcs_pred_pkg.sv mcs_ram_1r1w.sv mcs_fifo.sv mcs_skid.sv mcs_carry_select.sv mcs_cross_div.sv mcs_window_part.sv mcs_window_split.sv fv_window_split.sv
prep -top fv_window_split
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
@SRC@/mcs_skid.sv
@SRC@/mcs_carry_select.sv
@SRC@/mcs_cross_div.sv
@SRC@/mcs_window_part.sv
@SRC@/mcs_window_split.sv
@SRC@/fv_window_split.sv
