rtl/front/mcs_regs.sv
rtl/front/mcs_sq_fetch.sv
rtl/front/mcs_cq_write.sv
rtl/front/mcs_irq.sv
rtl/front/mcs_job_ctrl.sv
rtl/front/mcs_front_end.sv
