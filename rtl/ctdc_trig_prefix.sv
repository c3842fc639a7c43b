// Log-depth last-decision-wins prefix over the lanes of a word, with a carried value.
module ctdc_trig_prefix #(
    parameter int unsigned NumLanes = 32,
    parameter int unsigned ValW     = 1
) (
    // The clock and reset only time the assertions, the scan itself is combinational.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [NumLanes-1:0]           decide_i,
    input  logic [NumLanes-1:0][ValW-1:0] value_i,
    input  logic [    ValW-1:0]           carry_i,
    output logic [NumLanes-1:0][ValW-1:0] state_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned NumLevels = $clog2(NumLanes);

  typedef logic [ValW-1:0] value_t;
  typedef value_t [NumLanes-1:0] values_t;

  // SCAN
  // Level k combines each lane with the lane 2^k below it, so after the last level every lane
  // holds the latest decision at or below it.
  logic    [NumLanes-1:0] decided[NumLevels+1];
  values_t                value  [NumLevels+1];

  assign decided[0] = decide_i;
  assign value[0]   = value_i;

  for (genvar level = 0; level < NumLevels; level++) begin : gen_level
    localparam int unsigned Span = 1 << level;

    for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
      if (lane < Span) begin : gen_pass
        assign decided[level+1][lane] = decided[level][lane];
        assign value[level+1][lane]   = value[level][lane];
      end else begin : gen_merge
        assign decided[level+1][lane] = decided[level][lane] | decided[level][lane-Span];
        assign value[level+1][lane]   = decided[level][lane] ? value[level][lane]
                                                             : value[level][lane-Span];
      end
    end
  end

  // CARRY
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_state
    assign state_o[lane] = decided[NumLevels][lane] ? value[NumLevels][lane] : carry_i;
  end

  // ASSERTIONS
`ifdef CTDC_ASSERTIONS_ON
  function automatic values_t sequential(logic [NumLanes-1:0] decide, values_t lane_value,
                                         value_t carry);
    values_t result;
    value_t  held;
    held = carry;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (decide[lane]) held = lane_value[lane];
      result[lane] = held;
    end
    return result;
  endfunction

  `CTDC_ASSERT(PrefixSequential_A, state_o == sequential(decide_i, value_i, carry_i))
  `CTDC_COVER(NoDecision_C, decide_i == '0)
  `CTDC_COVER(AllDecided_C, decide_i == '1)
`endif

endmodule
