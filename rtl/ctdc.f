+incdir+rtl/include
rtl/ctdc_pkg.sv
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
rtl/ctdc_gain_mul.sv
rtl/ctdc_divider.sv
rtl/ctdc_drift_acc.sv
rtl/ctdc_drift.sv
rtl/ctdc_lane_stage.sv
rtl/ctdc_sort.sv
rtl/ctdc_stream_fifo.sv
rtl/ctdc_merge.sv
rtl/ctdc_hist.sv
rtl/ctdc_cdf.sv
rtl/ctdc_arm.sv
rtl/ctdc_sched.sv
rtl/ctdc_regs_irq.sv
rtl/ctdc_regs_win.sv
rtl/ctdc_regs.sv
rtl/ctdc_seq.sv
rtl/ctdc_top.sv
