+incdir+rtl/include
+incdir+dv/unit
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_dec_pkg.sv
rtl/ctdc_acq_pkg.sv
rtl/ctdc_acq_regs_stat.sv
rtl/ctdc_acq_regs.sv
dv/unit/ctdc_tb_watchdog.sv
dv/unit/acq_regs/tb_ctdc_acq_regs.sv
