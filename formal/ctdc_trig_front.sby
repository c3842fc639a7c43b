[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_trig_pkg.sv rtl/ctdc_trig_prefix.sv rtl/ctdc_trig_front.sv ctdc_trig_front_formal.sv --top ctdc_trig_front_formal
prep -top ctdc_trig_front_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv ../rtl/ctdc_trig_pkg.sv
rtl/ctdc_trig_prefix.sv ../rtl/ctdc_trig_prefix.sv
rtl/ctdc_trig_front.sv ../rtl/ctdc_trig_front.sv
ctdc_trig_front_formal.sv
