rtl/prim/mcs_rst_sync.sv
rtl/prim/mcs_ram_1r1w.sv
rtl/prim/mcs_ram_1rw.sv
rtl/prim/mcs_fifo.sv
rtl/prim/mcs_skid.sv
