rtl/scan/mcs_crc32c.sv
rtl/scan/mcs_hdr_check.sv
rtl/scan/mcs_zone_eval.sv
rtl/scan/mcs_cand_check.sv
rtl/scan/mcs_cand_walk.sv
rtl/scan/mcs_dir_scan.sv
rtl/scan/mcs_join_walk.sv
rtl/scan/mcs_integrity.sv
