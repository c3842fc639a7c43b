// Register stage of a lane group with reset valid bits and an unreset payload.
module ctdc_lane_stage
  import ctdc_pkg::*;
#(
    parameter int unsigned NumLanes = 8
) (
    input  logic                      clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  frac_lane_t [NumLanes-1:0] lane_i,
    output frac_lane_t [NumLanes-1:0] lane_o
);
  `include "ctdc_assert.svh"

  frac_lane_t [NumLanes-1:0] lane_q;  // payload, valid field unused
  logic       [NumLanes-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned x = 0; x < NumLanes; x++) begin
        valid_q[x] <= lane_i[x].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lane_q <= lane_i;
  end

  always_comb begin
    lane_o = lane_q;
    for (int unsigned x = 0; x < NumLanes; x++) begin
      lane_o[x].valid = valid_q[x];
    end
  end

  // ASSERTIONS
  `CTDC_ASSERT_KNOWN(ValidKnown_A, valid_q)

endmodule
