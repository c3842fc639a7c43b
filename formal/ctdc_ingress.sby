[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_merge_pkg.sv rtl/ctdc_ingress.sv ctdc_checks.sv ctdc_ingress_formal.sv --top ctdc_ingress_formal
prep -top ctdc_ingress_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_merge_pkg.sv ../rtl/ctdc_merge_pkg.sv
rtl/ctdc_ingress.sv ../rtl/ctdc_ingress.sv
ctdc_checks.sv
ctdc_ingress_formal.sv
