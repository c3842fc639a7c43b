// Timestamp interpolation of the accepted trigger and the trigger record register.
module ctdc_trig_interp
  import ctdc_pkg::CycW;
  import ctdc_pkg::FracW;
  import ctdc_pkg::cyc_t;
  import ctdc_pkg::frac_t;
  import ctdc_trig_pkg::*;
  import ctdc_trig_recip_pkg::recip;
(
    input logic clk_i,
    input logic rst_ni,

    input  winner_t   winner_i,
    output trig_rec_t trig_o
);

  `include "ctdc_assert.svh"

  localparam int unsigned CycHalfW = CycW / 2;  // cycle decremented in two halves
  localparam int unsigned HalfRecipW = RecipW / 2;  // R split for the two partial products
  localparam int unsigned PartW = SampleW + HalfRecipW;
  localparam int unsigned ProductW = SampleW + RecipW;
  localparam int unsigned UpperW = LaneW + 1;  // sample index above the phase, with sign

  // Record fields carried unchanged from the winner
  typedef struct packed {
    logic   forced;
    mode_e  mode;
    logic   negative;
    width_t width;
    seq_t   seq;
  } info_t;

  typedef struct packed {
    info_t   info;
    lane_t   lane;
    cyc_t    cycle;
    logic    fall;
    sample_t num;
    sample_t den;
  } diff_t;

  typedef struct packed {
    info_t   info;
    lane_t   lane;
    cyc_t    cycle;
    sample_t num;
    recip_t  recip;
  } recip_st_t;

  typedef struct packed {
    info_t            info;
    lane_t            lane;
    cyc_t             cycle;
    logic [PartW-1:0] part_lo;
    logic [PartW-1:0] part_hi;
  } part_t;

  typedef struct packed {
    info_t  info;
    lane_t  lane;
    cyc_t   cycle;
    phase_t phase;
  } phase_st_t;

  typedef struct packed {
    info_t info;
    cyc_t  cycle;
    frac_t frac;
    logic  borrow;
  } frac_st_t;

  typedef struct packed {
    info_t               info;
    logic [CycHalfW-1:0] cycle_hi;
    logic [CycHalfW-1:0] cycle_lo;
    frac_t               frac;
    logic                borrow;
  } low_st_t;

  typedef struct packed {
    info_t info;
    cyc_t  cycle;
    frac_t frac;
  } ts_st_t;

  // STAGE VALIDS
  // Valid bits are reset and the payload is not. The record register is reset and cleared
  // whenever its valid is low.
  logic [InterpStages-2:0] valid_d, valid_q;

  assign valid_d = {valid_q[InterpStages-3:0], winner_i.valid};

  // STAGE 1: SAMPLES AROUND THE CROSSING
  diff_t diff_d, diff_q;
  sample_t x_cur;
  sample_t x_prev;

  always_comb begin
    x_cur = winner_i.source[winner_i.lane];
    x_prev = winner_i.lane == '0 ? winner_i.source_prev : winner_i.source[winner_i.lane-1'b1];

    diff_d.info.forced = winner_i.forced;
    diff_d.info.mode = winner_i.mode;
    diff_d.info.negative = winner_i.negative;
    diff_d.info.width = winner_i.width;
    diff_d.info.seq = winner_i.seq;
    diff_d.lane = winner_i.lane;
    diff_d.cycle = winner_i.cycle;
    diff_d.fall = winner_i.fall;

    if (winner_i.fall) begin
      diff_d.num = x_prev - winner_i.level;
      diff_d.den = x_prev - x_cur;
    end else begin
      diff_d.num = winner_i.level - x_prev;
      diff_d.den = x_cur - x_prev;
    end
  end

  // STAGE 2: RECIPROCAL
  recip_st_t recip_d, recip_q;

  assign recip_d.info  = diff_q.info;
  assign recip_d.lane  = diff_q.lane;
  assign recip_d.cycle = diff_q.cycle;
  assign recip_d.num   = diff_q.num;
  assign recip_d.recip = recip(diff_q.den);

  // STAGE 3: PARTIAL PRODUCTS
  part_t part_d, part_q;

  assign part_d.info    = recip_q.info;
  assign part_d.lane    = recip_q.lane;
  assign part_d.cycle   = recip_q.cycle;
  assign part_d.part_lo = PartW'(recip_q.num) * PartW'(recip_q.recip[HalfRecipW-1:0]);
  assign part_d.part_hi = PartW'(recip_q.num) * PartW'(recip_q.recip[RecipW-1:HalfRecipW]);

  // STAGE 4: PHASE
  phase_st_t phase_d, phase_q;
  // Product bits below the phase and above 2^35 are never used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductW-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign product = (ProductW'(part_q.part_hi) << HalfRecipW) + ProductW'(part_q.part_lo);

  assign phase_d.info = part_q.info;
  assign phase_d.lane = part_q.lane;
  assign phase_d.cycle = part_q.cycle;
  assign phase_d.phase = product[RecipShift+:PhaseW];

  // STAGE 5: FRACTION AND BORROW
  // The fraction is (lane - 1) * 2^19 + phase, and phase is at most 2^19, so only the lane takes
  // a decrement. Its sign is the borrow from the cycle. A forced trigger has no phase and no borrow.
  frac_st_t frac_d, frac_q;
  logic [UpperW-1:0] upper;

  assign upper = {1'b0, phase_q.lane} - {{LaneW{1'b0}}, !phase_q.phase[PhaseFracW]};

  always_comb begin
    frac_d.info  = phase_q.info;
    frac_d.cycle = phase_q.cycle;
    if (phase_q.info.forced) begin
      frac_d.frac   = '0;
      frac_d.borrow = 1'b0;
    end else begin
      frac_d.frac   = {upper[LaneW-1:0], phase_q.phase[PhaseFracW-1:0]};
      frac_d.borrow = upper[LaneW];
    end
  end

  // STAGE 6: LOW HALF OF THE CYCLE
  low_st_t low_d, low_q;

  assign low_d.info = frac_q.info;
  assign low_d.cycle_hi = frac_q.cycle[CycW-1:CycHalfW];
  assign {low_d.borrow, low_d.cycle_lo} = {1'b0, frac_q.cycle[CycHalfW-1:0]}
      - (CycHalfW + 1)'(frac_q.borrow);
  assign low_d.frac = frac_q.frac;

  // STAGE 7: HIGH HALF OF THE CYCLE
  ts_st_t ts_d, ts_q;

  assign ts_d.info  = low_q.info;
  assign ts_d.cycle = {low_q.cycle_hi - CycHalfW'(low_q.borrow), low_q.cycle_lo};
  assign ts_d.frac  = low_q.frac;

  // STAGE 8: RECORD
  trig_rec_t trig_d, trig_q;

  always_comb begin
    trig_d = '0;
    if (valid_q[InterpStages-2]) begin
      trig_d.valid    = 1'b1;
      trig_d.ts       = {ts_q.cycle, ts_q.frac};
      trig_d.mode     = ts_q.info.mode;
      trig_d.negative = ts_q.info.negative;
      trig_d.forced   = ts_q.info.forced;
      trig_d.width    = ts_q.info.width;
      trig_d.seq      = ts_q.info.seq;
    end
  end

  // FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      trig_q  <= '0;
    end else begin
      valid_q <= valid_d;
      trig_q  <= trig_d;
    end
  end

  always_ff @(posedge clk_i) begin
    diff_q  <= diff_d;
    recip_q <= recip_d;
    part_q  <= part_d;
    phase_q <= phase_d;
    frac_q  <= frac_d;
    low_q   <= low_d;
    ts_q    <= ts_d;
  end

  assign trig_o = trig_q;

  // ASSERTIONS
`ifdef CTDC_ASSERTIONS_ON
  // Winners are followed through a shift register of their own, apart from the stage valids.
  logic [InterpStages-1:0] track_q;
  cyc_t [InterpStages-1:0] track_cycle_q;
  logic [InterpStages-1:0] track_forced_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q        <= '0;
      track_cycle_q  <= '0;
      track_forced_q <= '0;
    end else begin
      track_q          <= {track_q[InterpStages-2:0], winner_i.valid};
      track_cycle_q[0] <= winner_i.cycle;
      for (int unsigned stage = 1; stage < InterpStages; stage++) begin
        track_cycle_q[stage] <= track_cycle_q[stage-1];
      end
      track_forced_q <= {track_forced_q[InterpStages-2:0], winner_i.valid && winner_i.forced};
    end
  end

  `CTDC_ASSERT(FixedLatency_A, trig_o.valid == track_q[InterpStages-1])
  `CTDC_ASSERT(ForcedFlag_A, trig_o.valid |-> trig_o.forced == track_forced_q[InterpStages-1])
  `CTDC_ASSERT(
      ForcedTs_A,
      trig_o.valid && trig_o.forced |-> trig_o.ts == {track_cycle_q[InterpStages-1], FracW'(0)})
  `CTDC_ASSERT(RecordClear_A, !trig_o.valid |-> trig_o == '0)
`endif

  `CTDC_ASSERT(
      RiseRange_A,
      valid_q[0] && !diff_q.info.forced && !diff_q.fall |-> diff_q.num != '0 && diff_q.num <= diff_q.den)
  `CTDC_ASSERT(
      FallRange_A,
      valid_q[0] && !diff_q.info.forced && diff_q.fall |-> diff_q.den != '0 && diff_q.num < diff_q.den)
  `CTDC_ASSERT(PhaseRange_A,
               valid_q[3] && !phase_q.info.forced |-> phase_q.phase <= phase_t'(1 << PhaseFracW))
  `CTDC_ASSERT_KNOWN(TrigKnown_A, trig_o)

  `CTDC_COVER(LaneZeroBorrow_C, valid_q[4] && !frac_q.info.forced && frac_q.borrow)
  `CTDC_COVER(LaneZeroWrap_C, valid_q[4] && frac_q.borrow && frac_q.cycle == '0)
  `CTDC_COVER(ExactLaneZero_C,
              valid_q[0] && !diff_q.info.forced && diff_q.lane == '0 && diff_q.num == diff_q.den)
  `CTDC_COVER(ExactOtherLane_C,
              valid_q[0] && !diff_q.info.forced && diff_q.lane != '0 && diff_q.num == diff_q.den)
  `CTDC_COVER(FallFromLevel_C, valid_q[0] && !diff_q.info.forced && diff_q.fall && diff_q.num == '0)
  `CTDC_COVER(ForcedRecord_C, trig_o.valid && trig_o.forced)

endmodule
