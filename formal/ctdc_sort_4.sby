[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_lane_stage.sv rtl/ctdc_sort.sv ctdc_sort_formal.sv --top ctdc_sort_formal -G NumLanes=4
prep -top ctdc_sort_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_lane_stage.sv ../rtl/ctdc_lane_stage.sv
rtl/ctdc_sort.sv ../rtl/ctdc_sort.sv
ctdc_sort_formal.sv
