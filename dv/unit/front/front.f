rtl/core/mcs_pkg.sv
rtl/prim/mcs_ram_1r1w.sv
rtl/prim/mcs_fifo.sv
rtl/front/mcs_regs.sv
rtl/front/mcs_sq_fetch.sv
rtl/front/mcs_cq_write.sv
rtl/front/mcs_irq.sv
rtl/front/mcs_job_ctrl.sv
rtl/front/mcs_front_end.sv
rtl/err/mcs_watchdog.sv
rtl/err/mcs_qlog.sv
rtl/err/mcs_err_mgr.sv
dv/unit/front/tb_front.sv
