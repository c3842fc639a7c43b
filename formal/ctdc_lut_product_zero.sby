[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -I rtl/include -G CheckStep=0 rtl/ctdc_pkg.sv ctdc_lut_product_formal.sv --top ctdc_lut_product_formal
prep -top ctdc_lut_product_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
ctdc_lut_product_formal.sv
