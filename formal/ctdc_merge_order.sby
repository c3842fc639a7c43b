[tasks]
order
last
pre
post
markers

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --single-unit -D CTDC_CHECK_HELD -I rtl/include --blackboxed-module ctdc_ram_2p rtl/ctdc_pkg.sv rtl/ctdc_merge_pkg.sv rtl/ctdc_lane_stage.sv rtl/ctdc_sort.sv rtl/ctdc_ram_2p.sv rtl/ctdc_stream_fifo.sv rtl/ctdc_merge.sv ctdc_checks.sv ctdc_merge_order_formal.sv --top ctdc_merge_order_formal
cutpoint -blackbox
flatten
cutpoint w:u_dut.tp_q w:u_dut.group_size_q w:u_dut.base_q w:u_dut.offset_q
prep -top ctdc_merge_order_formal

# Each task keeps the assertions of its own checks. Every check stays assumed as it held a
# cycle earlier, and the order task also assumes the other checks in the same cycle, which no
# other task does with the order check.
order: select -set proved */*StreamWriteOrder_A
last: select -set proved */*LastBeforeBase_A
pre: select -set proved */*PreBeforeBase_A */*PreAfterLast_A
post: select -set proved */*PostBeforeBase_A
markers: select -set proved */*_A */*StreamWriteOrder_A %d */*BeforeBase_A %d */*PreAfterLast_A %d
select -assert-count 14 */*_A
select -assert-count 14 */*.Held_M
order: select -assert-count 1 @proved
last: select -assert-count 1 @proved
pre: select -assert-count 2 @proved
post: select -assert-count 1 @proved
markers: select -assert-count 9 @proved
select -set given */*_A @proved %d
order: chformal -assert -assert2assume @given
chformal -assert -remove @given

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
ctdc_merge_order_formal.sv
