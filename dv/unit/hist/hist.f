+incdir+rtl/include
+incdir+dv/unit
rtl/ctdc_pkg.sv
rtl/ctdc_ram_sp.sv
rtl/ctdc_hist_pkg.sv
rtl/ctdc_cdf_pkg.sv
rtl/ctdc_hist.sv
rtl/ctdc_cdf.sv
dv/unit/hist/tb_ctdc_hist.sv
