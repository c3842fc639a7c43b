// Double-buffered calibration tables, lookup with extrapolation, and swap.
module ctdc_lut
  import ctdc_pkg::*;
#(
  parameter int unsigned NumCh  = 8,
  parameter int unsigned NumEng = 2
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  output logic                              init_done_o,
  input  lookup_req_t     [NumCh-1:0]       lookup_i,
  input  gain_t           [NumCh-1:0]       gain_i,
  output interval_lane_t  [NumCh-1:0]       lane_o,
  input  ch_t             [NumEng-1:0]      eng_ch_i,
  input  lut_write_t      [NumEng-1:0]      eng_wr_i,
  input  cal_result_t     [NumEng-1:0]      cal_result_i,
  input  logic            [NumCh-1:0]       cal_start_i,
  input  logic            [NumCh-1:0]       swap_req_i,
  output logic            [NumCh-1:0]       swap_o,
  input  logic            [NumCh-1:0]       shadow_loaded_i,
  output logic            [NumCh-1:0]       active_bank_o,
  output ver_t            [NumCh-1:0]       version_o,
  output logic            [NumCh-1:0]       shadow_valid_o,
  input  lut_window_req_t                   win_req_i,
  output logic                              win_ack_o,
  output lut_word_t                         win_rdata_o
);
  `include "ctdc_assert.svh"
endmodule
