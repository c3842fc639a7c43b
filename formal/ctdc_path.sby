[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I rtl/include --blackboxed-module ctdc_ram_sp --blackboxed-module ctdc_ram_2p rtl/ctdc_pkg.sv rtl/ctdc_ram_sp.sv rtl/ctdc_ingress.sv rtl/ctdc_lut_pkg.sv rtl/ctdc_lut_check.sv rtl/ctdc_lut_channel.sv rtl/ctdc_lut.sv rtl/ctdc_drift_pkg.sv rtl/ctdc_gain_mul.sv rtl/ctdc_divider.sv rtl/ctdc_drift_acc.sv rtl/ctdc_drift.sv rtl/ctdc_merge_pkg.sv rtl/ctdc_lane_stage.sv rtl/ctdc_sort.sv rtl/ctdc_ram_2p.sv rtl/ctdc_stream_fifo.sv rtl/ctdc_merge.sv ctdc_checks.sv ctdc_ingress_formal.sv ctdc_path_formal.sv --top ctdc_path_formal
cutpoint -blackbox
prep -top ctdc_path_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_ram_sp.sv ../rtl/ctdc_ram_sp.sv
rtl/ctdc_ingress.sv ../rtl/ctdc_ingress.sv
rtl/ctdc_lut_pkg.sv ../rtl/ctdc_lut_pkg.sv
rtl/ctdc_lut_check.sv ../rtl/ctdc_lut_check.sv
rtl/ctdc_lut_channel.sv ../rtl/ctdc_lut_channel.sv
rtl/ctdc_lut.sv ../rtl/ctdc_lut.sv
rtl/ctdc_drift_pkg.sv ../rtl/ctdc_drift_pkg.sv
rtl/ctdc_gain_mul.sv ../rtl/ctdc_gain_mul.sv
rtl/ctdc_divider.sv ../rtl/ctdc_divider.sv
rtl/ctdc_drift_acc.sv ../rtl/ctdc_drift_acc.sv
rtl/ctdc_drift.sv ../rtl/ctdc_drift.sv
rtl/ctdc_merge_pkg.sv ../rtl/ctdc_merge_pkg.sv
rtl/ctdc_lane_stage.sv ../rtl/ctdc_lane_stage.sv
rtl/ctdc_sort.sv ../rtl/ctdc_sort.sv
rtl/ctdc_ram_2p.sv ../rtl/ctdc_ram_2p.sv
rtl/ctdc_stream_fifo.sv ../rtl/ctdc_stream_fifo.sv
rtl/ctdc_merge.sv ../rtl/ctdc_merge.sv
ctdc_checks.sv
ctdc_ingress_formal.sv
ctdc_path_formal.sv
