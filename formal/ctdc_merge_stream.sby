[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I rtl/include --blackboxed-module ctdc_ram_2p rtl/ctdc_pkg.sv rtl/ctdc_merge_pkg.sv rtl/ctdc_lane_stage.sv rtl/ctdc_sort.sv rtl/ctdc_ram_2p.sv rtl/ctdc_stream_fifo.sv rtl/ctdc_merge.sv ctdc_checks.sv ctdc_merge_stream_formal.sv --top ctdc_merge_stream_formal
cutpoint -blackbox
prep -top ctdc_merge_stream_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_merge_pkg.sv ../rtl/ctdc_merge_pkg.sv
rtl/ctdc_lane_stage.sv ../rtl/ctdc_lane_stage.sv
rtl/ctdc_sort.sv ../rtl/ctdc_sort.sv
rtl/ctdc_ram_2p.sv ../rtl/ctdc_ram_2p.sv
rtl/ctdc_stream_fifo.sv ../rtl/ctdc_stream_fifo.sv
rtl/ctdc_merge.sv ../rtl/ctdc_merge.sv
ctdc_checks.sv
ctdc_merge_stream_formal.sv
