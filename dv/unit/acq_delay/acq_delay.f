+incdir+rtl/include
+incdir+dv/unit
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_dec_pkg.sv
rtl/ctdc_acq_pkg.sv
rtl/ctdc_ram_sp.sv
rtl/ctdc_ram_2p.sv
rtl/ctdc_acq_delay.sv
dv/unit/ctdc_tb_watchdog.sv
dv/unit/acq_delay/tb_ctdc_acq_delay.sv
formal/ctdc_acq_stream_checks.sv
