[tasks]
count
compact
history

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
~history: read_slang -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_trig_pkg.sv rtl/ctdc_trig_serial.sv ctdc_trig_serial_checks.sv ctdc_trig_serial_formal.sv --top ctdc_trig_serial_formal
history: read_slang -D CTDC_SERIAL_HISTORY -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_trig_pkg.sv rtl/ctdc_trig_serial.sv ctdc_trig_serial_checks.sv ctdc_trig_serial_formal.sv --top ctdc_trig_serial_formal
flatten
compact: cutpoint w:u_dut.below w:u_dut.total
history: cutpoint w:u_dut.slot_bit_q w:u_dut.slot_lane_q w:u_dut.slots_q
prep -top ctdc_trig_serial_formal

# The count task proves the clock flags and the prefix count. The compaction task cuts the
# prefix count and takes its check as given. The history task cuts the slot register, whose
# count the other two tasks prove to stay at or below MaxBits.
select -assert-count 9 */*_A
count: select -set proved */*ClockFlags_A */*ClockCount_A
compact: select -set proved */*SlotBits_A */*SlotLanes_A */*SlotCount_A
history: select -set proved */*HistoryShift_A */*BitCount_A */*SlotMatch_A */*SerialLanes_A
count: select -assert-count 2 @proved
compact: select -assert-count 3 @proved
history: select -assert-count 4 @proved
compact: chformal -assert -assert2assume */*ClockCount_A
chformal -assert -remove */*_A @proved %d

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv ../rtl/ctdc_trig_pkg.sv
rtl/ctdc_trig_serial.sv ../rtl/ctdc_trig_serial.sv
ctdc_trig_serial_checks.sv
ctdc_trig_serial_formal.sv
