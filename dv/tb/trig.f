--timescale 1fs/1fs
+incdir+dv/tb
+incdir+dv/tests
formal/ctdc_trig_serial_checks.sv
dv/tb/ctdc_trig_ref_pkg.sv
dv/tb/ctdc_trig_adc_bfm.sv
dv/tb/ctdc_apb_bfm.sv
dv/tb/ctdc_trig_scoreboard.sv
dv/tb/ctdc_tb_clock.sv
dv/tb/tb_ctdc_trig.sv
