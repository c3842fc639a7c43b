--timescale 1fs/1fs
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_dec_pkg.sv
rtl/ctdc_rst_sync.sv
rtl/ctdc_dec_in.sv
rtl/ctdc_dec_reduce.sv
rtl/ctdc_dec_pack.sv
rtl/ctdc_dec_ts.sv
rtl/ctdc_dec_regs.sv
rtl/ctdc_dec_top.sv
dv/tb/ctdc_tb_clock.sv
dv/tb/ctdc_dec_ref_pkg.sv
dv/tb/ctdc_trig_adc_bfm.sv
dv/tb/ctdc_apb_bfm.sv
dv/tb/ctdc_acq_tdc_bfm.sv
dv/tb/ctdc_acq_trig_bfm.sv
dv/tb/ctdc_dec_scoreboard.sv
dv/tb/tb_ctdc_dec.sv
