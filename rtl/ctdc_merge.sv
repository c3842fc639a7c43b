// Per-cycle sort, offset subtraction, trigger-position bus and stream log.
module ctdc_merge
  import ctdc_pkg::*;
#(
  parameter int unsigned NumCh = 8
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  frac_lane_t  [NumCh-1:0]       lane_i,
  input  cyc_t                          cnt_i,
  input  rebase_req_t                   rebase_req_i,
  output logic                          rebase_applied_o,
  output logic                          rebase_busy_o,
  output logic                          cnt_load_o,
  output cyc_t                          cnt_load_value_o,
  output tp_lane_t    [NumCh-1:0]       tp_o,
  output logic                          axis_tvalid_o,
  input  logic                          axis_tready_i,
  output logic        [StreamW-1:0]     axis_tdata_o,
  output logic                          axis_tlast_o,
  output logic        [ChW:0]           drop_events_o
);
  `include "ctdc_assert.svh"
endmodule
