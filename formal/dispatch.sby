[options]
mode prove
timeout 1200

[engines]
abc pdr

[script]
read_slang --top fv_dispatch -G JoinJobs=0 mcs_pkg.sv mcs_fifo.sv mcs_carry_select.sv mcs_dispatch.sv fv_dispatch.sv
prep -top fv_dispatch
flatten
memory_map
zinit
opt -full
opt_dff -sat
opt_clean

[files]
@SRC@/mcs_pkg.sv
@SRC@/mcs_fifo.sv
@SRC@/mcs_carry_select.sv
@SRC@/mcs_dispatch.sv
@SRC@/fv_dispatch.sv
