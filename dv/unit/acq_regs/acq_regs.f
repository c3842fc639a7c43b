+incdir+rtl/include
rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv
rtl/ctdc_acq_pkg.sv
rtl/ctdc_acq_regs_stat.sv
rtl/ctdc_acq_regs.sv
dv/unit/acq_regs/tb_ctdc_acq_regs.sv
