[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_trig_pkg.sv rtl/ctdc_dec_pkg.sv rtl/ctdc_acq_pkg.sv rtl/ctdc_acq_write.sv rtl/ctdc_acq_seg.sv ctdc_acq_own_checks.sv ctdc_acq_own_formal.sv ctdc_acq_record_formal.sv --top ctdc_acq_record_formal
flatten
prep -top ctdc_acq_record_formal

# The ownership checks of the writer's checker belong to the ownership proof.
select -assert-count 13 */*_A
select -set owned */*OwnWrite_A */*WriteNotRead_A
select -assert-count 2 @owned
chformal -assert -remove @owned

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv ../rtl/ctdc_trig_pkg.sv
rtl/ctdc_dec_pkg.sv ../rtl/ctdc_dec_pkg.sv
rtl/ctdc_acq_pkg.sv ../rtl/ctdc_acq_pkg.sv
rtl/ctdc_acq_write.sv ../rtl/ctdc_acq_write.sv
rtl/ctdc_acq_seg.sv ../rtl/ctdc_acq_seg.sv
ctdc_acq_own_checks.sv
ctdc_acq_own_formal.sv
ctdc_acq_record_formal.sv
