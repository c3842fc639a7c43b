// Input register, source selects and hysteresis comparators of levels A, B and C.
module ctdc_trig_front
  import ctdc_pkg::cyc_t;
  import ctdc_trig_pkg::*;
#(
    parameter int unsigned NumCh = 4
) (
    input  logic               clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic               adc_valid_i,
    input  cyc_t               adc_cycle_i,
    input  word_t  [NumCh-1:0] adc_word_i,
    // Only the fields the front reads are used.
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t               cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic               apply_i,
    output front_t             front_o,
    output logic               gap_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned NumLevels = 3;
  localparam int unsigned LevelA = 0;
  localparam int unsigned LevelB = 1;
  localparam int unsigned LevelC = 2;

  typedef struct packed {
    mode_e  mode;
    src_t   primary;
    src_t   clock_src;
    level_t level_a;
    level_t level_b;
    level_t level_c;
  } front_cfg_t;

  // INPUT REGISTER
  word_t [NumCh-1:0] word_q;
  cyc_t              cycle_q;
  logic              valid_q;
  logic              restart_q;
  logic              mark_q;
  logic              gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q    <= '0;
      cycle_q   <= '0;
      valid_q   <= 1'b0;
      restart_q <= 1'b0;
      mark_q    <= 1'b0;
      gap_q     <= 1'b0;
    end else begin
      word_q    <= adc_word_i;
      cycle_q   <= adc_cycle_i;
      valid_q   <= adc_valid_i;
      restart_q <= apply_i | (adc_valid_i & ~valid_q);
      mark_q    <= apply_i;
      gap_q     <= ~adc_valid_i & valid_q;
    end
  end

  assign gap_o = gap_q;

  // SETTINGS COPY
  // Each unit reads only some fields of the set.
  // verilator lint_off UNUSEDSIGNAL
  function automatic front_cfg_t front_cfg(cfg_t cfg);
    return '{
        mode: cfg.mode,
        primary: cfg.primary,
        clock_src: cfg.clock_src,
        level_a: cfg.level_a,
        level_b: cfg.level_b,
        level_c: cfg.level_c
    };
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  front_cfg_t cfg_active;
  front_cfg_t copy_q;
  front_cfg_t cfg_use;

  assign cfg_active = front_cfg(cfg_i);

  assign cfg_use = mark_q ? cfg_active : copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= front_cfg(CfgReset);
    end else if (mark_q) begin
      copy_q <= cfg_active;
    end
  end

  // SOURCE SELECTS
  word_t primary_word;
  word_t clock_word;
  word_t source_word;

  always_comb begin
    primary_word = word_q[0];
    clock_word   = word_q[0];
    for (int unsigned ch = 1; ch < NumCh; ch++) begin
      if (cfg_use.primary == src_t'(ch)) primary_word = word_q[ch];
      if (cfg_use.clock_src == src_t'(ch)) clock_word = word_q[ch];
    end
  end

  assign source_word = (cfg_use.mode == ModePattern) ? clock_word : primary_word;

  // DECISIONS
  // A sample at or above T sets the level and one below T - H clears it. Lane 0 of a restart
  // word always decides, so the carried state never reaches it.
  level_t [NumLevels-1:0] level;
  word_t  [NumLevels-1:0] level_word;
  lanes_t [NumLevels-1:0] set_d;
  lanes_t [NumLevels-1:0] clear_d;

  assign level[LevelA]      = cfg_use.level_a;
  assign level[LevelB]      = cfg_use.level_b;
  assign level[LevelC]      = cfg_use.level_c;
  assign level_word[LevelA] = primary_word;
  assign level_word[LevelB] = primary_word;
  assign level_word[LevelC] = clock_word;

  for (genvar lv = 0; lv < NumLevels; lv++) begin : gen_decide
    sample_t low;

    assign low = level[lv].thresh - level[lv].hyst;

    always_comb begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        set_d[lv][lane]   = level_word[lv][lane] >= level[lv].thresh;
        clear_d[lv][lane] = level_word[lv][lane] < low;
      end
      if (restart_q) clear_d[lv][0] = ~set_d[lv][0];
    end
  end

  // DECISION REGISTER
  lanes_t [NumLevels-1:0] set_q;
  lanes_t [NumLevels-1:0] clear_q;
  word_t                  source_q;
  cyc_t                   dec_cycle_q;
  logic                   dec_valid_q;
  logic                   dec_restart_q;
  logic                   dec_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q         <= '0;
      clear_q       <= '0;
      source_q      <= '0;
      dec_cycle_q   <= '0;
      dec_valid_q   <= 1'b0;
      dec_restart_q <= 1'b0;
      dec_mark_q    <= 1'b0;
    end else begin
      set_q         <= set_d;
      clear_q       <= clear_d;
      source_q      <= source_word;
      dec_cycle_q   <= cycle_q;
      dec_valid_q   <= valid_q;
      dec_restart_q <= restart_q;
      dec_mark_q    <= mark_q;
    end
  end

  // PREFIX
  front_t                       front_q;
  front_t                       front_d;
  level_cross_t [NumLevels-1:0] cross_q;
  lanes_t       [NumLevels-1:0] state;
  lanes_t       [NumLevels-1:0] rise;
  lanes_t       [NumLevels-1:0] fall;

  assign cross_q[LevelA] = front_q.a;
  assign cross_q[LevelB] = front_q.b;
  assign cross_q[LevelC] = front_q.c;

  for (genvar lv = 0; lv < NumLevels; lv++) begin : gen_prefix
    logic   carry;
    lanes_t prior;  // state before each sample

    assign carry = cross_q[lv].state[Lanes-1];

    ctdc_trig_prefix #(
        .NumLanes(Lanes),
        .ValW    (1)
    ) u_prefix (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .decide_i(set_q[lv] | clear_q[lv]),
        .value_i (set_q[lv]),
        .carry_i (carry),
        .state_o (state[lv])
    );

    assign prior = {state[lv][Lanes-2:0], carry};

    // No crossing on an invalid word, nor on lane 0 of a restart word.
    always_comb begin
      rise[lv] = state[lv] & ~prior;
      fall[lv] = ~state[lv] & prior;
      if (dec_restart_q) begin
        rise[lv][0] = 1'b0;
        fall[lv][0] = 1'b0;
      end
      if (!dec_valid_q) begin
        rise[lv] = '0;
        fall[lv] = '0;
      end
    end
  end

  // FRONT REGISTER
  always_comb begin
    front_d.valid       = dec_valid_q;
    front_d.restart     = dec_restart_q;
    front_d.mark        = dec_mark_q;
    front_d.cycle       = dec_cycle_q;
    front_d.a.state     = state[LevelA];
    front_d.a.rise      = rise[LevelA];
    front_d.a.fall      = fall[LevelA];
    front_d.b.state     = state[LevelB];
    front_d.b.rise      = rise[LevelB];
    front_d.b.fall      = fall[LevelB];
    front_d.c.state     = state[LevelC];
    front_d.c.rise      = rise[LevelC];
    front_d.c.fall      = fall[LevelC];
    front_d.source      = source_q;
    front_d.source_prev = front_q.source[Lanes-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q <= '0;
    end else begin
      front_q <= front_d;
    end
  end

  assign front_o = front_q;

  // ASSERTIONS
  `CTDC_ASSERT_KNOWN(FrontKnown_A, front_o)
  `CTDC_ASSERT_KNOWN(GapKnown_A, gap_o)
  `CTDC_ASSERT(MarkRestart_A, front_q.mark |-> front_q.restart)
  `CTDC_ASSERT(GapAfterValid_A, gap_o |-> !valid_q && $past(valid_q))

  for (genvar lv = 0; lv < NumLevels; lv++) begin : gen_check
    `CTDC_ASSERT(CrossOnValid_A, !front_q.valid |-> (cross_q[lv].rise | cross_q[lv].fall) == '0)
    `CTDC_ASSERT(NoRestartCross_A, front_q.restart |-> !cross_q[lv].rise[0] && !cross_q[lv].fall[0])
    `CTDC_ASSERT(RiseFallApart_A, (cross_q[lv].rise & cross_q[lv].fall) == '0)
    `CTDC_ASSERT(RiseHigh_A, (cross_q[lv].rise & ~cross_q[lv].state) == '0)
    `CTDC_ASSERT(FallLow_A, (cross_q[lv].fall & cross_q[lv].state) == '0)
  end

  `CTDC_COVER(CarryCrossLaneZero_C,
              front_q.valid && !front_q.restart && (front_q.a.rise[0] || front_q.a.fall[0]))
  `CTDC_COVER(SixteenRises_C, front_q.valid && $countones(front_q.a.rise) == int'(MaxBits))
  `CTDC_COVER(SixteenFalls_C, front_q.valid && $countones(front_q.a.fall) == int'(MaxBits))
  `CTDC_COVER(RestartByGap_C, front_q.valid && front_q.restart && !front_q.mark)
  `CTDC_COVER(RestartByApply_C, front_q.mark)
  `CTDC_COVER(ApplyOnGap_C, front_q.mark && !front_q.valid)

`ifdef CTDC_ASSERTIONS_ON
  // Word flags of the input register, delayed to the front register for checking only.
  logic [StFront-1:0][2:0] flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else begin
      flags_q[0] <= {valid_q, restart_q, mark_q};
      for (int unsigned stage = 1; stage < StFront; stage++) begin
        flags_q[stage] <= flags_q[stage-1];
      end
    end
  end

  `CTDC_ASSERT(Latency_A, {front_q.valid, front_q.restart, front_q.mark} == flags_q[StFront-1])

  logic at_threshold;

  always_comb begin
    at_threshold = 1'b0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (primary_word[lane] == level[LevelA].thresh) at_threshold = valid_q;
    end
  end

  `CTDC_COVER(SampleAtThreshold_C, at_threshold)
`endif

endmodule
