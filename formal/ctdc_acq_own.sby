[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_trig_pkg.sv rtl/ctdc_dec_pkg.sv rtl/ctdc_acq_pkg.sv rtl/ctdc_acq_write.sv rtl/ctdc_acq_seg.sv rtl/ctdc_acq_read.sv ctdc_acq_own_checks.sv ctdc_acq_own_formal.sv --top ctdc_acq_own_formal
flatten
prep -top ctdc_acq_own_formal

# The record checks of the writer's checker belong to the record proof.
select -assert-count 8 */*_A
select -set proved */*OwnWrite_A */*WriteNotRead_A */*OwnRead_A */*OwnHeaderRead_A
select -assert-count 4 @proved
chformal -assert -remove */*_A @proved %d

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv ../rtl/ctdc_trig_pkg.sv
rtl/ctdc_dec_pkg.sv ../rtl/ctdc_dec_pkg.sv
rtl/ctdc_acq_pkg.sv ../rtl/ctdc_acq_pkg.sv
rtl/ctdc_acq_write.sv ../rtl/ctdc_acq_write.sv
rtl/ctdc_acq_seg.sv ../rtl/ctdc_acq_seg.sv
rtl/ctdc_acq_read.sv ../rtl/ctdc_acq_read.sv
ctdc_acq_own_checks.sv
ctdc_acq_own_formal.sv
