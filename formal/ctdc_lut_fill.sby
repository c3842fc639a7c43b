[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I rtl/include --blackboxed-module ctdc_ram_sp rtl/ctdc_pkg.sv rtl/ctdc_ram_sp.sv rtl/ctdc_lut_pkg.sv rtl/ctdc_lut_check.sv rtl/ctdc_lut_channel.sv rtl/ctdc_lut.sv ctdc_lut_fill_formal.sv --top ctdc_lut_fill_formal
cutpoint -blackbox
prep -top ctdc_lut_fill_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_ram_sp.sv ../rtl/ctdc_ram_sp.sv
rtl/ctdc_lut_pkg.sv ../rtl/ctdc_lut_pkg.sv
rtl/ctdc_lut_check.sv ../rtl/ctdc_lut_check.sv
rtl/ctdc_lut_channel.sv ../rtl/ctdc_lut_channel.sv
rtl/ctdc_lut.sv ../rtl/ctdc_lut.sv
ctdc_lut_fill_formal.sv
