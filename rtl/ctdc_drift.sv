// Ring drift tracking, gain references and the per-lane gain multiply.
module ctdc_drift
  import ctdc_pkg::*;
#(
  parameter int unsigned NumCh  = 8,
  parameter int unsigned NumEng = 2
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              init_done_i,
  output logic                              mon_strobe_o,
  output logic                              win_tick_o,
  input  logic                              mon_valid_i,
  input  mon_count_t      [NumCh-1:0]       mon_count_i,
  input  logic                              drift_en_i,
  input  interval_lane_t  [NumCh-1:0]       lane_i,
  output frac_lane_t      [NumCh-1:0]       lane_o,
  output gain_t           [NumCh-1:0]       gain_o,
  input  logic            [NumCh-1:0]       active_bank_i,
  input  logic            [NumCh-1:0]       shadow_valid_i,
  input  logic            [NumCh-1:0]       swap_i,
  input  ch_t             [NumEng-1:0]      eng_ch_i,
  input  logic            [NumEng-1:0]      eng_collect_i,
  input  logic            [NumEng-1:0]      eng_hit_i,
  input  logic            [NumEng-1:0]      eng_done_i,
  input  logic            [NumEng-1:0]      eng_sat_i,
  input  logic            [NumEng-1:0][MW-1:0] eng_m_i,
  output logic            [NumCh-1:0]       gain_ready_o,
  output logic            [NumCh-1:0]       no_ref_o,
  output logic            [NumCh-1:0]       drift_fault_o,
  input  vref_write_t                       vref_wr_i,
  output vref_t           [NumCh-1:0][1:0]  vref_o
);
  `include "ctdc_assert.svh"
endmodule
