// Serial pattern qualifier: clocked data bits, 64-bit history and per-slot pattern compares.
module ctdc_trig_serial
  import ctdc_trig_pkg::*;
(
    input  logic   clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic   rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Only the level A states, level C crossings and the word flags are read.
    // verilator lint_off UNUSEDSIGNAL
    input  front_t front_i,
    input  cfg_t   cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    output lanes_t serial_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned LaneCountW = LaneW + 1;  // 0 to Lanes
  localparam int unsigned SumW = BitCntW + 1;

  typedef logic [LaneCountW-1:0] count_t;
  typedef logic [SlotW-1:0] slot_count_t;
  typedef logic [BitCntW-1:0] bit_count_t;
  typedef logic [SumW-1:0] sum_t;

  // SETTINGS COPY
  logic       clock_fall_q;
  pattern_t   pattern_q;
  pattern_t   mask_q;
  bit_count_t need_q;
  logic       clock_fall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_fall_q <= CfgReset.clock_fall;
      pattern_q    <= CfgReset.pattern;
      mask_q       <= CfgReset.mask;
      need_q       <= bits_needed(CfgReset.mask);
    end else if (front_i.mark) begin
      clock_fall_q <= cfg_i.clock_fall;
      pattern_q    <= cfg_i.pattern;
      mask_q       <= cfg_i.mask;
      need_q       <= bits_needed(cfg_i.mask);
    end
  end

  // Only the clock select is used in the marked word's own cycle. The compares of that word run
  // a cycle later, when the copy already holds the new set.
  assign clock_fall = front_i.mark ? cfg_i.clock_fall : clock_fall_q;

  // CLOCK FLAGS
  lanes_t clock;
  lanes_t data;

  assign clock = (clock_fall ? front_i.c.fall : front_i.c.rise) & {Lanes{front_i.valid}};
  assign data  = front_i.a.state;

  // PREFIX COUNT
  // Kogge-Stone sum of the clock flags, below[l] counting the clock lanes below l
  count_t [LaneW:0][Lanes-1:0] scan;
  count_t [Lanes-1:0] below;
  count_t total;

  for (genvar l = 0; l < Lanes; l++) begin : gen_scan_leaf
    assign scan[0][l] = count_t'(clock[l]);
  end

  for (genvar level = 0; level < LaneW; level++) begin : gen_scan_level
    for (genvar l = 0; l < Lanes; l++) begin : gen_lane
      if (l >= (1 << level)) begin : gen_add
        assign scan[level+1][l] = scan[level][l] + scan[level][l-(1<<level)];
      end else begin : gen_pass
        assign scan[level+1][l] = scan[level][l];
      end
    end
  end

  assign below[0] = '0;
  for (genvar l = 1; l < Lanes; l++) begin : gen_below
    assign below[l] = scan[LaneW][l-1];
  end

  assign total = scan[LaneW][Lanes-1];

  // SCATTER
  logic        [MaxBits-1:0] slot_bit_d;
  lane_t       [MaxBits-1:0] slot_lane_d;
  slot_count_t               slots_d;

  always_comb begin
    slot_bit_d  = '0;
    slot_lane_d = '0;
    for (int unsigned j = 0; j < MaxBits; j++) begin
      for (int unsigned l = j; l < Lanes; l++) begin
        if (clock[l] && below[l] == count_t'(j)) begin
          slot_bit_d[j]  = slot_bit_d[j] | data[l];
          slot_lane_d[j] = slot_lane_d[j] | lane_t'(l);
        end
      end
    end
    slots_d = (total > count_t'(MaxBits)) ? slot_count_t'(MaxBits) : slot_count_t'(total);
  end

  // SLOT REGISTER (CYCLE 3)
  logic        [MaxBits-1:0] slot_bit_q;
  lane_t       [MaxBits-1:0] slot_lane_q;
  slot_count_t               slots_q;
  logic                      restart3_q;
  logic                      valid3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_bit_q  <= '0;
      slot_lane_q <= '0;
      slots_q     <= '0;
      restart3_q  <= 1'b0;
      valid3_q    <= 1'b0;
    end else begin
      slot_bit_q  <= slot_bit_d;
      slot_lane_q <= slot_lane_d;
      slots_q     <= slots_d;
      restart3_q  <= front_i.restart;
      valid3_q    <= front_i.valid;
    end
  end

  // WINDOWS
  pattern_t                 history_q;
  bit_count_t               bits_q;
  pattern_t                 history;
  bit_count_t               bits;
  pattern_t   [MaxBits-1:0] window;
  logic       [MaxBits-1:0] hit;
  logic       [MaxBits-1:0] enough;
  logic       [MaxBits-1:0] match_d;

  assign history = restart3_q ? '0 : history_q;
  assign bits    = restart3_q ? '0 : bits_q;

  always_comb begin
    for (int unsigned j = 0; j < MaxBits; j++) begin
      for (int unsigned m = 0; m < PatW; m++) begin
        if (m <= j) begin
          window[j][m] = slot_bit_q[j-m];
        end else begin
          window[j][m] = history[m-j-1];
        end
      end
      hit[j]     = ((window[j] ^ pattern_q) & mask_q) == '0;
      enough[j]  = sum_t'(bits) + sum_t'(j + 1) >= sum_t'(need_q);
      match_d[j] = hit[j] && enough[j] && slot_count_t'(j) < slots_q;
    end
  end

  // HISTORY UPDATE
  pattern_t   history_d;
  bit_count_t bits_d;
  sum_t       bits_sum;

  always_comb begin
    history_d = history;
    for (int unsigned j = 0; j < MaxBits; j++) begin
      if (slots_q == slot_count_t'(j + 1)) begin
        history_d = window[j];
      end
    end
    bits_sum = sum_t'(bits) + sum_t'(slots_q);
    bits_d   = (bits_sum > sum_t'(PatW)) ? bit_count_t'(PatW) : bit_count_t'(bits_sum);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
      bits_q    <= '0;
    end else begin
      history_q <= history_d;
      bits_q    <= bits_d;
    end
  end

  // MATCH REGISTER (CYCLE 4)
  logic  [MaxBits-1:0] match_q;
  lane_t [MaxBits-1:0] match_lane_q;
  logic                valid4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q      <= '0;
      match_lane_q <= '0;
      valid4_q     <= 1'b0;
    end else begin
      match_q      <= match_d;
      match_lane_q <= slot_lane_q;
      valid4_q     <= valid3_q;
    end
  end

  // LANE MAP
  lanes_t serial_d;
  lanes_t serial_q;
  logic   valid5_q;

  always_comb begin
    serial_d = '0;
    for (int unsigned j = 0; j < MaxBits; j++) begin
      if (match_q[j]) begin
        serial_d[match_lane_q[j]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serial_q <= '0;
      valid5_q <= 1'b0;
    end else begin
      serial_q <= serial_d;
      valid5_q <= valid4_q;
    end
  end

  assign serial_o = serial_q;

  // ASSERTIONS
`ifdef CTDC_ASSERTIONS_ON
  // Clock lanes and marks of the words in flight, and the previous word's bit count.
  lanes_t            clock3_q;
  lanes_t            clock4_q;
  lanes_t            clock5_q;
  logic        [2:0] mark_q;
  slot_count_t       prev_slots_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock3_q     <= '0;
      clock4_q     <= '0;
      clock5_q     <= '0;
      mark_q       <= '0;
      prev_slots_q <= '0;
    end else begin
      clock3_q     <= clock;
      clock4_q     <= clock3_q;
      clock5_q     <= clock4_q;
      mark_q       <= {mark_q[1:0], front_i.mark};
      prev_slots_q <= restart3_q ? '0 : slots_q;
    end
  end

  `CTDC_ASSERT(ClockSlots_A, total <= count_t'(MaxBits))
  `CTDC_ASSERT(FlagOnClock_A, (serial_o & ~clock5_q) == '0)
  `CTDC_ASSERT(FlagOnValid_A, !valid5_q |-> serial_o == '0)
  `CTDC_ASSERT(Latency_A, valid5_q == $past(front_i.valid, 3))
  `CTDC_ASSERT(MarkSingle_A, front_i.mark |-> mark_q == '0)
  `CTDC_ASSERT(MarkRestart_A, front_i.mark |-> front_i.restart)
  `CTDC_ASSERT(BitsBound_A, bits_q <= bit_count_t'(PatW))
  `CTDC_ASSERT(NeedBound_A, need_q <= bit_count_t'(PatW))

  `CTDC_COVER(FullWord_C, valid3_q && slots_q == slot_count_t'(MaxBits))
  `CTDC_COVER(MatchLastSlot_C, match_d[MaxBits-1])
  `CTDC_COVER(MatchAcrossWords_C, |(match_d & ~enough_within(need_q, prev_slots_q)))
  `CTDC_COVER(MatchTooFewBits_C, |(hit & ~enough & slot_mask(slots_q)))

  // Slots whose match needs bits from below the previous word.
  function automatic logic [MaxBits-1:0] enough_within(bit_count_t need, slot_count_t prev);
    for (int unsigned j = 0; j < MaxBits; j++) begin
      enough_within[j] = sum_t'(need) <= sum_t'(prev) + sum_t'(j + 1);
    end
  endfunction

  function automatic logic [MaxBits-1:0] slot_mask(slot_count_t slots);
    for (int unsigned j = 0; j < MaxBits; j++) begin
      slot_mask[j] = slot_count_t'(j) < slots;
    end
  endfunction
`endif

  `CTDC_ASSERT_KNOWN(SerialKnown_A, serial_o)

endmodule
