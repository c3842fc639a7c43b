+incdir+rtl/include
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_trig_prefix.sv
rtl/ctdc_trig_front.sv
rtl/ctdc_trig_width.sv
dv/unit/trig_prefix/tb_ctdc_trig_prefix.sv
