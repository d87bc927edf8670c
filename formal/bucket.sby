[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
timeout 2400

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang --top fv_bucket mcs_pkg.sv mcs_ram_1r1w.sv mcs_fifo.sv mcs_carry_select.sv mcs_bucket_ring.sv mcs_bucket_table.sv mcs_agg.sv fv_bucket.sv
prep -top fv_bucket
flatten
memory_map
zinit
opt -full
opt_dff -sat
opt_clean

[files]
@SRC@/mcs_pkg.sv
@SRC@/mcs_ram_1r1w.sv
@SRC@/mcs_fifo.sv
@SRC@/mcs_carry_select.sv
@SRC@/mcs_bucket_ring.sv
@SRC@/mcs_bucket_table.sv
@SRC@/mcs_agg.sv
@SRC@/fv_bucket.sv
