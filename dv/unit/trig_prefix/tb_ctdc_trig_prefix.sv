// Unit testbench of the level comparators, the width qualifiers behind them and the prefix scan.
module tb_ctdc_trig_prefix;
  import ctdc_pkg::cyc_t;
  import ctdc_trig_pkg::*;

  // Integer arguments and loop indices are wider than the fields they fill.
  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned NumCh = 2;
  localparam int unsigned NumLevels = 3;
  localparam int unsigned Words = 24000;
  localparam int unsigned MinWords = 20000;
  localparam int unsigned ScanChecks = 20000;
  localparam int unsigned ResetAt = Words / 2;
  localparam int unsigned ApplySpacing = 12;  // cycles the settings stay put after an APPLY
  localparam int unsigned SatWords = (1 << (WidthW - LaneW)) + 2;  // one pulse past 2^24 samples
  localparam int unsigned MaxCycles = Words + SatWords + ScanChecks + 200;
  localparam int unsigned ShortLanes = 7;  // odd lane count for the generic scan
  localparam int unsigned PosW = LaneW + 1;  // found bit and lane index

  // CLOCK AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycles;

  initial forever #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > int'(MaxCycles)) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // FRONT
  logic               adc_valid = 1'b0;
  cyc_t               adc_cycle = '0;
  word_t  [NumCh-1:0] adc_word = '0;
  cfg_t               cfg;
  logic               apply = 1'b0;
  front_t             front;
  logic               gap;

  ctdc_trig_front #(
      .NumCh(NumCh)
  ) u_front (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .adc_valid_i(adc_valid),
      .adc_cycle_i(adc_cycle),
      .adc_word_i (adc_word),
      .cfg_i      (cfg),
      .apply_i    (apply),
      .front_o    (front),
      .gap_o      (gap)
  );

  // WIDTH QUALIFIERS
  width_out_t width;

  ctdc_trig_width u_width (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .front_i(front),
      .cfg_i  (cfg),
      .width_o(width)
  );

  // PREFIX ALONE
  lanes_t                            scan_decide = '0;
  lanes_t                            scan_value = '0;
  logic                              scan_carry = 1'b0;
  lanes_t                            scan_state;
  logic   [ShortLanes-1:0]           short_decide = '0;
  logic   [ShortLanes-1:0][     1:0] short_value = '0;
  logic   [           1:0]           short_carry = '0;
  logic   [ShortLanes-1:0][     1:0] short_state;
  lanes_t                            pos_decide = '0;
  logic   [     Lanes-1:0][PosW-1:0] pos_value;
  logic   [     Lanes-1:0][PosW-1:0] pos_state;

  ctdc_trig_prefix #(
      .NumLanes(Lanes),
      .ValW    (1)
  ) u_scan (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .decide_i(scan_decide),
      .value_i (scan_value),
      .carry_i (scan_carry),
      .state_o (scan_state)
  );

  ctdc_trig_prefix #(
      .NumLanes(ShortLanes),
      .ValW    (2)
  ) u_short (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .decide_i(short_decide),
      .value_i (short_value),
      .carry_i (short_carry),
      .state_o (short_state)
  );

  // Last marked lane at or below each lane, as the width unit uses the scan.
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_pos
    assign pos_value[lane] = {1'b1, lane_t'(lane)};
  end

  ctdc_trig_prefix #(
      .NumLanes(Lanes),
      .ValW    (PosW)
  ) u_pos (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .decide_i(pos_decide),
      .value_i (pos_value),
      .carry_i ('0),
      .state_o (pos_state)
  );

  // ERRORS
  int errors = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycles, what);
  endtask

  // SETTINGS
  function automatic cfg_t reset_cfg();
    cfg_t value;
    value                = '0;
    value.level_a.thresh = 8'h80;
    value.level_b.thresh = 8'h40;
    value.level_c.thresh = 8'h80;
    value.width_hi       = '1;
    value.holdoff        = HoldoffW'(HoldoffMin);
    value.auto_timeout   = 32'h0001_0000;
    return value;
  endfunction

  function automatic level_t random_level();
    level_t level;
    level.thresh = sample_t'($urandom);
    case ($urandom % 4)
      0: level.hyst = '0;
      1: level.hyst = sample_t'($urandom % 4) & level.thresh;
      default: level.hyst = sample_t'($urandom % (int'(level.thresh) + 1));
    endcase
    return level;
  endfunction

  function automatic cfg_t random_cfg();
    cfg_t value;
    value            = reset_cfg();
    value.mode       = mode_e'($urandom % 4);
    value.primary    = src_t'($urandom % NumCh);
    value.clock_src  = src_t'($urandom % NumCh);
    value.level_a    = random_level();
    value.level_b    = random_level();
    value.level_c    = random_level();
    value.polarity   = slope_e'($urandom % 3);
    value.cond       = cond_e'($urandom % 4);
    value.runt_width = 1'($urandom);
    value.width_lo   = width_t'($urandom % 40);
    value.width_hi   = value.width_lo + width_t'($urandom % 60);
    if ($urandom % 8 == 0) value.width_hi = WidthMax;
    if ($urandom % 8 == 0) value.width_lo = width_t'(1 + $urandom % 3);
    // Runt settings need T_A - H_A above T_B, or APPLY refuses them.
    if (value.mode == ModeRunt) begin
      int low_a;
      value.level_b.thresh = sample_t'($urandom % 200);
      value.level_b.hyst   = sample_t'($urandom % (int'(value.level_b.thresh) + 1));
      if ($urandom % 2 == 0) value.level_b.hyst = sample_t'($urandom % 3) & value.level_b.thresh;
      low_a = int'(value.level_b.thresh) + 1 + int'($urandom % (240 - int'(value.level_b.thresh)));
      value.level_a.hyst = sample_t'($urandom % (256 - low_a));
      if ($urandom % 2 == 0) value.level_a.hyst = sample_t'($urandom % 3) & sample_t'(255 - low_a);
      value.level_a.thresh = sample_t'(low_a + int'(value.level_a.hyst));
    end
    return value;
  endfunction

  // SAMPLES
  // Most samples sit on or next to a threshold or a low threshold of the active levels, so
  // crossings and samples exactly at T are frequent.
  int unsigned spread;  // percent of samples drawn from the whole range
  int unsigned toggle;  // percent of words that alternate high and low sample by sample
  int unsigned calm;  // percent of words that hold one sample throughout
  int unsigned gap_rate;  // percent of invalid words

  function automatic sample_t near_level(level_t level, bit high);
    int value;
    if (high) value = int'(level.thresh) + int'($urandom % 2);
    else value = int'(level.thresh) - int'(level.hyst) - 1 + int'($urandom % 2);
    if (value < 0) value = 0;
    if (value > 255) value = 255;
    return sample_t'(value);
  endfunction

  function automatic sample_t random_sample(cfg_t c);
    level_t level;
    if ($urandom % 100 < spread) return sample_t'($urandom);
    case ($urandom % 3)
      0: level = c.level_a;
      1: level = c.level_b;
      default: level = c.level_c;
    endcase
    return near_level(level, 1'($urandom));
  endfunction

  function automatic word_t random_word(cfg_t c);
    word_t  word;
    level_t level;
    bit     alternate;
    bit     start_high;
    alternate  = $urandom % 100 < toggle;
    start_high = 1'($urandom);
    case ($urandom % 3)
      0: level = c.level_a;
      1: level = c.level_b;
      default: level = c.level_c;
    endcase
    if ($urandom % 100 < calm) begin
      word = {Lanes{random_sample(c)}};
      return word;
    end
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      if (alternate) word[lane] = near_level(level, start_high ^ lane[0]);
      else word[lane] = random_sample(c);
    end
    return word;
  endfunction

  // REFERENCE COMPARATOR
  // One sample at a time, with the settings of the last marked word.
  cfg_t    model_cfg;
  bit      model_prev_valid;
  bit      model_state       [NumLevels];
  sample_t model_prev_source;
  bit      model_prev_known;

  typedef struct {
    front_t value;
    bit     check_prev;
  } expect_t;

  expect_t expect_q[$];
  bit      gap_q   [$];

  function automatic level_t model_level(int lv);
    case (lv)
      0: return model_cfg.level_a;
      1: return model_cfg.level_b;
      default: return model_cfg.level_c;
    endcase
  endfunction

  int unsigned at_threshold = 0;  // valid samples exactly at T

  // REFERENCE QUALIFIERS
  // Pulses and runts followed crossing by crossing, with sample indices counted across words.
  localparam longint WidthLimit = (longint'(1) << WidthW) - 1;

  longint     model_sample;  // index of lane 0 of the current word
  longint     model_last_a;  // last crossing of A
  longint     model_last_b;
  bit         model_seen_a;
  bit         model_runt_pos;  // A crossed since the last rise of B
  bit         model_runt_neg;  // B crossed since the last fall of A
  width_out_t width_expect_q                                        [$];

  function automatic width_t model_span(longint last, longint now);
    longint span;
    span = now - last;
    if (span > WidthLimit) span = WidthLimit;
    return width_t'(span);
  endfunction

  function automatic bit model_meets(width_t span);
    case (model_cfg.cond)
      CondBelow: return span < model_cfg.width_lo;
      CondAbove: return span > model_cfg.width_hi;
      CondInside: return span >= model_cfg.width_lo && span <= model_cfg.width_hi;
      default: return span < model_cfg.width_lo || span > model_cfg.width_hi;
    endcase
  endfunction

  task automatic model_width(front_t f);
    width_out_t want;
    longint     now;
    bit         pos_end;
    bit         neg_end;
    bit         runt;
    bit         need;  // the width condition applies
    width_t     span;

    want = '0;
    runt = model_cfg.mode == ModeRunt;
    if (f.restart) begin
      model_seen_a   = 1'b0;
      model_runt_pos = 1'b1;
      model_runt_neg = 1'b1;
    end
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      now = model_sample + longint'(lane);
      if (f.a.rise[lane]) model_runt_pos = 1'b1;
      else if (f.b.rise[lane]) model_runt_pos = 1'b0;
      if (f.b.fall[lane]) model_runt_neg = 1'b1;
      else if (f.a.fall[lane]) model_runt_neg = 1'b0;

      if (runt) begin
        pos_end = f.b.fall[lane] && !model_runt_pos;
        neg_end = f.a.rise[lane] && !model_runt_neg;
        span    = pos_end ? model_span(model_last_b, now) : model_span(model_last_a, now);
      end else begin
        pos_end = f.a.fall[lane] && model_seen_a;
        neg_end = f.a.rise[lane] && model_seen_a;
        span    = model_span(model_last_a, now);
      end
      if (model_cfg.polarity == SlopeRise) neg_end = 1'b0;
      if (model_cfg.polarity == SlopeFall) pos_end = 1'b0;
      need = !runt || model_cfg.runt_width;
      if ((pos_end || neg_end) && (!need || model_meets(span))) begin
        want.flag[lane]     = 1'b1;
        want.negative[lane] = neg_end;
        want.width[lane]    = span;
      end

      if (f.a.rise[lane] || f.a.fall[lane]) begin
        model_last_a = now;
        model_seen_a = 1'b1;
      end
      if (f.b.rise[lane] || f.b.fall[lane]) model_last_b = now;
    end
    model_sample += longint'(Lanes);
    width_expect_q.push_back(want);
  endtask

  task automatic model_reset();
    model_cfg         = reset_cfg();
    model_prev_valid  = 1'b0;
    model_prev_known  = 1'b0;
    model_prev_source = '0;
    foreach (model_state[lv]) model_state[lv] = 1'b0;
    expect_q.delete();
    gap_q.delete();
    width_expect_q.delete();
    model_sample   = 0;
    model_last_a   = 0;
    model_last_b   = 0;
    model_seen_a   = 1'b0;
    model_runt_pos = 1'b1;
    model_runt_neg = 1'b1;
  endtask

  task automatic model_word(bit valid, cyc_t cycle, word_t [NumCh-1:0] words, bit mark,
                            cfg_t active);
    expect_t      item;
    word_t        primary;
    word_t        clock;
    word_t        level_source;
    level_cross_t level_out;
    level_t       level;
    bit           restart;
    bit           prior;
    bit           now;

    if (mark) model_cfg = active;
    restart = mark || (valid && !model_prev_valid);
    gap_q.push_back(!valid && model_prev_valid);

    primary                = words[model_cfg.primary];
    clock                  = words[model_cfg.clock_src];

    item.value             = '0;
    item.value.valid       = valid;
    item.value.restart     = restart;
    item.value.mark        = mark;
    item.value.cycle       = cycle;
    item.value.source      = (model_cfg.mode == ModePattern) ? clock : primary;
    item.value.source_prev = model_prev_source;
    item.check_prev        = model_prev_known;

    for (int lv = 0; lv < int'(NumLevels); lv++) begin
      level        = model_level(lv);
      level_source = (lv == 2) ? clock : primary;
      level_out    = '0;
      for (int lane = 0; lane < int'(Lanes); lane++) begin
        prior = model_state[lv];
        if (valid && level_source[lane] == level.thresh) at_threshold++;
        if (int'(level_source[lane]) >= int'(level.thresh)) begin
          now = 1'b1;
        end else if (int'(level_source[lane]) < int'(level.thresh) - int'(level.hyst)) begin
          now = 1'b0;
        end else begin
          now = prior;
        end
        if (restart && lane == 0) begin
          now = int'(level_source[lane]) >= int'(level.thresh);
        end else if (valid) begin
          level_out.rise[lane] = now && !prior;
          level_out.fall[lane] = !now && prior;
        end
        level_out.state[lane] = now;
        model_state[lv] = now;
      end
      case (lv)
        0: item.value.a = level_out;
        1: item.value.b = level_out;
        default: item.value.c = level_out;
      endcase
    end

    model_prev_source = item.value.source[Lanes-1];
    model_prev_known  = 1'b1;
    model_prev_valid  = valid;
    expect_q.push_back(item);
    model_width(item.value);
  endtask

  // CHECKS
  int unsigned words_checked = 0;
  int unsigned rises_seen = 0;
  int unsigned falls_seen = 0;
  int unsigned lane0_carry_crossings = 0;
  int unsigned gap_restarts = 0;
  int unsigned apply_restarts = 0;
  int unsigned full_words = 0;
  int unsigned gaps_seen = 0;

  function automatic string level_name(int lv);
    case (lv)
      0: return "A";
      1: return "B";
      default: return "C";
    endcase
  endfunction

  task automatic check_level(int lv, level_cross_t got, level_cross_t want, bit valid);
    if (valid && got.state !== want.state) begin
      fail($sformatf("level %s state %h, model %h", level_name(lv), got.state, want.state));
    end
    if (got.rise !== want.rise) begin
      fail($sformatf("level %s rise %h, model %h", level_name(lv), got.rise, want.rise));
    end
    if (got.fall !== want.fall) begin
      fail($sformatf("level %s fall %h, model %h", level_name(lv), got.fall, want.fall));
    end
  endtask

  task automatic check_front(expect_t item);
    front_t want;
    want = item.value;
    words_checked++;
    if (front.valid !== want.valid) fail($sformatf("valid %b, model %b", front.valid, want.valid));
    if (front.restart !== want.restart) begin
      fail($sformatf("restart %b, model %b", front.restart, want.restart));
    end
    if (front.mark !== want.mark) fail($sformatf("mark %b, model %b", front.mark, want.mark));
    if (front.cycle !== want.cycle)
      fail($sformatf("cycle %0d, model %0d", front.cycle, want.cycle));
    if (front.source !== want.source) fail("source word differs from the model");
    if (item.check_prev && front.source_prev !== want.source_prev) begin
      fail($sformatf("source_prev %0d, model %0d", front.source_prev, want.source_prev));
    end
    check_level(0, front.a, want.a, want.valid);
    check_level(1, front.b, want.b, want.valid);
    check_level(2, front.c, want.c, want.valid);

    rises_seen += $countones(want.a.rise) + $countones(want.b.rise) + $countones(want.c.rise);
    falls_seen += $countones(want.a.fall) + $countones(want.b.fall) + $countones(want.c.fall);
    if (want.valid && !want.restart && (want.a.rise[0] || want.a.fall[0])) begin
      lane0_carry_crossings++;
    end
    if (want.valid && want.restart && !want.mark) gap_restarts++;
    if (want.mark) apply_restarts++;
    if ($countones(want.a.rise) == int'(MaxBits)) full_words++;
  endtask

  // FRONT STIMULUS
  cfg_t staged;
  int apply_wait;  // cycles until a staged set is applied, -1 when none
  int quiet;  // cycles left until the next APPLY may be staged

  int unsigned flags_seen = 0;
  int unsigned runt_flags = 0;
  int unsigned negative_flags = 0;
  int unsigned long_widths = 0;
  int unsigned width_checks = 0;
  int unsigned at_lo_flags = 0;
  int unsigned at_hi_flags = 0;
  int unsigned saturated_flags = 0;

  task automatic check_width(width_out_t want);
    width_checks++;
    if (width.flag !== want.flag) begin
      fail($sformatf("width flags %h, model %h", width.flag, want.flag));
    end
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      if (want.flag[lane]) begin
        flags_seen++;
        if (model_cfg.mode == ModeRunt) runt_flags++;
        if (want.negative[lane]) negative_flags++;
        if (want.width[lane] > width_t'(2 * Lanes)) long_widths++;
        if (want.width[lane] == WidthMax) saturated_flags++;
        if (want.width[lane] == model_cfg.width_lo) at_lo_flags++;
        if (want.width[lane] == model_cfg.width_hi) at_hi_flags++;
        if (width.negative[lane] !== want.negative[lane]) begin
          fail($sformatf(
               "lane %0d negative %b, model %b", lane, width.negative[lane], want.negative[lane]));
        end
        if (width.width[lane] !== want.width[lane]) begin
          fail($sformatf("lane %0d width %0d, model %0d", lane, width.width[lane], want.width[lane]
               ));
        end
      end
    end
  endtask

  // Output of the word presented three cycles ago, gap of the one presented in the last cycle,
  // width flags of the one presented six cycles ago.
  task automatic check_outputs();
    if (width_expect_q.size() == StQual + 1) check_width(width_expect_q.pop_front());
    if (expect_q.size() == 3) check_front(expect_q.pop_front());
    if (gap_q.size() == 1) begin
      if (gap !== gap_q[0]) fail($sformatf("gap_o %b, model %b", gap, gap_q[0]));
      if (gap_q[0]) gaps_seen++;
      void'(gap_q.pop_front());
    end
  endtask

  cyc_t next_cycle = cyc_t'(48'hFFFF_FFFF_F000);

  task automatic present(bit valid, word_t [NumCh-1:0] words, bit mark);
    adc_valid = valid;
    adc_cycle = next_cycle;
    adc_word  = words;
    apply     = mark;
    next_cycle++;
    model_word(valid, adc_cycle, adc_word, mark, cfg);
  endtask

  task automatic drive_cycle(int unsigned word_index);
    bit                valid;
    bit                mark;
    word_t [NumCh-1:0] words;

    check_outputs();

    // settings change up to two cycles ahead of their APPLY pulse
    mark = 1'b0;
    if (apply_wait == 0) begin
      mark       = 1'b1;
      apply_wait = -1;
      quiet      = ApplySpacing;
    end else if (apply_wait > 0) begin
      apply_wait--;
    end else if (quiet > 0) begin
      quiet--;
    end else if ($urandom % 60 == 0) begin
      staged     = random_cfg();
      cfg        = staged;
      apply_wait = $urandom % 3;
      if (apply_wait == 0) begin
        mark       = 1'b1;
        apply_wait = -1;
        quiet      = ApplySpacing;
      end else begin
        apply_wait--;
      end
    end

    if (word_index % 500 == 0) begin
      spread   = $urandom % 40;
      toggle   = $urandom % 30;
      calm     = ($urandom % 2 == 0) ? 0 : $urandom % 95;
      gap_rate = $urandom % 7;
    end

    valid = ($urandom % 100) >= gap_rate;
    if ($urandom % 400 == 0) valid = 1'b0;
    for (int ch = 0; ch < int'(NumCh); ch++) words[ch] = random_word(cfg);
    present(valid, words, mark);
  endtask

  // One positive pulse on level A longer than 2^24 samples, whose width only qualifies when it
  // saturates.

  task automatic step(bit valid, word_t level_word, bit mark);
    word_t [NumCh-1:0] words;
    check_outputs();
    words = {NumCh{level_word}};
    present(valid, words, mark);
    @(negedge clk);
  endtask

  task automatic saturate();
    word_t edge_word;
    repeat (ApplySpacing) step(1'b0, '0, 1'b0);
    cfg                = reset_cfg();
    cfg.mode           = ModeWidth;
    cfg.polarity       = SlopeEither;
    cfg.cond           = CondAbove;
    cfg.width_hi       = WidthMax - 1;
    cfg.level_a.thresh = 8'd128;
    cfg.level_a.hyst   = 8'd16;
    step(1'b1, {Lanes{8'd20}}, 1'b1);
    for (int lane = 0; lane < int'(Lanes); lane++) edge_word[lane] = (lane < 10) ? 8'd20 : 8'd200;
    step(1'b1, edge_word, 1'b0);
    for (int unsigned w = 0; w < SatWords; w++) step(1'b1, {Lanes{8'd120 + 8'(w % 60)}}, 1'b0);
    for (int lane = 0; lane < int'(Lanes); lane++) edge_word[lane] = (lane < 5) ? 8'd200 : 8'd20;
    step(1'b1, edge_word, 1'b0);
    repeat (StQual + 1) step(1'b1, {Lanes{8'd20}}, 1'b0);
  endtask

  task automatic do_reset();
    rst_n      = 1'b0;
    adc_valid  = 1'b0;
    apply      = 1'b0;
    cfg        = reset_cfg();
    apply_wait = -1;
    quiet      = 0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // PREFIX STIMULUS
  function automatic lanes_t random_lanes(int unsigned density);
    lanes_t bits;
    for (int lane = 0; lane < int'(Lanes); lane++) bits[lane] = ($urandom % 100) < density;
    return bits;
  endfunction

  int unsigned scan_checks = 0;

  task automatic check_scans();
    bit                     held;
    logic        [     1:0] held_short;
    logic        [PosW-1:0] held_pos;
    int unsigned            density;
    for (int unsigned n = 0; n < ScanChecks; n++) begin
      case ($urandom % 5)
        0: density = 0;
        1: density = 3;
        2: density = 25;
        3: density = 60;
        default: density = 100;
      endcase
      scan_decide  = random_lanes(density);
      scan_value   = lanes_t'($urandom);
      scan_carry   = 1'($urandom);
      short_decide = ShortLanes'($urandom);
      short_value  = (2 * ShortLanes)'($urandom);
      short_carry  = 2'($urandom);
      pos_decide   = random_lanes(density);
      @(negedge clk);

      held = scan_carry;
      for (int lane = 0; lane < int'(Lanes); lane++) begin
        if (scan_decide[lane]) held = scan_value[lane];
        if (scan_state[lane] !== held) begin
          fail($sformatf(
               "scan lane %0d is %b, loop %b (decide %h value %h carry %b)",
               lane,
               scan_state[lane],
               held,
               scan_decide,
               scan_value,
               scan_carry
               ));
        end
      end

      held_short = short_carry;
      for (int lane = 0; lane < int'(ShortLanes); lane++) begin
        if (short_decide[lane]) held_short = short_value[lane];
        if (short_state[lane] !== held_short) begin
          fail($sformatf(
               "%0d-lane scan lane %0d is %0d, loop %0d",
               ShortLanes,
               lane,
               short_state[lane],
               held_short
               ));
        end
      end

      held_pos = '0;
      for (int lane = 0; lane < int'(Lanes); lane++) begin
        if (pos_decide[lane]) held_pos = {1'b1, lane_t'(lane)};
        if (pos_state[lane] !== held_pos) begin
          fail($sformatf("position scan lane %0d is %h, loop %h", lane, pos_state[lane], held_pos));
        end
      end
      scan_checks++;
    end
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    spread   = 10;
    toggle   = 10;
    calm     = 0;
    gap_rate = 5;
    staged   = reset_cfg();

    do_reset();
    for (int unsigned w = 0; w < Words; w++) begin
      if (w == ResetAt) do_reset();
      drive_cycle(w);
      @(negedge clk);
    end
    saturate();
    adc_valid = 1'b0;
    apply     = 1'b0;
    repeat (StQual + 1) begin
      check_outputs();
      @(negedge clk);
    end

    check_scans();

    $display("front: %0d words checked, %0d rises, %0d falls, %0d lane-0 crossings with a carry",
             words_checked, rises_seen, falls_seen, lane0_carry_crossings);
    $display("front: %0d restarts by gap, %0d by APPLY, %0d gaps, %0d words with 16 rises of A",
             gap_restarts, apply_restarts, gaps_seen, full_words);
    $display("front: %0d samples exactly at a threshold", at_threshold);
    $display("width: %0d words checked, %0d flags, %0d of runts, %0d negative, %0d over 64 samples",
             width_checks, flags_seen, runt_flags, negative_flags, long_widths);
    $display("width: %0d flags at LO, %0d at HI, %0d saturated", at_lo_flags, at_hi_flags,
             saturated_flags);
    $display("scan: %0d checks", scan_checks);

    if (words_checked < MinWords) fail($sformatf("only %0d words checked", words_checked));
    if (rises_seen == 0 || falls_seen == 0) fail("no crossings in the stimulus");
    if (lane0_carry_crossings == 0) fail("no crossing on lane 0 with a carry");
    if (gap_restarts == 0 || apply_restarts == 0) fail("a restart kind was never seen");
    if (full_words == 0) fail("no word with 16 rises");
    if (at_threshold == 0) fail("no sample exactly at a threshold");
    if (width_checks < MinWords) fail($sformatf("only %0d width words checked", width_checks));
    if (flags_seen == 0 || runt_flags == 0 || negative_flags == 0 || long_widths == 0) begin
      fail("a kind of width flag was never expected");
    end
    if (at_lo_flags == 0 || at_hi_flags == 0) fail("no flag with a width at LO or HI");
    if (saturated_flags != 1) fail($sformatf("%0d saturated pulses, one sent", saturated_flags));
    if (scan_checks != ScanChecks) fail("scan checks cut short");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d", errors);
    $finish;
  end

endmodule
