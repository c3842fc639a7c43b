[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I rtl/include --blackboxed-module ctdc_ram_sp rtl/ctdc_pkg.sv rtl/ctdc_ram_sp.sv rtl/ctdc_lut_pkg.sv rtl/ctdc_lut_check.sv rtl/ctdc_lut_channel.sv ctdc_lut_order_formal.sv --top ctdc_lut_order_formal
cutpoint -blackbox
prep -top ctdc_lut_order_formal
flatten
cutpoint w:gen_copy*.u_channel.mul_product_q

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_ram_sp.sv ../rtl/ctdc_ram_sp.sv
rtl/ctdc_lut_pkg.sv ../rtl/ctdc_lut_pkg.sv
rtl/ctdc_lut_check.sv ../rtl/ctdc_lut_check.sv
rtl/ctdc_lut_channel.sv ../rtl/ctdc_lut_channel.sv
ctdc_lut_order_formal.sv
