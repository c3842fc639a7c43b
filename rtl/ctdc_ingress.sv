// Macro capture, cycle counter, stop-cycle tagging and trigger release.
module ctdc_ingress
  import ctdc_pkg::*;
#(
  parameter int unsigned NumCh  = 8,
  parameter int unsigned NumEng = 2
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                init_done_i,
  input  macro_res_t     [NumCh-1:0]          macro_res_i,
  output tag_t                                tag_o,
  input  logic                                cnt_load_i,
  input  cyc_t                                cnt_load_value_i,
  output cyc_t                                cnt_o,
  output lookup_req_t    [NumCh-1:0]          lookup_o,
  output logic           [NumCh-1:0]          trig_seen_o,
  output logic           [NumCh-1:0][AgeW-1:0] trig_age_o,
  input  ch_t            [NumEng-1:0]         eng_ch_i,
  output cal_hit_t       [NumEng-1:0]         cal_hit_o,
  output logic           [NumCh-1:0]          err_age_o,
  output logic           [NumCh-1:0]          err_pend_o,
  output logic           [NumCh-1:0]          cal_stray_o
);
  `include "ctdc_assert.svh"
endmodule
