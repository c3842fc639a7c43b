[tasks]
order
data

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_trig_pkg.sv rtl/ctdc_dec_pkg.sv rtl/ctdc_acq_pkg.sv rtl/ctdc_acq_read.sv ctdc_acq_stream_checks.sv ctdc_acq_stream_formal.sv --top ctdc_acq_stream_formal
prep -top ctdc_acq_stream_formal

# The order task proves the packet checks without the tracked word. The data task proves the
# tracked word and its support, and takes the order checks and their support as given.
select -set track */*Track*_A
select -assert-count 13 @track
order: chformal -assert -remove @track
data: chformal -assert -assert2assume */* @track %d

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv ../rtl/ctdc_trig_pkg.sv
rtl/ctdc_dec_pkg.sv ../rtl/ctdc_dec_pkg.sv
rtl/ctdc_acq_pkg.sv ../rtl/ctdc_acq_pkg.sv
rtl/ctdc_acq_read.sv ../rtl/ctdc_acq_read.sv
ctdc_acq_stream_checks.sv
ctdc_acq_stream_formal.sv
