rtl/core/mcs_pkg.sv
rtl/scan/mcs_crc32c.sv
dv/unit/crc32c/tb_crc32c.sv
