[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_lut_pkg.sv rtl/ctdc_lut_check.sv ctdc_lut_check_formal.sv --top ctdc_lut_check_formal
prep -top ctdc_lut_check_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_lut_pkg.sv ../rtl/ctdc_lut_pkg.sv
rtl/ctdc_lut_check.sv ../rtl/ctdc_lut_check.sv
ctdc_lut_check_formal.sv
