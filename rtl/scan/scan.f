rtl/scan/mcs_crc32c.sv
rtl/scan/mcs_integrity.sv
