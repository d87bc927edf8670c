[tasks]
induct
cover

[options]
induct: mode prove
induct: depth 4
cover: mode cover
cover: depth 12
timeout 2400

[engines]
smtbmc yices

[script]
read_slang --top fv_flush mcs_pkg.sv mcs_pred_pkg.sv mcs_fifo.sv mcs_result_build.sv mcs_result_build_mutant.sv fv_flush.sv
prep -top fv_flush
flatten
memory_map
opt -full
opt_clean

[files]
@SRC@/mcs_pkg.sv
@SRC@/mcs_pred_pkg.sv
@SRC@/mcs_fifo.sv
@SRC@/mcs_result_build.sv
@SRC@/mcs_result_build_mutant.sv
fv_flush.sv
