--timescale 1fs/1fs
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests
-f rtl/ctdc.f
rtl/ctdc_trig_pkg.sv
rtl/ctdc_trig_recip_pkg.sv
rtl/ctdc_trig_prefix.sv
rtl/ctdc_trig_front.sv
rtl/ctdc_trig_width.sv
rtl/ctdc_trig_serial.sv
rtl/ctdc_trig_accept.sv
rtl/ctdc_trig_interp.sv
rtl/ctdc_trig_regs_stat.sv
rtl/ctdc_trig_regs.sv
rtl/ctdc_trig_top.sv
rtl/ctdc_dec_pkg.sv
rtl/ctdc_dec_in.sv
rtl/ctdc_dec_reduce.sv
rtl/ctdc_dec_pack.sv
rtl/ctdc_dec_ts.sv
rtl/ctdc_dec_regs.sv
rtl/ctdc_dec_top.sv
rtl/ctdc_acq_pkg.sv
rtl/ctdc_acq_trig.sv
rtl/ctdc_acq_delay.sv
rtl/ctdc_acq_write.sv
rtl/ctdc_acq_seg.sv
rtl/ctdc_acq_mem.sv
rtl/ctdc_acq_read.sv
rtl/ctdc_acq_regs_stat.sv
rtl/ctdc_acq_regs.sv
rtl/ctdc_acq_top.sv
dv/tb/ctdc_tb_clock.sv
dv/tb/ctdc_ref_pkg.sv
dv/tb/ctdc_acq_ref_pkg.sv
dv/tb/ctdc_dec_ref_pkg.sv
dv/tb/ctdc_sys_pkg.sv
dv/tb/ctdc_macro_bfm.sv
dv/tb/ctdc_apb_bfm.sv
dv/tb/ctdc_axis_sink.sv
dv/tb/ctdc_scoreboard.sv
dv/tb/ctdc_acq_scoreboard.sv
dv/tb/ctdc_dec_scoreboard.sv
dv/tb/ctdc_sys_adc.sv
dv/tb/tb_ctdc_sys_dec.sv
formal/ctdc_checks.sv
formal/ctdc_acq_own_checks.sv
formal/ctdc_acq_stream_checks.sv
