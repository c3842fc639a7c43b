[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_trig_pkg.sv rtl/ctdc_dec_pkg.sv rtl/ctdc_acq_pkg.sv rtl/ctdc_ram_sp.sv rtl/ctdc_ram_2p.sv rtl/ctdc_acq_mem.sv ctdc_acq_stream_checks.sv ctdc_acq_slot_formal.sv --top ctdc_acq_slot_formal
prep -top ctdc_acq_slot_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv ../rtl/ctdc_trig_pkg.sv
rtl/ctdc_dec_pkg.sv ../rtl/ctdc_dec_pkg.sv
rtl/ctdc_acq_pkg.sv ../rtl/ctdc_acq_pkg.sv
rtl/ctdc_ram_sp.sv ../rtl/ctdc_ram_sp.sv
rtl/ctdc_ram_2p.sv ../rtl/ctdc_ram_2p.sv
rtl/ctdc_acq_mem.sv ../rtl/ctdc_acq_mem.sv
ctdc_acq_stream_checks.sv
ctdc_acq_slot_formal.sv
