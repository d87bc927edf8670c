UNIT_TESTS += dir_scan
dir_scan_TOP := tb_dir_scan
dir_scan_FILES := dv/unit/dir_scan/dir_scan.f
dir_scan_CPP = dv/unit/dir_scan/dir_main.cpp $(MODEL_SRCS)
dir_scan_ARGS :=
