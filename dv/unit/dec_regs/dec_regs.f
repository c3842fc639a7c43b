+incdir+rtl/include
+incdir+dv/unit
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_dec_pkg.sv
rtl/ctdc_dec_regs.sv
dv/unit/ctdc_tb_watchdog.sv
dv/unit/dec_regs/tb_ctdc_dec_regs.sv
