rtl/core/mcs_pkg.sv
rtl/prim/mcs_rst_sync.sv
rtl/prim/mcs_ram_1r1w.sv
rtl/prim/mcs_ram_1rw.sv
rtl/prim/mcs_fifo.sv
rtl/scan/mcs_crc32c.sv
rtl/scan/mcs_hdr_check.sv
rtl/scan/mcs_zone_eval.sv
rtl/scan/mcs_cand_check.sv
rtl/scan/mcs_cand_walk.sv
rtl/scan/mcs_dir_scan.sv
rtl/models/fakeregfile_128x64.sv
rtl/models/fakeram7_256x256.sv
dv/unit/dir_scan/tb_dir_scan.sv
