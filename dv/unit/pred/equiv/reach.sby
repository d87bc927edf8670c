[tasks]
induct
cover

[options]
induct: mode prove
induct: depth 4
cover: mode cover
cover: depth 40
timeout 2400

[engines]
induct: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top fv_reach mcs_pkg.sv mcs_pred_pkg.sv mcs_float_key.sv mcs_pred_setup.sv mcs_bucket_cursor.sv mcs_pred_lane.sv fv_reach.sv
prep -top fv_reach
flatten
memory_map
opt -full
opt_clean

[files]
@SRC@/mcs_pkg.sv
@SRC@/mcs_pred_pkg.sv
@SRC@/mcs_float_key.sv
@SRC@/mcs_pred_setup.sv
@SRC@/mcs_bucket_cursor.sv
@SRC@/mcs_pred_lane.sv
fv_reach.sv
