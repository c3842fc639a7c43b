--timescale 1fs/1fs
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_trig_recip_pkg.sv
rtl/ctdc_dec_pkg.sv
rtl/ctdc_acq_pkg.sv
rtl/ctdc_rst_sync.sv
rtl/ctdc_ram_sp.sv
rtl/ctdc_ram_2p.sv
rtl/ctdc_acq_trig.sv
rtl/ctdc_acq_delay.sv
rtl/ctdc_acq_write.sv
rtl/ctdc_acq_seg.sv
rtl/ctdc_acq_mem.sv
rtl/ctdc_acq_read.sv
rtl/ctdc_acq_regs_stat.sv
rtl/ctdc_acq_regs.sv
rtl/ctdc_acq_top.sv
rtl/ctdc_trig_prefix.sv
rtl/ctdc_trig_front.sv
rtl/ctdc_trig_width.sv
rtl/ctdc_trig_serial.sv
rtl/ctdc_trig_accept.sv
rtl/ctdc_trig_interp.sv
rtl/ctdc_trig_regs_stat.sv
rtl/ctdc_trig_regs.sv
rtl/ctdc_trig_top.sv
dv/tb/ctdc_tb_clock.sv
dv/tb/ctdc_acq_ref_pkg.sv
dv/tb/ctdc_trig_adc_bfm.sv
dv/tb/ctdc_apb_bfm.sv
dv/tb/ctdc_axis_sink.sv
dv/tb/ctdc_acq_tdc_bfm.sv
dv/tb/ctdc_acq_trig_bfm.sv
dv/tb/ctdc_acq_scoreboard.sv
dv/tb/tb_ctdc_acq.sv
formal/ctdc_acq_own_checks.sv
formal/ctdc_acq_stream_checks.sv
