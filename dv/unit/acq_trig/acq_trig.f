+incdir+rtl/include
+incdir+dv/unit
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_dec_pkg.sv
rtl/ctdc_acq_pkg.sv
rtl/ctdc_acq_trig.sv
dv/unit/ctdc_tb_watchdog.sv
dv/unit/acq_trig/tb_ctdc_acq_trig.sv
