// Pulse-width and runt qualifiers on levels A and B.
module ctdc_trig_width
  import ctdc_trig_pkg::*;
(
    input  logic       clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic       rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Only the crossings of levels A and B and the word flags are used.
    // verilator lint_off UNUSEDSIGNAL
    input  front_t     front_i,
    input  cfg_t       cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    output width_out_t width_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned PosW = LaneW + 1;
  localparam int unsigned Stages = StQual - StFront;

  typedef logic [PosW-1:0] pos_t;  // found bit over the lane index

  typedef struct packed {
    logic   check;  // the width condition applies
    cond_e  cond;
    width_t lo;
    width_t hi;
  } limit_t;

  typedef struct packed {
    mode_e  mode;
    slope_e polarity;
    cond_e  cond;
    logic   runt_width;
    width_t width_lo;
    width_t width_hi;
  } width_cfg_t;

  // Cycle 3: ending crossings and the crossing before each lane
  typedef struct packed {
    logic             valid;
    lanes_t           ending;    // ending crossings of the selected polarity
    lanes_t           negative;
    lanes_t           use_b;     // positive runt, measured on level B
    pos_t [Lanes-1:0] prev;      // last crossing before the lane on the measured level
    width_t           age_a;     // samples from the last crossing of A to lane 0
    width_t           age_b;
    limit_t           limit;
  } scan_t;

  // Cycle 4: widths
  typedef struct packed {
    logic               valid;
    lanes_t             ending;
    lanes_t             negative;
    width_t [Lanes-1:0] width;
    limit_t             limit;
  } measure_t;

  // SETTINGS COPY
  // Each unit reads only some fields of the set.
  // verilator lint_off UNUSEDSIGNAL
  function automatic width_cfg_t width_cfg(cfg_t cfg);
    return '{
        mode: cfg.mode,
        polarity: cfg.polarity,
        cond: cfg.cond,
        runt_width: cfg.runt_width,
        width_lo: cfg.width_lo,
        width_hi: cfg.width_hi
    };
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  width_cfg_t cfg_active;
  width_cfg_t copy_q;
  width_cfg_t cfg_use;

  assign cfg_active = width_cfg(cfg_i);

  assign cfg_use = front_i.mark ? cfg_active : copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= width_cfg(CfgReset);
    end else if (front_i.mark) begin
      copy_q <= cfg_active;
    end
  end

  // PREVIOUS CROSSING
  lanes_t             cross_a;
  lanes_t             cross_b;
  pos_t   [Lanes-1:0] lane_pos;
  pos_t   [Lanes-1:0] last_a;  // last crossing at or before the lane
  pos_t   [Lanes-1:0] last_b;
  pos_t   [Lanes-1:0] prev_a;  // last crossing before the lane
  pos_t   [Lanes-1:0] prev_b;

  assign cross_a = front_i.a.rise | front_i.a.fall;
  assign cross_b = front_i.b.rise | front_i.b.fall;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane_pos
    assign lane_pos[lane] = {1'b1, lane_t'(lane)};
  end

  ctdc_trig_prefix #(
      .NumLanes(Lanes),
      .ValW    (PosW)
  ) u_last_a (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .decide_i(cross_a),
      .value_i (lane_pos),
      .carry_i ('0),
      .state_o (last_a)
  );

  ctdc_trig_prefix #(
      .NumLanes(Lanes),
      .ValW    (PosW)
  ) u_last_b (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .decide_i(cross_b),
      .value_i (lane_pos),
      .carry_i ('0),
      .state_o (last_b)
  );

  assign prev_a[0] = '0;
  assign prev_b[0] = '0;

  for (genvar lane = 1; lane < Lanes; lane++) begin : gen_prev
    assign prev_a[lane] = last_a[lane-1];
    assign prev_b[lane] = last_b[lane-1];
  end

  // CARRIED AGES
  width_t age_a_q;
  width_t age_b_q;
  width_t age_a_in;
  width_t age_b_in;
  width_t age_a_d;
  width_t age_b_d;

  function automatic width_t age_after(pos_t last, width_t age_in);
    logic [WidthW:0] sum;
    pos_t            rest;  // samples after the last crossing, 1 to Lanes
    sum  = {1'b0, age_in} + (WidthW + 1)'(Lanes);
    rest = pos_t'(Lanes) - {1'b0, last[LaneW-1:0]};
    if (last[LaneW]) return width_t'(rest);
    return sum[WidthW] ? WidthMax : sum[WidthW-1:0];
  endfunction

  assign age_a_in = front_i.restart ? '0 : age_a_q;
  assign age_b_in = front_i.restart ? '0 : age_b_q;
  assign age_a_d  = age_after(last_a[Lanes-1], age_a_in);
  assign age_b_d  = age_after(last_b[Lanes-1], age_b_in);

  // START SEEN
  logic   seen_a_q;
  logic   seen_a_in;
  lanes_t seen_a;  // a crossing of A since the restart lies before the lane

  assign seen_a_in = seen_a_q & ~front_i.restart;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_seen
    assign seen_a[lane] = seen_a_in | prev_a[lane][LaneW];
  end

  // RUNT FLAGS
  // A crossing since the runt started, after each lane. Set and clear on one lane resolve to
  // set, because the fast edge crossed the runt level first. A restart starts both flags set,
  // the value that cannot end a runt.
  logic   runt_pos_q;
  logic   runt_neg_q;
  lanes_t runt_pos;
  lanes_t runt_neg;

  ctdc_trig_prefix #(
      .NumLanes(Lanes),
      .ValW    (1)
  ) u_runt_pos (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .decide_i(front_i.a.rise | front_i.b.rise),
      .value_i (front_i.a.rise),
      .carry_i (runt_pos_q | front_i.restart),
      .state_o (runt_pos)
  );

  ctdc_trig_prefix #(
      .NumLanes(Lanes),
      .ValW    (1)
  ) u_runt_neg (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .decide_i(front_i.b.fall | front_i.a.fall),
      .value_i (front_i.b.fall),
      .carry_i (runt_neg_q | front_i.restart),
      .state_o (runt_neg)
  );

  // HISTORY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_a_q    <= '0;
      age_b_q    <= '0;
      seen_a_q   <= 1'b0;
      runt_pos_q <= 1'b1;
      runt_neg_q <= 1'b1;
    end else begin
      age_a_q    <= age_a_d;
      age_b_q    <= age_b_d;
      seen_a_q   <= seen_a_in | last_a[Lanes-1][LaneW];
      runt_pos_q <= runt_pos[Lanes-1];
      runt_neg_q <= runt_neg[Lanes-1];
    end
  end

  // ENDING CROSSINGS
  logic   is_runt;
  logic   want_pos;
  logic   want_neg;
  lanes_t end_pos;
  lanes_t end_neg;
  lanes_t use_b;

  assign is_runt  = cfg_use.mode == ModeRunt;
  assign want_pos = cfg_use.polarity != SlopeFall;
  assign want_neg = cfg_use.polarity != SlopeRise;

  always_comb begin
    if (is_runt) begin
      end_pos = front_i.b.fall & ~runt_pos;
      end_neg = front_i.a.rise & ~runt_neg;
    end else begin
      end_pos = front_i.a.fall & seen_a;
      end_neg = front_i.a.rise & seen_a;
    end
    if (!want_pos) end_pos = '0;
    if (!want_neg) end_neg = '0;
    use_b = is_runt ? end_pos : '0;
  end

  // SCAN REGISTER
  scan_t scan_d;
  scan_t scan_q;

  always_comb begin
    scan_d.valid       = front_i.valid;
    scan_d.ending      = end_pos | end_neg;
    scan_d.negative    = front_i.a.rise;
    scan_d.use_b       = use_b;
    scan_d.age_a       = age_a_in;
    scan_d.age_b       = age_b_in;
    scan_d.limit.check = !is_runt || cfg_use.runt_width;
    scan_d.limit.cond  = cfg_use.cond;
    scan_d.limit.lo    = cfg_use.width_lo;
    scan_d.limit.hi    = cfg_use.width_hi;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      scan_d.prev[lane] = use_b[lane] ? prev_b[lane] : prev_a[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
    end else begin
      scan_q <= scan_d;
    end
  end

  // WIDTHS
  // A pulse that started in this word is the lane difference, otherwise the carried age plus
  // the lane, saturated.
  measure_t measure_d;
  measure_t measure_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_width
    width_t            age;
    logic   [WidthW:0] sum;
    lane_t             span;

    assign age  = scan_q.use_b[lane] ? scan_q.age_b : scan_q.age_a;
    assign sum  = {1'b0, age} + {{(WidthW + 1 - LaneW) {1'b0}}, lane_t'(lane)};
    assign span = lane_t'(lane) - scan_q.prev[lane][LaneW-1:0];

    always_comb begin
      if (scan_q.prev[lane][LaneW]) begin
        measure_d.width[lane] = width_t'(span);
      end else if (sum[WidthW]) begin
        measure_d.width[lane] = WidthMax;
      end else begin
        measure_d.width[lane] = sum[WidthW-1:0];
      end
    end

    `CTDC_ASSERT(WidthNoWrap_A, !scan_q.prev[lane][LaneW] |-> measure_d.width[lane] >= age)
  end

  assign measure_d.valid    = scan_q.valid;
  assign measure_d.ending   = scan_q.ending;
  assign measure_d.negative = scan_q.negative;
  assign measure_d.limit    = scan_q.limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      measure_q <= '0;
    end else begin
      measure_q <= measure_d;
    end
  end

  // LIMITS
  lanes_t below;
  lanes_t above;
  lanes_t meets;
  lanes_t flag_d;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      below[lane] = measure_q.width[lane] < measure_q.limit.lo;
      above[lane] = measure_q.width[lane] > measure_q.limit.hi;
    end
    case (measure_q.limit.cond)
      CondBelow:   meets = below;
      CondAbove:   meets = above;
      CondInside:  meets = ~below & ~above;
      CondOutside: meets = below | above;
      default:     meets = '0;
    endcase
    flag_d = measure_q.ending & (measure_q.limit.check ? meets : '1);
  end

  // OUTPUT REGISTER
  width_out_t width_q;
  logic       valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_q <= '0;
      valid_q <= 1'b0;
    end else begin
      width_q.flag     <= flag_d;
      width_q.negative <= measure_q.negative;
      width_q.width    <= measure_q.width;
      valid_q          <= measure_q.valid;
    end
  end

  assign width_o = width_q;

  // ASSERTIONS
  `CTDC_ASSERT_KNOWN(WidthOutKnown_A, width_o)
  `CTDC_ASSERT(FlagOnValid_A, width_o.flag != '0 |-> valid_q)
  `CTDC_ASSERT(AgeNoWrap_A, !last_a[Lanes-1][LaneW] |-> age_a_d >= age_a_in)
  `CTDC_ASSERT(AgeSaturates_A,
               age_a_in == WidthMax && !last_a[Lanes-1][LaneW] |-> age_a_d == WidthMax)
  `CTDC_ASSERT(RuntRestartSet_A, front_i.restart |-> runt_pos[0] && runt_neg[0])

  `CTDC_COVER(FastRiseLaneZero_C, front_i.valid && front_i.a.rise[0] && front_i.b.rise[0])
  `CTDC_COVER(FastFallLaneZero_C, front_i.valid && front_i.a.fall[0] && front_i.b.fall[0])
  `CTDC_COVER(FastRiseLaneLast_C,
              front_i.valid && front_i.a.rise[Lanes-1] && front_i.b.rise[Lanes-1])
  `CTDC_COVER(FastFallLaneLast_C,
              front_i.valid && front_i.a.fall[Lanes-1] && front_i.b.fall[Lanes-1])
  `CTDC_COVER(SixteenCrossings_C, front_i.valid && $countones(cross_a) >= int'(MaxBits))
  `CTDC_COVER(AgeSaturated_C, age_a_q == WidthMax && seen_a_q)
  `CTDC_COVER(PulseFlag_C, width_o.flag != '0 && $past(!is_runt, Stages))
  `CTDC_COVER(RuntFlag_C, width_o.flag != '0 && $past(is_runt, Stages))

`ifdef CTDC_ASSERTIONS_ON
  // Ending crossings of the word, kept for checking only.
  typedef struct packed {
    logic   valid;
    logic   runt;
    lanes_t rise_a;
    lanes_t fall_a;
    lanes_t fall_b;
  } shadow_t;

  shadow_t [Stages-1:0] shadow_q;
  lanes_t               allowed;
  lanes_t               at_lo;
  lanes_t               at_hi;
  lanes_t               saturated;
  lanes_t               long_pulse;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
    end else begin
      shadow_q[0] <= '{
          valid: front_i.valid,
          runt: is_runt,
          rise_a: front_i.a.rise,
          fall_a: front_i.a.fall,
          fall_b: front_i.b.fall
      };
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        shadow_q[stage] <= shadow_q[stage-1];
      end
    end
  end

  assign allowed = shadow_q[Stages-1].rise_a |
                   (shadow_q[Stages-1].runt ? shadow_q[Stages-1].fall_b :
                                              shadow_q[Stages-1].fall_a);

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      at_lo[lane]      = measure_q.width[lane] == measure_q.limit.lo;
      at_hi[lane]      = measure_q.width[lane] == measure_q.limit.hi;
      saturated[lane]  = measure_q.width[lane] == WidthMax;
      long_pulse[lane] = measure_q.width[lane] >= width_t'(4 * Lanes);
    end
  end

  `CTDC_ASSERT(Latency_A, valid_q == shadow_q[Stages-1].valid)
  `CTDC_ASSERT(FlagOnEnding_A, (width_o.flag & ~allowed) == '0)
  `CTDC_ASSERT(FlagPolarity_A,
               (width_o.flag & (width_o.negative ^ shadow_q[Stages-1].rise_a)) == '0)

  `CTDC_COVER(WidthAtLo_C, (flag_d & at_lo) != '0)
  `CTDC_COVER(WidthAtHi_C, (flag_d & at_hi) != '0)
  `CTDC_COVER(WidthSaturated_C, (flag_d & saturated) != '0)
  `CTDC_COVER(PulseOverWords_C, (flag_d & long_pulse) != '0)
`endif

endmodule
