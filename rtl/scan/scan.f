rtl/scan/mcs_crc32c.sv
