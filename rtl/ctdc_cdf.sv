// Cumulative scan of one engine's histogram into bin-centre table words.
module ctdc_cdf
  import ctdc_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic      [MW-1:0]     m_i,
  input  ch_t                    ch_i,
  input  logic                   sat_i,
  input  logic      [SpanW-1:0]  span_min_i,
  input  logic      [SpanW-1:0]  span_max_i,
  input  hist_bin_t              bin_i,
  output lut_write_t             lut_wr_o,
  output cal_result_t            result_o
);
  `include "ctdc_assert.svh"
endmodule
