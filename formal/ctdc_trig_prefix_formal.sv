// Prefix scan against the lane-by-lane loop, for every decision, value and carry.
module ctdc_trig_prefix_formal #(
    parameter int unsigned NumLanes = 32,
    parameter int unsigned ValW     = 1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [NumLanes-1:0]           decide_i,
    input logic [NumLanes-1:0][ValW-1:0] value_i,
    input logic [    ValW-1:0]           carry_i
);
  logic [NumLanes-1:0][ValW-1:0] state;

  ctdc_trig_prefix #(
      .NumLanes(NumLanes),
      .ValW    (ValW)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .decide_i(decide_i),
      .value_i (value_i),
      .carry_i (carry_i),
      .state_o (state)
  );

  // SEQUENTIAL SCAN
  logic [NumLanes-1:0][ValW-1:0] expect_state;

  always_comb begin
    logic [ValW-1:0] held;
    held = carry_i;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (decide_i[lane]) held = value_i[lane];
      expect_state[lane] = held;
    end
  end

  // PROPERTIES
  always_comb begin
    PrefixSequential_A: assert (state == expect_state);
  end

endmodule
