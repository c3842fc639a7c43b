--timescale 1fs/1fs
+incdir+rtl/include
+incdir+dv/unit
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
dv/tb/ctdc_trig_adc_bfm.sv
dv/unit/ctdc_tb_watchdog.sv
dv/unit/trig_bfm/tb_ctdc_trig_bfm.sv
