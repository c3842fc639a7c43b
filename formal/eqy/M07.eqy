[gold]
read_slang -I rtl/include -G NumCh=2 -G NumEng=1 --blackboxed-module ctdc_divider --blackboxed-module ctdc_gain_mul rtl/ctdc_pkg.sv rtl/ctdc_drift_pkg.sv rtl/ctdc_divider.sv rtl/ctdc_gain_mul.sv rtl/ctdc_drift_acc.sv rtl/ctdc_drift.sv --top ctdc_drift
prep -top ctdc_drift
flatten
memory_map
setattr -set init 1'0 w:v_event_q w:v_event_ok_q

[gate]
read_slang -I rtl/include -G NumCh=2 -G NumEng=1 --blackboxed-module ctdc_divider --blackboxed-module ctdc_gain_mul rtl/ctdc_pkg.sv rtl/ctdc_drift_pkg.sv rtl/ctdc_divider.sv rtl/ctdc_gain_mul.sv rtl/ctdc_drift_acc.sv mutant/ctdc_drift.sv --top ctdc_drift
prep -top ctdc_drift
flatten
memory_map
setattr -set init 1'0 w:v_event_q
setattr -set init 1'1 w:v_event_ok_q

[match *]
gold-nomatch v_event_*
gate-nomatch v_event_*
gold-nomatch *mac_v
gate-nomatch *mac_v
gold-nomatch *mac_req
gate-nomatch *mac_req
gold-nomatch *v_ok_i
gate-nomatch *v_ok_i
gold-nomatch *v_valid_i
gate-nomatch *v_valid_i

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
engine smtbmc yices
depth 5
