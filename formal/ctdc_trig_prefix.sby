[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/ctdc_trig_prefix.sv ctdc_trig_prefix_formal.sv --top ctdc_trig_prefix_formal -G NumLanes=32
prep -top ctdc_trig_prefix_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_trig_prefix.sv ../rtl/ctdc_trig_prefix.sv
ctdc_trig_prefix_formal.sv
