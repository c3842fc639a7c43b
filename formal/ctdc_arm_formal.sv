// Arming rules of one channel, checked against counters kept from the arm outputs alone.
module ctdc_arm_formal
  import ctdc_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                init_done_i,
    input logic                trig_en_i,
    input logic [HoldoffW-1:0] holdoff_i,
    input logic                trig_seen_i,
    input logic [    AgeW-1:0] trig_age_i,
    input logic                collect_i
);
  localparam int unsigned GapW = $clog2(ArmGap + 1);

  logic trig_arm;
  logic cal_arm;
  logic cal_quiet;

  ctdc_arm u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .trig_en_i  (trig_en_i),
      .holdoff_i  (holdoff_i),
      .trig_seen_i(trig_seen_i),
      .trig_age_i (trig_age_i),
      .collect_i  (collect_i),
      .trig_arm_o (trig_arm),
      .cal_arm_o  (cal_arm),
      .cal_quiet_o(cal_quiet)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // HOLDOFF FLOOR
  always_comb begin
    assume (holdoff_i >= HoldoffW'(HoldoffMin));
  end

  // OBSERVED HISTORY
  logic [GapW-1:0]     trig_low_q;  // cycles trig_arm has been low, saturating at the gap
  logic [GapW-1:0]     cal_low_q;
  logic                trig_arm_q;
  logic                cal_arm_q;
  logic                result_fall_q;  // last fall of trig_arm came with a trigger result
  logic                init_q;
  logic                collect_q;
  logic                trig_en_q;
  logic [1:0]          seen_q;
  logic [HoldoffW-1:0] holdoff_left;  // cycles until the latest S + HOLDOFF

  ctdc_holdoff_model u_holdoff (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .holdoff_i     (holdoff_i),
      .trig_seen_i   (trig_seen_i),
      .trig_age_i    (trig_age_i),
      .holdoff_left_o(holdoff_left)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_low_q     <= '0;
      cal_low_q      <= '0;
      trig_arm_q     <= 1'b0;
      cal_arm_q      <= 1'b0;
      result_fall_q  <= 1'b0;
      init_q         <= 1'b0;
      collect_q      <= 1'b0;
      trig_en_q      <= 1'b0;
      seen_q         <= '0;
    end else begin
      trig_low_q     <= trig_arm ? '0 : (trig_low_q == GapW'(ArmGap) ? trig_low_q : trig_low_q + 1'b1);
      cal_low_q      <= cal_arm ? '0 : (cal_low_q == GapW'(ArmGap) ? cal_low_q : cal_low_q + 1'b1);
      trig_arm_q     <= trig_arm;
      cal_arm_q      <= cal_arm;
      init_q         <= init_done_i;
      collect_q      <= collect_i;
      trig_en_q      <= trig_en_i;
      seen_q         <= {seen_q[0], trig_seen_i};
      if (trig_arm) begin
        result_fall_q <= trig_seen_i;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      ArmsExclusive_A: assert (!(trig_arm && cal_arm));
      LowBeforeInit_A: assert (init_q || (!trig_arm && !cal_arm));
      ResultLowers_A: assert (!(trig_arm && seen_q != '0));
      HoldoffKept_A: assert (!trig_arm || holdoff_left == '0);
      TrigAfterCalGap_A: assert (!trig_arm || trig_arm_q || cal_low_q == GapW'(ArmGap));
      ForcedFallGap_A: assert (!trig_arm || trig_arm_q || result_fall_q
                                 || trig_low_q == GapW'(ArmGap));
      CalAfterTrigGap_A: assert (!cal_arm || cal_arm_q || result_fall_q
                                    || trig_low_q == GapW'(ArmGap));
      CalOnlyCollecting_A: assert (!cal_arm || collect_q);
      CalMargin_A: assert (!cal_arm || !trig_en_q || holdoff_left > HoldoffW'(CalMargin));
    end
  end

  // INDUCTION SUPPORT
  always_comb begin
    if (rst_ni) begin
      // The unit counts the current cycle as well, but not the first cycle out of reset.
      if (trig_arm) begin
        assert (u_dut.trig_low_q == '0);
      end else begin
        assert (u_dut.trig_low_q >= trig_low_q);
        assert (u_dut.trig_low_q <= trig_low_q + 1'b1 && u_dut.trig_low_q <= GapW'(ArmGap));
      end
      if (cal_arm) begin
        assert (u_dut.cal_low_q == '0);
      end else begin
        assert (u_dut.cal_low_q >= cal_low_q);
        assert (u_dut.cal_low_q <= cal_low_q + 1'b1 && u_dut.cal_low_q <= GapW'(ArmGap));
      end
      assert (trig_arm || result_fall_q == u_dut.result_fall_q);
      if (u_dut.load_q && u_dut.load_value_q + HoldoffW'(1) > u_dut.remain_q) begin
        assert (holdoff_left == u_dut.load_value_q + HoldoffW'(1));
      end else begin
        assert (holdoff_left == u_dut.remain_q);
      end
    end
  end

endmodule
