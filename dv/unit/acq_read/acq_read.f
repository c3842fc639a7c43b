+incdir+rtl/include
+incdir+dv/unit
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_dec_pkg.sv
rtl/ctdc_acq_pkg.sv
rtl/ctdc_acq_read.sv
dv/unit/ctdc_tb_watchdog.sv
dv/unit/acq_read/tb_ctdc_acq_read.sv
formal/ctdc_acq_own_checks.sv
formal/ctdc_acq_stream_checks.sv
