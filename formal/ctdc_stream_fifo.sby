[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_merge_pkg.sv rtl/ctdc_ram_2p.sv rtl/ctdc_stream_fifo.sv ctdc_stream_fifo_formal.sv --top ctdc_stream_fifo_formal
prep -top ctdc_stream_fifo_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_merge_pkg.sv ../rtl/ctdc_merge_pkg.sv
rtl/ctdc_ram_2p.sv ../rtl/ctdc_ram_2p.sv
rtl/ctdc_stream_fifo.sv ../rtl/ctdc_stream_fifo.sv
ctdc_stream_fifo_formal.sv
