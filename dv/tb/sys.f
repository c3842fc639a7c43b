--timescale 1fs/1fs
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_acq_pkg.sv
rtl/ctdc_merge_pkg.sv
rtl/ctdc_seq_pkg.sv
rtl/ctdc_ram_sp.sv
rtl/ctdc_ram_2p.sv
rtl/ctdc_rst_sync.sv
rtl/ctdc_ingress.sv
rtl/ctdc_lut_pkg.sv
rtl/ctdc_lut_check.sv
rtl/ctdc_lut_channel.sv
rtl/ctdc_lut.sv
rtl/ctdc_drift_pkg.sv
rtl/ctdc_gain_mul.sv
rtl/ctdc_divider.sv
rtl/ctdc_drift_acc.sv
rtl/ctdc_drift.sv
rtl/ctdc_lane_stage.sv
rtl/ctdc_sort.sv
rtl/ctdc_stream_fifo.sv
rtl/ctdc_merge.sv
rtl/ctdc_hist_pkg.sv
rtl/ctdc_cdf_pkg.sv
rtl/ctdc_hist.sv
rtl/ctdc_cdf.sv
rtl/ctdc_arm.sv
rtl/ctdc_sched.sv
rtl/ctdc_regs_irq.sv
rtl/ctdc_regs_win.sv
rtl/ctdc_regs.sv
rtl/ctdc_seq.sv
rtl/ctdc_top.sv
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
dv/tb/ctdc_sys_pkg.sv
dv/tb/ctdc_macro_bfm.sv
dv/tb/ctdc_apb_bfm.sv
dv/tb/ctdc_axis_sink.sv
dv/tb/ctdc_scoreboard.sv
dv/tb/ctdc_acq_scoreboard.sv
dv/tb/ctdc_sys_adc.sv
dv/tb/tb_ctdc_sys.sv
formal/ctdc_checks.sv
formal/ctdc_acq_own_checks.sv
formal/ctdc_acq_stream_checks.sv
