+incdir+rtl/include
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
