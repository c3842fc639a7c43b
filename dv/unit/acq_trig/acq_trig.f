+incdir+rtl/include
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_acq_pkg.sv
rtl/ctdc_acq_trig.sv
dv/unit/acq_trig/tb_ctdc_acq_trig.sv
