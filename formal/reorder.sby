[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 20
timeout 3600

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
prove: read_slang --top fv_reorder mcs_pkg.sv mcs_fifo.sv mcs_result_queue.sv mcs_reorder.sv fv_reorder.sv
bmc: read_slang -D FV_BOUNDED --top fv_reorder mcs_pkg.sv mcs_fifo.sv mcs_result_queue.sv mcs_reorder.sv fv_reorder.sv
prep -top fv_reorder
flatten
memory_map
zinit
opt -full
opt_dff -sat
opt_clean

[files]
@SRC@/mcs_pkg.sv
@SRC@/mcs_fifo.sv
@SRC@/mcs_result_queue.sv
@SRC@/mcs_reorder.sv
@SRC@/fv_reorder.sv
