[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_cdf_pkg.sv rtl/ctdc_cdf.sv ctdc_cdf_formal.sv --top ctdc_cdf_formal
prep -top ctdc_cdf_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_cdf_pkg.sv ../rtl/ctdc_cdf_pkg.sv
rtl/ctdc_cdf.sv ../rtl/ctdc_cdf.sv
ctdc_cdf_formal.sv
