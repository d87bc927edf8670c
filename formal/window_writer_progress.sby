# With a dma that takes every write, the writer takes a window in every cycle of the B phase,
# proven unbounded by k-induction at the size of the window_writer job.
[options]
mode prove
depth 4
timeout 3600

[engines]
smtbmc yices

[script]
read_slang -D FV_PROGRESS --top fv_window_writer mcs_pkg.sv mcs_fifo.sv mcs_window_writer.sv fv_window_writer.sv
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
