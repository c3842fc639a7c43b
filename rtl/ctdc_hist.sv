// Banked code-density histogram of one calibration engine.
module ctdc_hist
  import ctdc_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  output logic                       clear_done_o,
  output logic                       idle_o,
  input  logic                       start_i,
  input  logic      [MW-1:0]         m_i,
  input  logic      [BinShiftW-1:0]  bin_shift_i,
  input  logic      [TimeoutW-1:0]   timeout_i,
  input  logic                       win_tick_i,
  input  cal_hit_t                   hit_i,
  output logic                       collect_o,
  output logic                       hit_o,
  output logic                       done_o,
  output logic                       sat_o,
  output logic                       abort_o,
  output logic                       excess_o,
  output logic      [MW-1:0]         m_o,
  output hist_bin_t                  bin_o
);
  `include "ctdc_assert.svh"
endmodule
