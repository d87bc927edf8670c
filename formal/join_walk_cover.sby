# covers of the window walk's wrapper, a job of its own so that it shares no status
# database with the bounded run
[options]
mode cover
depth 16
timeout 3600

[engines]
smtbmc yices

[script]
read_slang --top fv_join_walk mcs_pkg.sv fakeregfile_128x64.sv mcs_ram_1r1w.sv mcs_fifo.sv mcs_join_walk.sv fv_join_walk.sv
prep -top fv_join_walk
flatten
memory -nomap
zinit
opt -full
opt_clean

[files]
@SRC@/mcs_pkg.sv
@SRC@/fakeregfile_128x64.sv
@SRC@/mcs_ram_1r1w.sv
@SRC@/mcs_fifo.sv
@SRC@/mcs_join_walk.sv
@SRC@/fv_join_walk.sv
