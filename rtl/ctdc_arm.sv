// Trigger and calibration arming of one channel.
module ctdc_arm
  import ctdc_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                init_done_i,
    input  logic                trig_en_i,
    input  logic [HoldoffW-1:0] holdoff_i,
    input  logic                trig_seen_i,
    input  logic [    AgeW-1:0] trig_age_i,
    input  logic                collect_i,
    output logic                trig_arm_o,
    output logic                cal_arm_o,
    output logic                cal_quiet_o
);

  `include "ctdc_assert.svh"

  localparam int unsigned GapW = $clog2(ArmGap + 1);
  localparam int unsigned LoadLead = 3;  // result seen in A + 1, remaining holdoff loaded for A + 3

  logic trig_arm_d, trig_arm_q;
  logic cal_arm_d, cal_arm_q;
  logic [GapW-1:0] trig_low_d, trig_low_q;  // cycles trig_arm has been low, saturating
  logic [GapW-1:0] cal_low_d, cal_low_q;
  logic result_fall_d, result_fall_q;  // last fall of trig_arm came from a trigger result
  logic load_q;
  logic [HoldoffW-1:0] load_value_d, load_value_q;
  logic [HoldoffW-1:0] remain_dec;
  logic [HoldoffW-1:0] remain_d, remain_q;  // cycles until S + HOLDOFF
  logic age_in_range;
  logic trig_quiet;
  logic cal_quiet;

  // HOLDOFF
  // The remaining holdoff is worked out in A + 1 and merged in A + 2, so the subtract and the
  // compare sit in different cycles. The arm is held low through both cycles.
  assign age_in_range = trig_age_i >= AgeW'(1) && trig_age_i <= AgeW'(MaxAge);
  assign load_value_d = holdoff_i - HoldoffW'(age_in_range ? trig_age_i : '0) - HoldoffW'(LoadLead);

  assign remain_dec = (remain_q != '0) ? remain_q - HoldoffW'(1) : '0;

  always_comb begin
    remain_d = remain_dec;
    if (load_q && load_value_q >= remain_q) begin
      remain_d = load_value_q;
    end
  end

  // ARMS
  assign trig_quiet = trig_low_q == GapW'(ArmGap);
  assign cal_quiet = cal_low_q == GapW'(ArmGap);

  assign trig_arm_d = init_done_i && trig_en_i && !trig_seen_i && !load_q && remain_d == '0
      && cal_quiet && (trig_arm_q || trig_quiet || result_fall_q);

  assign cal_arm_d = init_done_i && collect_i && !trig_arm_d
      && (!trig_en_i || remain_d > HoldoffW'(CalMargin))
      && (cal_arm_q || trig_quiet || result_fall_q);

  always_comb begin
    result_fall_d = result_fall_q;
    if (trig_arm_d) begin
      result_fall_d = 1'b0;
    end else if (trig_arm_q) begin
      result_fall_d = trig_seen_i;
    end
  end

  assign trig_low_d = trig_arm_d ? '0 : (trig_quiet ? trig_low_q : trig_low_q + GapW'(1));
  assign cal_low_d  = cal_arm_d ? '0 : (cal_quiet ? cal_low_q : cal_low_q + GapW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_arm_q    <= 1'b0;
      cal_arm_q     <= 1'b0;
      trig_low_q    <= '0;
      cal_low_q     <= '0;
      result_fall_q <= 1'b0;
      load_q        <= 1'b0;
      load_value_q  <= '0;
      remain_q      <= '0;
    end else begin
      trig_arm_q    <= trig_arm_d;
      cal_arm_q     <= cal_arm_d;
      trig_low_q    <= trig_low_d;
      cal_low_q     <= cal_low_d;
      result_fall_q <= result_fall_d;
      load_q        <= trig_seen_i;
      load_value_q  <= load_value_d;
      remain_q      <= remain_d;
    end
  end

  assign trig_arm_o  = trig_arm_q;
  assign cal_arm_o   = cal_arm_q;
  assign cal_quiet_o = cal_quiet;

  // ASSERTIONS
  `CTDC_ASSERT(HoldoffFloor_A, holdoff_i >= HoldoffW'(HoldoffMin))
  `CTDC_ASSERT(ArmsExclusive_A, !(trig_arm_q && cal_arm_q))
  `CTDC_ASSERT(LowBeforeInit_A, !init_done_i |=> !trig_arm_q && !cal_arm_q)
  `CTDC_ASSERT(ResultLowers_A, trig_seen_i |=> !trig_arm_q [* 2])
  `CTDC_ASSERT(HoldoffKept_A, trig_arm_q |-> remain_q == '0)
  `CTDC_ASSERT(ForcedFallGap_A,
               trig_arm_q && !trig_seen_i ##1 !trig_arm_q |-> !trig_arm_q [* ArmGap])
  `CTDC_ASSERT(ForcedFallCalGap_A,
               trig_arm_q && !trig_seen_i ##1 !trig_arm_q |-> !cal_arm_q [* ArmGap])
  `CTDC_ASSERT(TrigAfterCalGap_A, cal_arm_q |=> !trig_arm_q [* ArmGap])
  `CTDC_ASSERT(CalNotAtFall_A, trig_arm_q |=> !cal_arm_q)
  `CTDC_ASSERT(CalOnlyCollecting_A, cal_arm_q |-> $past(collect_i))
  `CTDC_ASSERT(CalMargin_A, cal_arm_q |-> $past(!trig_en_i) || remain_q > HoldoffW'(CalMargin))
  `CTDC_ASSERT_KNOWN(ArmsKnown_A, {trig_arm_q, cal_arm_q})
  `CTDC_COVER(ResultThenCal_C, trig_seen_i ##2 cal_arm_q)

endmodule
