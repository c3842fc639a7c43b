--timescale 1fs/1fs
+incdir+dv/tb
+incdir+dv/tests
dv/tb/ctdc_ref_pkg.sv
dv/tb/ctdc_macro_bfm.sv
dv/tb/ctdc_apb_bfm.sv
dv/tb/ctdc_axis_sink.sv
dv/tb/ctdc_scoreboard.sv
dv/tb/ctdc_tb_clock.sv
dv/tb/tb_ctdc.sv
formal/ctdc_checks.sv
