# The writer is proven unbounded by k-induction at depth 4, for areas of one to seven windows
# at any 32-byte aligned base, times below 16 and two writes at most without their response.
# Areas of 2^36 bytes or more, whose window count the writer holds at 2^32 - 1, are left out.
[options]
mode prove
depth 4
timeout 3600

[engines]
smtbmc yices

[script]
read_slang --top fv_window_writer mcs_pkg.sv mcs_fifo.sv mcs_window_writer.sv fv_window_writer.sv
prep -top fv_window_writer
flatten
memory_map
zinit
opt -full
opt_dff -sat
opt_clean

[files]
@SRC@/mcs_pkg.sv
@SRC@/mcs_fifo.sv
@SRC@/mcs_window_writer.sv
@SRC@/fv_window_writer.sv
