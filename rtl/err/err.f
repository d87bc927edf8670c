rtl/err/mcs_watchdog.sv
rtl/err/mcs_qlog.sv
rtl/err/mcs_err_mgr.sv
