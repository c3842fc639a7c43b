[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_ram_sp.sv rtl/ctdc_hist_pkg.sv rtl/ctdc_hist.sv ctdc_hist_formal.sv --top ctdc_hist_formal
prep -top ctdc_hist_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_ram_sp.sv ../rtl/ctdc_ram_sp.sv
rtl/ctdc_hist_pkg.sv ../rtl/ctdc_hist_pkg.sv
rtl/ctdc_hist.sv ../rtl/ctdc_hist.sv
ctdc_hist_formal.sv
