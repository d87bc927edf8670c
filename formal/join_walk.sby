# The walk is checked by bounded model check to depth 17, for lists of up to four windows at any
# 32-byte aligned base below 4 KiB, 4-bit times and one faulty beat or none. By step 14 a candidate
# leaves with two windows after a restart, and the walk stops at a bad window after a candidate
# with windows has left. Deeper runs grow about twofold a cycle.
[options]
mode bmc
depth 17
timeout 3600

[engines]
abc bmc3

[script]
read_slang --top fv_join_walk mcs_pkg.sv fakeregfile_128x64.sv mcs_ram_1r1w.sv mcs_fifo.sv mcs_join_walk.sv fv_join_walk.sv
prep -top fv_join_walk
flatten
memory_map
zinit
opt -full
opt_dff -sat
opt_clean

[files]
@SRC@/mcs_pkg.sv
@SRC@/fakeregfile_128x64.sv
@SRC@/mcs_ram_1r1w.sv
@SRC@/mcs_fifo.sv
@SRC@/mcs_join_walk.sv
@SRC@/fv_join_walk.sv
