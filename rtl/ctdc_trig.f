+incdir+rtl/include
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_trig_recip_pkg.sv
rtl/ctdc_rst_sync.sv
rtl/ctdc_trig_prefix.sv
rtl/ctdc_trig_front.sv
rtl/ctdc_trig_width.sv
rtl/ctdc_trig_serial.sv
rtl/ctdc_trig_accept.sv
rtl/ctdc_trig_interp.sv
rtl/ctdc_trig_regs_stat.sv
rtl/ctdc_trig_regs.sv
rtl/ctdc_trig_top.sv
