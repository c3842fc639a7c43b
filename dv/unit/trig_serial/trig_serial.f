+incdir+rtl/include
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_trig_serial.sv
dv/unit/trig_serial/tb_ctdc_trig_serial.sv
formal/ctdc_trig_serial_checks.sv
