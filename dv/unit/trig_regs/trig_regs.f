+incdir+rtl/include
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_trig_regs_stat.sv
rtl/ctdc_trig_regs.sv
dv/unit/trig_regs/tb_ctdc_trig_regs.sv
