+incdir+rtl/include
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_trig_recip_pkg.sv
rtl/ctdc_trig_interp.sv
dv/unit/trig_interp/tb_ctdc_trig_interp.sv
