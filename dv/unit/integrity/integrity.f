rtl/core/mcs_pkg.sv
rtl/prim/mcs_rst_sync.sv
rtl/prim/mcs_ram_1r1w.sv
rtl/prim/mcs_fifo.sv
rtl/scan/mcs_crc32c.sv
rtl/scan/mcs_integrity.sv
rtl/models/fakeregfile_128x64.sv
dv/unit/integrity/tb_integrity.sv
