# covers of the window writer's wrapper, a job of its own so that it shares no status
# database with the proof
[options]
mode cover
depth 12
timeout 3600

[engines]
smtbmc boolector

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
