+incdir+rtl/include
+incdir+dv/unit
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_dec_pkg.sv
rtl/ctdc_acq_pkg.sv
rtl/ctdc_acq_write.sv
rtl/ctdc_acq_seg.sv
dv/unit/ctdc_tb_watchdog.sv
dv/unit/acq_write/tb_ctdc_acq_write.sv
formal/ctdc_acq_own_checks.sv
