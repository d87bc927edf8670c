# The walk is checked by bounded model check to depth 17, for lists of up to four windows at any
# 32-byte aligned base below 4 KiB, 4-bit times and one faulty beat or none. By step 14 a candidate
# leaves with two windows after a restart, and the walk stops at a bad window after a candidate
# with windows has left. Deeper runs grow about twofold a cycle.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 16
timeout 3600

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top fv_join_walk mcs_pkg.sv fakeregfile_128x64.sv mcs_ram_1r1w.sv mcs_fifo.sv mcs_join_walk.sv fv_join_walk.sv
prep -top fv_join_walk
flatten
bmc: memory_map
cover: memory -nomap
zinit
opt -full
bmc: opt_dff -sat
opt_clean

[files]
@SRC@/mcs_pkg.sv
@SRC@/fakeregfile_128x64.sv
@SRC@/mcs_ram_1r1w.sv
@SRC@/mcs_fifo.sv
@SRC@/mcs_join_walk.sv
@SRC@/fv_join_walk.sv
