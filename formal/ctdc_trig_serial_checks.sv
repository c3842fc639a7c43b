// Serial qualifier slots, history and flags against a shift register fed one clock lane at a time.

// The macros match those of the shared checkers, so that this file also compiles on its own.
`ifndef CTDC_CHECK
`ifdef SYNTHESIS
`define CTDC_CHECK(name, expr) always_comb if (rst_ni) name : assert (expr);
`else
`define CTDC_CHECK(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: %s failed", `"name`");
`endif
`endif

module ctdc_trig_serial_checks
  import ctdc_trig_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input front_t                        front_i,
    input cfg_t                          cfg_i,
    input lanes_t                        clock,
    input logic   [  Lanes-1:0][LaneW:0] below,
    input logic   [    LaneW:0]          total,
    input logic   [MaxBits-1:0]          slot_bit_q,
    input lane_t  [MaxBits-1:0]          slot_lane_q,
    input logic   [  SlotW-1:0]          slots_q,
    input pattern_t                      history_q,
    input logic   [BitCntW-1:0]          bits_q,
    input logic   [MaxBits-1:0]          match_d,
    input lanes_t                        serial_o
);
  localparam int unsigned SlotIdxW = $clog2(MaxBits);

  // SETTINGS COPY
  logic     clock_fall_q;
  pattern_t pattern_q;
  pattern_t mask_q;
  logic     clock_fall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_fall_q <= CfgReset.clock_fall;
      pattern_q    <= CfgReset.pattern;
      mask_q       <= CfgReset.mask;
    end else if (front_i.mark) begin
      clock_fall_q <= cfg_i.clock_fall;
      pattern_q    <= cfg_i.pattern;
      mask_q       <= cfg_i.mask;
    end
  end

  assign clock_fall = front_i.mark ? cfg_i.clock_fall : clock_fall_q;

  // Bits since the last restart that the widest masked bit needs
  logic [BitCntW-1:0] need;

  always_comb begin
    need = '0;
    for (int unsigned b = PatW; b > 0; b--) begin
      if (need == '0 && mask_q[b-1]) need = BitCntW'(b);
    end
  end

  // CLOCK FLAGS
  lanes_t clock_model;

  assign clock_model = front_i.valid ? (clock_fall ? front_i.c.fall : front_i.c.rise) : '0;

  `CTDC_CHECK(ClockFlags_A, clock == clock_model)

  // CLOCK COUNT
  // The unit's prefix count against a count that adds one lane at a time.
  logic [LaneW:0] ripple[Lanes+1];
  logic           count_ok;

  always_comb begin
    ripple[0] = '0;
    count_ok  = 1'b1;
    for (int unsigned l = 0; l < Lanes; l++) begin
      count_ok    = count_ok && below[l] == ripple[l];
      ripple[l+1] = ripple[l] + (LaneW + 1)'(clock[l]);
    end
    count_ok = count_ok && total == ripple[Lanes];
  end

  `CTDC_CHECK(ClockCount_A, count_ok)

  // COMPACTION
  // Walks the lanes in order and gives each clock crossing the next slot. Crossings past MaxBits
  // are dropped, as the unit drops them.
  logic  [MaxBits-1:0] taken_bit;
  lane_t [MaxBits-1:0] taken_lane;
  logic  [  SlotW-1:0] taken;
  logic  [MaxBits-1:0] taken_bit_q;
  lane_t [MaxBits-1:0] taken_lane_q;
  logic  [  SlotW-1:0] taken_q;
  logic                restart_q;

  always_comb begin
    taken_bit  = '0;
    taken_lane = '0;
    taken      = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (clock[l] && taken < SlotW'(MaxBits)) begin
        taken_bit[SlotIdxW'(taken)]  = front_i.a.state[l];
        taken_lane[SlotIdxW'(taken)] = lane_t'(l);
        taken             = taken + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_bit_q  <= '0;
      taken_lane_q <= '0;
      taken_q      <= '0;
      restart_q    <= 1'b0;
    end else begin
      taken_bit_q  <= taken_bit;
      taken_lane_q <= taken_lane;
      taken_q      <= taken;
      restart_q    <= front_i.restart;
    end
  end

  `CTDC_CHECK(SlotBits_A, slot_bit_q == taken_bit_q)
  `CTDC_CHECK(SlotLanes_A, slot_lane_q == taken_lane_q)
  `CTDC_CHECK(SlotCount_A, slots_q == taken_q)

  // SHIFT REGISTER
  // Runs over the unit's own slots, one bit per slot, from the history of the previous word.
  pattern_t               model_history_q;
  logic     [BitCntW-1:0] model_bits_q;
  pattern_t               model_history;
  logic     [BitCntW-1:0] model_bits;
  logic     [MaxBits-1:0] model_match;
  lanes_t                 model_lanes;
  lanes_t                 lanes4_q;
  lanes_t                 lanes5_q;

  always_comb begin
    model_history = restart_q ? '0 : model_history_q;
    model_bits    = restart_q ? '0 : model_bits_q;
    model_match   = '0;
    model_lanes   = '0;
    for (int unsigned j = 0; j < MaxBits; j++) begin
      if (SlotW'(j) < slots_q) begin
        model_history = {model_history[PatW-2:0], slot_bit_q[j]};
        if (model_bits != BitCntW'(PatW)) model_bits = model_bits + 1'b1;
        model_match[j] = ((model_history ^ pattern_q) & mask_q) == '0 && model_bits >= need;
        if (model_match[j]) model_lanes[slot_lane_q[j]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_history_q <= '0;
      model_bits_q    <= '0;
      lanes4_q        <= '0;
      lanes5_q        <= '0;
    end else begin
      model_history_q <= model_history;
      model_bits_q    <= model_bits;
      lanes4_q        <= model_lanes;
      lanes5_q        <= lanes4_q;
    end
  end

  `CTDC_CHECK(HistoryShift_A, history_q == model_history_q)
  `CTDC_CHECK(BitCount_A, bits_q == model_bits_q)
  `CTDC_CHECK(SlotMatch_A, match_d == model_match)
  `CTDC_CHECK(SerialLanes_A, serial_o == lanes5_q)
endmodule

// BINDING
// The proofs instantiate the checker, so the binding is for simulation only.
`ifndef SYNTHESIS
bind ctdc_trig_serial ctdc_trig_serial_checks u_serial_checks (.*);
`endif
