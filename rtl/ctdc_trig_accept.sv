// Trigger acceptance: mode flags, arming, holdoff, auto timeout, force and the winner register.
module ctdc_trig_accept
  import ctdc_pkg::cyc_t;
  import ctdc_trig_pkg::*;
(
    input  logic           clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic           rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Levels B and C, the states and the restart flag are not needed here.
    // verilator lint_off UNUSEDSIGNAL
    input  front_t         front_i,
    input  width_out_t     width_i,
    input  lanes_t         serial_i,
    input  cfg_t           cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           enable_i,
    input  logic           arm_i,
    input  logic           force_i,
    output winner_t        winner_o,
    output accept_status_t status_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned JudgeDelay = StQual - StFront;

  typedef struct packed {
    logic    valid;
    logic    mark;
    cyc_t    cycle;
    lanes_t  rise;
    lanes_t  fall;
    word_t   source;
    sample_t source_prev;
  } delay_t;

  // Settings of the accept unit, with the low thresholds and the holdoff past its two words
  typedef struct packed {
    mode_e    mode;
    slope_e   edge_slope;
    arm_e     arming;
    logic     clock_fall;
    sample_t  high_a;
    sample_t  low_a;
    sample_t  low_b;
    sample_t  high_c;
    sample_t  low_c;
    holdoff_t holdoff_extra;  // max(HOLDOFF, 64) - 64
    auto_t    auto_timeout;
  } settings_t;

  // DELAY LINE
  delay_t [JudgeDelay-1:0] delay_q;
  logic   [JudgeDelay-1:0] delay_valid_q;
  logic   [JudgeDelay-1:0] delay_mark_q;
  delay_t                  word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
      delay_mark_q  <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[JudgeDelay-2:0], front_i.valid};
      delay_mark_q  <= {delay_mark_q[JudgeDelay-2:0], front_i.mark};
    end
  end

  // The payload needs no reset because every use of it is gated by the reset valid bits.
  always_ff @(posedge clk_i) begin
    delay_q[0].cycle       <= front_i.cycle;
    delay_q[0].rise        <= front_i.a.rise;
    delay_q[0].fall        <= front_i.a.fall;
    delay_q[0].source      <= front_i.source;
    delay_q[0].source_prev <= front_i.source_prev;
    for (int unsigned s = 1; s < JudgeDelay; s++) begin
      delay_q[s] <= delay_q[s-1];
    end
  end

  always_comb begin
    word       = delay_q[JudgeDelay-1];
    word.valid = delay_valid_q[JudgeDelay-1];
    word.mark  = delay_mark_q[JudgeDelay-1];
  end

  // SETTINGS COPY
  // Each unit reads only some fields of the set.
  // verilator lint_off UNUSEDSIGNAL
  function automatic settings_t settings_of(cfg_t cfg);
    settings_t result;
    result.mode = cfg.mode;
    result.edge_slope = cfg.edge_slope;
    result.arming = cfg.arming;
    result.clock_fall = cfg.clock_fall;
    result.high_a = cfg.level_a.thresh;
    result.low_a = cfg.level_a.thresh - cfg.level_a.hyst;
    result.low_b = cfg.level_b.thresh - cfg.level_b.hyst;
    result.high_c = cfg.level_c.thresh;
    result.low_c = cfg.level_c.thresh - cfg.level_c.hyst;
    result.holdoff_extra = (cfg.holdoff < holdoff_t'(HoldoffMin)) ? '0 :
        cfg.holdoff - holdoff_t'(HoldoffMin);
    result.auto_timeout = cfg.auto_timeout;
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  settings_t active;
  settings_t copy_q;
  settings_t settings;

  assign active = settings_of(cfg_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= settings_of(CfgReset);
    end else if (word.mark) begin
      copy_q <= active;
    end
  end

  assign settings = word.mark ? active : copy_q;

  // COMMANDS
  // Every command and the marked word act on the word judged in their cycle, before it is judged.
  logic enable_q;
  logic armed_q;
  logic single_done_q;
  logic force_pending_q;
  logic enable_rise;
  logic apply_arms;
  logic armed;
  logic single_done;
  logic force_pending;

  assign enable_rise = enable_i && !enable_q;
  assign apply_arms  = word.mark && settings.arming != ArmSingle;

  always_comb begin
    armed         = armed_q;
    single_done   = single_done_q;
    force_pending = force_pending_q;
    if (!enable_i) begin
      armed         = 1'b0;
      single_done   = 1'b0;
      force_pending = 1'b0;
    end else begin
      if (enable_rise || apply_arms || arm_i) begin
        armed       = 1'b1;
        single_done = 1'b0;
      end
      // A FORCE after the single trigger would otherwise fire at the next ARM.
      if (force_i && !single_done) begin
        force_pending = 1'b1;
      end
    end
  end

  // HOLDOFF
  // The word after a trigger is blocked whole while remain = lane + max(HOLDOFF, 64) - 64 is
  // formed. From the next word on, lanes below remain are blocked and remain drops by 32 a word.
  logic     hold_first_q;  // word right after a trigger
  logic     hold_rest_q;  // remain counts down
  lane_t    hold_lane_q;
  holdoff_t remain_q;
  logic     hold_cleared;
  lanes_t   blocked;
  logic     remain_wide;

  assign hold_cleared = word.mark || !enable_i;
  assign remain_wide  = |remain_q[HoldoffW-1:LaneW];

  always_comb begin
    blocked = '0;
    if (!hold_cleared) begin
      if (hold_first_q || (hold_rest_q && remain_wide)) begin
        blocked = '1;
      end else if (hold_rest_q) begin
        for (int unsigned l = 0; l < Lanes; l++) begin
          blocked[l] = lane_t'(l) < remain_q[LaneW-1:0];
        end
      end
    end
  end

  // FLAGS
  lanes_t edge_flags;
  lanes_t flags;
  lanes_t negative_flags;
  logic   active_word;
  lanes_t eligible;
  lanes_t real_flags;

  assign edge_flags = (settings.edge_slope != SlopeFall ? word.rise : '0) |
                      (settings.edge_slope != SlopeRise ? word.fall : '0);

  always_comb begin
    unique case (settings.mode)
      ModeEdge: begin
        flags          = edge_flags;
        negative_flags = word.fall;
      end
      ModeWidth, ModeRunt: begin
        flags          = width_i.flag;
        negative_flags = width_i.negative;
      end
      ModePattern: begin
        flags          = serial_i;
        negative_flags = {Lanes{settings.clock_fall}};
      end
    endcase
  end

  assign active_word = word.valid && enable_i && armed;
  assign eligible    = active_word ? ~blocked : '0;
  assign real_flags  = flags & eligible;

  // FIRST LANE
  // Kogge-Stone OR of the lanes below each lane, then the one-hot first lane and its index.
  lanes_t [LaneW:0] seen;
  lanes_t           first;
  lane_t            first_lane;

  assign seen[0] = real_flags;
  for (genvar step = 0; step < LaneW; step++) begin : gen_seen
    assign seen[step+1] = seen[step] | (seen[step] << (1 << step));
  end

  assign first = real_flags & ~(seen[LaneW] << 1);

  always_comb begin
    first_lane = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (first[l]) begin
        first_lane = first_lane | lane_t'(l);
      end
    end
  end

  // AUTO TIMER
  auto_t auto_count_q;
  auto_t auto_count;
  logic  timed_out;

  assign auto_count = hold_cleared ? '0 : auto_count_q;
  assign timed_out  = settings.arming == ArmAuto && auto_count >= settings.auto_timeout;

  // DECISION
  logic take_real;
  logic take_forced;
  logic take;
  logic word_eligible;
  logic counted;

  assign word_eligible = active_word && blocked == '0;
  assign take_real     = real_flags != '0;
  assign take_forced   = !take_real && word_eligible && (force_pending || timed_out);
  assign take          = take_real || take_forced;
  assign counted       = enable_i && armed && blocked == '0;

  // STATE UPDATE
  logic     armed_d;
  logic     single_done_d;
  logic     single_take;
  logic     force_pending_d;
  logic     hold_first_d;
  logic     hold_rest_d;
  lane_t    hold_lane_d;
  holdoff_t remain_d;
  auto_t    auto_count_d;
  seq_t     seq_q;
  logic     single_take_q;

  // An ARM can clear SINGLE_DONE and the trigger set it again in one word, so the interrupt
  // takes this pulse rather than a rise of the status bit.
  assign single_take = take && settings.arming == ArmSingle;

  always_comb begin
    armed_d         = armed;
    single_done_d   = single_done;
    force_pending_d = force_pending;
    if (take) begin
      force_pending_d = 1'b0;
      if (single_take) begin
        armed_d       = 1'b0;
        single_done_d = 1'b1;
      end
    end
  end

  always_comb begin
    hold_first_d = 1'b0;
    hold_rest_d  = 1'b0;
    hold_lane_d  = hold_lane_q;
    remain_d     = remain_q;
    if (take) begin
      hold_first_d = 1'b1;
      hold_lane_d  = take_real ? first_lane : '0;
    end else if (!hold_cleared) begin
      if (hold_first_q) begin
        hold_rest_d = 1'b1;
        remain_d    = copy_q.holdoff_extra + holdoff_t'(hold_lane_q);
      end else if (hold_rest_q && remain_wide) begin
        hold_rest_d = 1'b1;
        remain_d    = remain_q - holdoff_t'(Lanes);
      end
    end
  end

  always_comb begin
    if (take) begin
      auto_count_d = '0;
    end else if (counted && auto_count != '1) begin
      auto_count_d = auto_count + auto_t'(1);
    end else begin
      auto_count_d = auto_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q        <= 1'b0;
      armed_q         <= 1'b0;
      single_done_q   <= 1'b0;
      single_take_q   <= 1'b0;
      force_pending_q <= 1'b0;
      hold_first_q    <= 1'b0;
      hold_rest_q     <= 1'b0;
      hold_lane_q     <= '0;
      remain_q        <= '0;
      auto_count_q    <= '0;
      seq_q           <= '0;
    end else begin
      enable_q        <= enable_i;
      armed_q         <= armed_d;
      single_done_q   <= single_done_d;
      single_take_q   <= single_take;
      force_pending_q <= force_pending_d;
      hold_first_q    <= hold_first_d;
      hold_rest_q     <= hold_rest_d;
      hold_lane_q     <= hold_lane_d;
      remain_q        <= remain_d;
      auto_count_q    <= auto_count_d;
      seq_q           <= seq_q + seq_t'(take);
    end
  end

  // WINNER
  logic    negative;
  logic    fall;
  width_t  width;
  sample_t level;
  winner_t winner_d;
  winner_t winner_q;

  always_comb begin
    negative = |(first & negative_flags);
    width    = '0;
    if (settings.mode == ModeWidth || settings.mode == ModeRunt) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        width = width | (first[l] ? width_i.width[l] : '0);
      end
    end
    unique case (settings.mode)
      ModeEdge: begin
        fall  = negative;
        level = fall ? settings.low_a : settings.high_a;
      end
      ModeWidth: begin
        fall  = !negative;
        level = fall ? settings.low_a : settings.high_a;
      end
      ModeRunt: begin
        // A positive runt ends falling through B, a negative one rising through A.
        fall  = !negative;
        level = fall ? settings.low_b : settings.high_a;
      end
      ModePattern: begin
        fall  = settings.clock_fall;
        level = fall ? settings.low_c : settings.high_c;
      end
    endcase
  end

  always_comb begin
    winner_d = '0;
    if (take) begin
      winner_d.valid       = 1'b1;
      winner_d.forced      = take_forced;
      winner_d.mode        = settings.mode;
      winner_d.seq         = seq_q;
      winner_d.cycle       = word.cycle;
      winner_d.source      = word.source;
      winner_d.source_prev = word.source_prev;
      if (take_real) begin
        winner_d.negative = negative;
        winner_d.width    = width;
        winner_d.lane     = first_lane;
        winner_d.fall     = fall;
        winner_d.level    = level;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      winner_q <= '0;
    end else begin
      winner_q <= winner_d;
    end
  end

  assign winner_o               = winner_q;

  // STATUS
  assign status_o.armed         = armed_q;
  assign status_o.holdoff       = hold_first_q || (hold_rest_q && remain_q != '0);
  assign status_o.single_done   = single_done_q;
  assign status_o.force_pending = force_pending_q;
  assign status_o.single_taken  = single_take_q;

  // ASSERTIONS
`ifdef CTDC_ASSERTIONS_ON
  localparam int unsigned GapW = 40;  // cycles between triggers, saturating

  typedef logic [GapW-1:0] gap_t;

  // Position of the last trigger and the holdoff it set, kept until APPLY or ENABLE low. The
  // count starts at 0 in the cycle after the trigger, so the word judged then is one word later.
  logic   spaced_q;
  gap_t   since_q;
  lane_t  last_lane_q;
  gap_t   last_holdoff_q;
  logic   taken_since_arm_q;
  logic   take_q;
  logic   take_real_q;
  lanes_t real_flags_q;
  lane_t  take_lane;

  gap_t   distance;
  gap_t   holdoff_end;
  lanes_t below;

  assign take_lane   = take_real ? first_lane : '0;
  assign distance    = ((since_q + gap_t'(1)) << LaneW) + gap_t'(take_lane);
  assign holdoff_end = gap_t'(last_lane_q) + last_holdoff_q;
  assign below       = (lanes_t'(1) << winner_o.lane) - lanes_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spaced_q          <= 1'b0;
      since_q           <= '0;
      last_lane_q       <= '0;
      last_holdoff_q    <= '0;
      taken_since_arm_q <= 1'b0;
      take_q            <= 1'b0;
      take_real_q       <= 1'b0;
      real_flags_q      <= '0;
    end else begin
      take_q       <= take;
      take_real_q  <= take_real;
      real_flags_q <= real_flags;
      if (take) begin
        spaced_q       <= 1'b1;
        since_q        <= '0;
        last_lane_q    <= take_lane;
        last_holdoff_q <= gap_t'(settings.holdoff_extra) + gap_t'(HoldoffMin);
      end else if (hold_cleared) begin
        spaced_q <= 1'b0;
      end else if (since_q != '1) begin
        since_q <= since_q + gap_t'(1);
      end
      if (single_take) begin
        taken_since_arm_q <= 1'b1;
      end else if (!enable_i || enable_rise || apply_arms || arm_i) begin
        taken_since_arm_q <= 1'b0;
      end
    end
  end

  `CTDC_ASSERT(HoldoffSpacing_A, take && spaced_q && !hold_cleared |-> distance >= holdoff_end)
  `CTDC_ASSERT(OneTrigger_A, $onehot0(first))
  `CTDC_ASSERT(OneKind_A, !(take_real && take_forced))
  `CTDC_ASSERT(ForcedAlone_A, take_forced |-> (flags & eligible) == '0)
  `CTDC_ASSERT(ForcedWholeWord_A, take_forced |-> blocked == '0 && word.valid)
  `CTDC_ASSERT(RealEligible_A, take_real |-> (first & blocked) == '0 && word.valid && armed)
  `CTDC_ASSERT(WinnerForced_A, winner_o.forced |-> winner_o.valid && !take_real_q)
  `CTDC_ASSERT(WinnerOnTake_A, winner_o.valid == take_q)
  `CTDC_ASSERT(WinnerFirst_A, winner_o.valid && !winner_o.forced |-> (real_flags_q & below) == '0)
  `CTDC_ASSERT(NextWordBlocked_A, take_q && !word.mark |-> !take)
  `CTDC_ASSERT(MarkProgress_A, word.mark == $past(front_i.mark, JudgeDelay))
  `CTDC_ASSERT(ValidProgress_A, word.valid == $past(front_i.valid, JudgeDelay))
  `CTDC_ASSERT(MarkAlone_A, front_i.mark |-> delay_mark_q == '0)
  `CTDC_ASSERT(SingleOnce_A, single_take && !arm_i && !enable_rise |-> !taken_since_arm_q)
  `CTDC_ASSERT(DisabledIdle_A, !enable_i |-> !take)
  `CTDC_ASSERT(HoldStates_A, !(hold_first_q && hold_rest_q))

  `CTDC_COVER(HoldoffEndsMidWord_C,
              take_real && hold_rest_q && !remain_wide && remain_q != '0 && !hold_cleared)
  `CTDC_COVER(TimeoutMeetsReal_C, take_real && timed_out && word_eligible)
  `CTDC_COVER(ForceMeetsReal_C, take_real && force_i)
  `CTDC_COVER(ArmAndTrigger_C, take && arm_i && !armed_q)
  `CTDC_COVER(AutoForced_C, take_forced && timed_out && !force_pending)
  `CTDC_COVER(SingleDone_C, single_done_d && !single_done_q)
  `CTDC_COVER(SingleRetaken_C, single_take && single_done_q)
  `CTDC_COVER(ApplyInHoldoff_C, word.mark && (hold_first_q || hold_rest_q))
`endif

  `CTDC_ASSERT_KNOWN(WinnerKnown_A, winner_o)
  `CTDC_ASSERT_KNOWN(StatusKnown_A, status_o)

endmodule
