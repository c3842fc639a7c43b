// Holdoff spacing, first-lane choice, forced triggers and single mode, seen from the winner.
module ctdc_trig_accept_formal
  import ctdc_trig_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input front_t     front_i,
    input width_out_t width_i,
    input lanes_t     serial_i,
    input cfg_t       cfg_i,
    input logic       enable_i,
    input logic       arm_i,
    input logic       force_i
);
  localparam int unsigned JudgeDelay = StQual - StFront;
  localparam int unsigned SpaceW = 4;
  localparam int unsigned PosW = 40;  // samples between triggers
  localparam int unsigned WordsW = 32;

  typedef logic [PosW-1:0] pos_t;
  typedef logic [WordsW-1:0] words_t;

  winner_t        winner;
  accept_status_t status;

  ctdc_trig_accept u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .front_i (front_i),
      .width_i (width_i),
      .serial_i(serial_i),
      .cfg_i   (cfg_i),
      .enable_i(enable_i),
      .arm_i   (arm_i),
      .force_i (force_i),
      .winner_o(winner),
      .status_o(status)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // FRONT CONTRACT
  // Every mark is a restart, and marks are at least ApplyReadyCycle words apart.
  logic [SpaceW-1:0] since_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_mark_q <= SpaceW'(ApplyReadyCycle);
    end else if (front_i.mark) begin
      since_mark_q <= '0;
    end else if (since_mark_q != SpaceW'(ApplyReadyCycle)) begin
      since_mark_q <= since_mark_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!front_i.mark || front_i.restart);
      assume (!front_i.mark || since_mark_q == SpaceW'(ApplyReadyCycle));
    end
  end

  // JUDGED WORD
  logic   [JudgeDelay-1:0] valid_q;
  logic   [JudgeDelay-1:0] mark_q;
  lanes_t [JudgeDelay-1:0] rise_q;
  lanes_t [JudgeDelay-1:0] fall_q;
  logic                    judged_valid;
  logic                    judged_mark;
  lanes_t                  judged_rise;
  lanes_t                  judged_fall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      mark_q  <= '0;
      rise_q  <= '0;
      fall_q  <= '0;
    end else begin
      valid_q[0] <= front_i.valid;
      mark_q[0]  <= front_i.mark;
      rise_q[0]  <= front_i.a.rise;
      fall_q[0]  <= front_i.a.fall;
      for (int unsigned s = 1; s < JudgeDelay; s++) begin
        valid_q[s] <= valid_q[s-1];
        mark_q[s]  <= mark_q[s-1];
        rise_q[s]  <= rise_q[s-1];
        fall_q[s]  <= fall_q[s-1];
      end
    end
  end

  assign judged_valid = valid_q[JudgeDelay-1];
  assign judged_mark  = mark_q[JudgeDelay-1];
  assign judged_rise  = rise_q[JudgeDelay-1];
  assign judged_fall  = fall_q[JudgeDelay-1];

  // SETTINGS OF THE JUDGED WORD
  cfg_t copy_q;
  cfg_t settings;
  pos_t holdoff;

  assign settings = judged_mark ? cfg_i : copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= CfgReset;
    end else if (judged_mark) begin
      copy_q <= cfg_i;
    end
  end

  function automatic pos_t holdoff_of(holdoff_t value);
    return (value < holdoff_t'(HoldoffMin)) ? pos_t'(HoldoffMin) : pos_t'(value);
  endfunction

  assign holdoff = holdoff_of(settings.holdoff);

  // FLAGS OF THE MODE
  lanes_t flags;

  always_comb begin
    case (settings.mode)
      ModeEdge: begin
        case (settings.edge_slope)
          SlopeRise: flags = judged_rise;
          SlopeFall: flags = judged_fall;
          default:   flags = judged_rise | judged_fall;
        endcase
      end
      ModePattern: flags = serial_i;
      default:     flags = width_i.flag;
    endcase
    if (!judged_valid) flags = '0;
  end

  // LAST TRIGGER
  // A winner on the output was judged in the cycle before. Its word lies one word before the one
  // judged now, so the state here is the one this word meets before its own commands act.
  logic   last_valid_q;
  words_t last_words_q;  // words from the trigger's word to the word judged now
  lane_t  last_lane_q;
  pos_t   last_holdoff_q;
  pos_t   holdoff_q;  // holdoff of the word judged in the previous cycle
  arm_e   arming_q;  // its arming mode
  logic   last_valid;
  words_t last_words;
  lane_t  last_lane;
  pos_t   last_holdoff;
  logic   cleared;
  lanes_t blocked;

  always_comb begin
    if (winner.valid) begin
      last_valid   = 1'b1;
      last_words   = words_t'(1);
      last_lane    = winner.lane;
      last_holdoff = holdoff_q;
    end else begin
      last_valid   = last_valid_q;
      last_words   = last_words_q;
      last_lane    = last_lane_q;
      last_holdoff = last_holdoff_q;
    end
  end

  assign cleared = judged_mark || !enable_i;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      blocked[l] = last_valid && !cleared
          && (pos_t'(last_words) << LaneW) + pos_t'(l) < pos_t'(last_lane) + last_holdoff;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q   <= 1'b0;
      last_words_q   <= '0;
      last_lane_q    <= '0;
      last_holdoff_q <= '0;
      holdoff_q      <= '0;
      arming_q       <= ArmNormal;
    end else begin
      last_valid_q   <= last_valid && !cleared;
      last_words_q   <= (last_words == '1) ? last_words : last_words + 1'b1;
      last_lane_q    <= last_lane;
      last_holdoff_q <= last_holdoff;
      holdoff_q      <= holdoff;
      arming_q       <= settings.arming;
    end
  end

  // SINGLE MODE
  // A trigger taken in single mode stays taken until ARM, ENABLE or an APPLY that arms.
  logic enable_q;
  logic single_q;
  logic single;
  logic rearmed;

  assign single  = single_q || (winner.valid && arming_q == ArmSingle);
  assign rearmed = !enable_i || !enable_q || arm_i || (judged_mark && settings.arming != ArmSingle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      single_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
      single_q <= single && !rearmed;
    end
  end

  // EXPECTATION FOR THE NEXT WINNER
  logic   word_open_q;  // valid and enabled
  lanes_t flags_q;
  lanes_t blocked_q;
  logic   second_single_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_open_q     <= 1'b0;
      flags_q         <= '0;
      blocked_q       <= '0;
      second_single_q <= 1'b0;
    end else begin
      word_open_q     <= judged_valid && enable_i;
      flags_q         <= flags;
      blocked_q       <= blocked;
      second_single_q <= single && !rearmed && settings.arming == ArmSingle;
    end
  end

  // PROPERTIES
  lanes_t below;

  assign below = (lanes_t'(1) << winner.lane) - lanes_t'(1);

  always_comb begin
    if (rst_ni && winner.valid) begin
      WinnerOpenWord_A: assert (word_open_q);
      HoldoffSpacing_A: assert (!blocked_q[winner.lane]);
      SingleOnce_A: assert (!second_single_q);
      if (winner.forced) begin
        ForcedLaneZero_A: assert (winner.lane == '0);
        ForcedWholeWord_A: assert (blocked_q == '0);
        ForcedAlone_A: assert ((flags_q & ~blocked_q) == '0);
      end else begin
        WinnerFlag_A: assert (flags_q[winner.lane]);
        WinnerFirst_A: assert ((flags_q & ~blocked_q & below) == '0);
      end
    end
  end

  // INDUCTION SUPPORT
  pos_t remain;

  assign remain = pos_t'(last_lane) + last_holdoff - (pos_t'(last_words) << LaneW);

  always_comb begin
    if (rst_ni) begin
      assert (u_dut.delay_valid_q == valid_q);
      assert (u_dut.delay_mark_q == mark_q);
      for (int unsigned s = 0; s < JudgeDelay; s++) begin
        if (valid_q[s]) begin
          assert (u_dut.delay_q[s].rise == rise_q[s]);
          assert (u_dut.delay_q[s].fall == fall_q[s]);
        end
      end
      assert (u_dut.copy_q.mode == copy_q.mode);
      assert (u_dut.copy_q.edge_slope == copy_q.edge_slope);
      assert (u_dut.copy_q.arming == copy_q.arming);
      assert (pos_t'(u_dut.copy_q.holdoff_extra) + pos_t'(HoldoffMin) == holdoff_of(copy_q.holdoff));
      assert (u_dut.enable_q == enable_q);
      assert (!single || !u_dut.armed_q);
      assert (u_dut.hold_first_q == winner.valid);
      if (winner.valid) begin
        assert (u_dut.hold_lane_q == winner.lane);
      end
      if (last_valid) begin
        assert (last_holdoff == holdoff_of(copy_q.holdoff));
        assert (last_words != '0);
        assert (winner.valid || last_words >= words_t'(2));
      end
      if (u_dut.hold_rest_q) begin
        assert (last_valid && !winner.valid && last_words >= words_t'(2));
        assert ((pos_t'(last_words) << LaneW) <= pos_t'(last_lane) + last_holdoff);
        assert (pos_t'(u_dut.remain_q) == remain);
      end else if (last_valid && !winner.valid && last_words >= words_t'(2)) begin
        assert ((pos_t'(last_words) << LaneW) >= pos_t'(last_lane) + last_holdoff);
      end
    end
  end

endmodule
