[gold]
read_slang -I rtl/include -G NumCh=2 -G NumEng=1 --blackboxed-module ctdc_regs_irq --blackboxed-module ctdc_regs_win rtl/ctdc_pkg.sv rtl/ctdc_seq_pkg.sv rtl/ctdc_regs_irq.sv rtl/ctdc_regs_win.sv rtl/ctdc_regs.sv --top ctdc_regs
prep -top ctdc_regs
memory_map

[gate]
read_slang -I rtl/include -G NumCh=2 -G NumEng=1 --blackboxed-module ctdc_regs_irq --blackboxed-module ctdc_regs_win rtl/ctdc_pkg.sv rtl/ctdc_seq_pkg.sv rtl/ctdc_regs_irq.sv rtl/ctdc_regs_win.sv mutant/ctdc_regs.sv --top ctdc_regs
prep -top ctdc_regs
memory_map

[match *]
gold-nomatch sel_active
gate-nomatch sel_active
gold-nomatch sel_ok
gate-nomatch sel_ok

[strategy sat]
use sat
depth 5
