+incdir+rtl/include
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_dec_pkg.sv
rtl/ctdc_acq_pkg.sv
rtl/ctdc_ram_sp.sv
rtl/ctdc_ram_2p.sv
rtl/ctdc_rst_sync.sv
rtl/ctdc_acq_trig.sv
rtl/ctdc_acq_delay.sv
rtl/ctdc_acq_write.sv
rtl/ctdc_acq_seg.sv
rtl/ctdc_acq_mem.sv
rtl/ctdc_acq_read.sv
rtl/ctdc_acq_regs_stat.sv
rtl/ctdc_acq_regs.sv
rtl/ctdc_acq_top.sv
