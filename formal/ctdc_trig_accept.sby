[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_trig_pkg.sv rtl/ctdc_trig_accept.sv ctdc_trig_accept_formal.sv --top ctdc_trig_accept_formal
prep -top ctdc_trig_accept_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv ../rtl/ctdc_trig_pkg.sv
rtl/ctdc_trig_accept.sv ../rtl/ctdc_trig_accept.sv
ctdc_trig_accept_formal.sv
