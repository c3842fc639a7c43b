[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_merge_pkg.sv rtl/ctdc_arm.sv ctdc_checks.sv ctdc_arm_formal.sv --top ctdc_arm_formal
prep -top ctdc_arm_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_merge_pkg.sv ../rtl/ctdc_merge_pkg.sv
rtl/ctdc_arm.sv ../rtl/ctdc_arm.sv
ctdc_checks.sv
ctdc_arm_formal.sv
