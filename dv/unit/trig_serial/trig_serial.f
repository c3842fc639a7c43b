+incdir+rtl/include
+incdir+dv/unit
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_trig_serial.sv
dv/unit/ctdc_tb_watchdog.sv
dv/unit/trig_serial/tb_ctdc_trig_serial.sv
formal/ctdc_trig_serial_checks.sv
