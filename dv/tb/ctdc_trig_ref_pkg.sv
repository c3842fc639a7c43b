// Reference model of the digital trigger engine, applied one sample at a time.
package ctdc_trig_ref_pkg;

  // SPECIFICATION FIGURES
  localparam int unsigned Lanes = 32;
  localparam int unsigned MaxCh = 4;
  localparam int unsigned LTrig = 14;
  localparam int unsigned JudgeStage = 5;  // input cycle to the accept unit
  localparam int unsigned ReadyCycles = 2;
  localparam int unsigned ApplyReadyCycles = 9;
  localparam int unsigned MarkCycles = 2;  // setup phase to the presented word APPLY marks
  localparam longint unsigned WidthMax = 64'h00FF_FFFF;
  localparam longint unsigned CountMax = 64'hFFFF_FFFF;
  localparam longint unsigned HoldoffFloor = 64;
  localparam longint TRefFs = 2_222_222;
  localparam logic [31:0] SpecId = 32'h5447_0100;
  localparam int unsigned SpecSampleBits = 8;
  localparam int unsigned PhaseOne = 1 << 19;
  localparam longint NoHoldoff = -(64'sd1 << 50);  // holdoff end before every sample

  // REGISTER MAP
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrConfig = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrCmd = 12'h00C;
  localparam logic [11:0] AddrApply = 12'h010;
  localparam logic [11:0] AddrStatus = 12'h014;
  localparam logic [11:0] AddrIrqStatus = 12'h018;
  localparam logic [11:0] AddrIrqEnable = 12'h01C;
  localparam logic [11:0] AddrMode = 12'h020;
  localparam logic [11:0] AddrSource = 12'h024;
  localparam logic [11:0] AddrLevelA = 12'h028;
  localparam logic [11:0] AddrLevelB = 12'h02C;
  localparam logic [11:0] AddrLevelC = 12'h030;
  localparam logic [11:0] AddrWidthLo = 12'h034;
  localparam logic [11:0] AddrWidthHi = 12'h038;
  localparam logic [11:0] AddrHoldoff = 12'h03C;
  localparam logic [11:0] AddrAutoTimeout = 12'h040;
  localparam logic [11:0] AddrPatternLo = 12'h044;
  localparam logic [11:0] AddrPatternHi = 12'h048;
  localparam logic [11:0] AddrMaskLo = 12'h04C;
  localparam logic [11:0] AddrMaskHi = 12'h050;
  localparam logic [11:0] AddrTrigCount = 12'h060;
  localparam logic [11:0] AddrForcedCount = 12'h064;
  localparam logic [11:0] AddrGapCount = 12'h068;
  localparam logic [11:0] AddrLastTs0 = 12'h070;
  localparam logic [11:0] AddrLastTs1 = 12'h074;
  localparam logic [11:0] AddrLastTs2 = 12'h078;
  localparam logic [11:0] AddrLastInfo = 12'h07C;
  localparam logic [11:0] AddrLastWidth = 12'h080;

  // FIELDS
  localparam int unsigned BitEnabled = 0;
  localparam int unsigned BitArmed = 1;
  localparam int unsigned BitHoldoff = 2;
  localparam int unsigned BitSingleDone = 3;
  localparam int unsigned BitForcePending = 4;
  localparam int unsigned BitCfgErr = 8;
  localparam int unsigned IrqBitTrig = 0;
  localparam int unsigned IrqBitSingleDone = 1;
  localparam int unsigned IrqBitGap = 2;
  localparam int unsigned IrqBitCfgErr = 3;
  localparam logic [31:0] ModeFields = 32'h0000_77F3;
  localparam logic [31:0] SourceFields = 32'h0000_FFFF;
  localparam logic [31:0] LevelFields = 32'h0000_FFFF;
  localparam logic [31:0] WidthFields = 32'h00FF_FFFF;

  // CODES
  localparam int unsigned ModeEdge = 0;
  localparam int unsigned ModeWidth = 1;
  localparam int unsigned ModeRunt = 2;
  localparam int unsigned ModePattern = 3;
  localparam int unsigned SlopeRise = 0;
  localparam int unsigned SlopeFall = 1;
  localparam int unsigned SlopeEither = 2;
  localparam int unsigned CondBelow = 0;
  localparam int unsigned CondAbove = 1;
  localparam int unsigned CondInside = 2;
  localparam int unsigned CondOutside = 3;
  localparam int unsigned ArmNormal = 0;
  localparam int unsigned ArmSingle = 1;
  localparam int unsigned ArmAuto = 2;

  // TYPES
  typedef logic [7:0] code_t;
  typedef logic [Lanes-1:0][7:0] codes_t;  // lane 0 in the low byte
  typedef codes_t chan_words_t[MaxCh];

  typedef struct packed {
    logic        valid;
    logic [71:0] ts;
    logic [1:0]  mode;
    logic        negative;
    logic        forced;
    logic [23:0] width;
    logic [15:0] seq;
  } rec_t;

  typedef struct {
    longint cycle;
    rec_t   rec;
  } timed_rec_t;

  // Decoded qualification set
  typedef struct {
    int unsigned     mode;
    int unsigned     edge_slope;
    int unsigned     polarity;
    int unsigned     cond;
    bit              runt_width;
    int unsigned     arming;
    bit              clock_fall;
    int unsigned     primary;
    int unsigned     clock;
    int              ta;
    int              ha;
    int              tb;
    int              hb;
    int              tc;
    int              hc;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned holdoff;
    longint unsigned auto_timeout;
    logic [63:0]     pattern;
    logic [63:0]     mask;
  } set_t;

  // A word on its way to the accept unit, with the events of its own set
  typedef struct {
    bit              valid;
    bit              restart;
    bit              mark;
    longint          input_cycle;
    logic [47:0]     adc_cycle;
    set_t            cfg;
    logic [31:0]     flag;
    logic [31:0]     negative;
    logic [31:0]     fall;  // interpolation direction
    longint unsigned width[Lanes];
    int              level[Lanes];  // T for a rising crossing, T - H for a falling one
    codes_t          source;
    code_t           source_prev;
  } word_t;

  typedef enum int {
    CmdEnable,
    CmdArm,
    CmdForce
  } cmd_e;

  typedef struct {
    longint cycle;  // judging cycle of the word the command meets
    cmd_e   kind;
    bit     value;
  } cmd_t;

  typedef struct {
    longint cycle;  // input cycle of the marked word
    set_t   cfg;
  } apply_log_t;

  typedef struct {
    bit          active;
    bit          decoded;
    longint      setup;
    longint      ready;
    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
    logic [31:0] rdata;
    bit          err;
    bit          apply_ok;  // an accepted APPLY
  } xfer_t;

  // ARITHMETIC
  function automatic longint unsigned recip(int unsigned d);
    longint unsigned num;
    num = 64'd1 << 27;
    return (num + longint'(d) - 1) / longint'(d);
  endfunction

  function automatic bit cond_met(int unsigned cond, longint unsigned width, longint unsigned lo,
                                  longint unsigned hi);
    case (cond)
      CondBelow: return width < lo;
      CondAbove: return width > hi;
      CondInside: return width >= lo && width <= hi;
      default: return width < lo || width > hi;
    endcase
  endfunction

  function automatic bit polarity_met(int unsigned polarity, bit negative);
    if (polarity == SlopeEither) return 1'b1;
    return (polarity == SlopeFall) == negative;
  endfunction

  function automatic int unsigned bits_need(logic [63:0] mask);
    int unsigned need;
    need = 0;
    for (int i = 0; i < 64; i++) if (mask[i]) need = i + 1;
    return need;
  endfunction

  function automatic longint unsigned sat_count(longint unsigned value);
    return (value >= CountMax) ? CountMax : value + 1;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb,
                                        logic [31:0] fields);
    logic [31:0] result;
    result = old;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = data[8*b+:8];
    return result & fields;
  endfunction

  function automatic string set_text(set_t s);
    return $sformatf(
        "mode=%0d edge_slope=%0d polarity=%0d cond=%0d runt_width=%0d arming=%0d clock_fall=%0d primary=%0d clock=%0d ta=%0d ha=%0d tb=%0d hb=%0d tc=%0d hc=%0d lo=%0d hi=%0d holdoff=%0d auto=%0d pattern=%016h mask=%016h",
        s.mode, s.edge_slope, s.polarity, s.cond, s.runt_width, s.arming, s.clock_fall,
        s.primary, s.clock, s.ta, s.ha, s.tb, s.hb, s.tc, s.hc, s.lo, s.hi, s.holdoff,
        s.auto_timeout, s.pattern, s.mask);
  endfunction

  function automatic string rec_text(rec_t r);
    return $sformatf("seq %0d ts %018h mode %0d neg %0d forced %0d width %0d", r.seq, r.ts,
                     r.mode, r.negative, r.forced, r.width);
  endfunction

  // MODEL
  class trig_model;
    int unsigned     num_ch;
    int unsigned     errors;
    string           last_error;

    // Registers
    logic [31:0]     reg_ctrl;
    logic [31:0]     reg_mode;
    logic [31:0]     reg_source;
    logic [31:0]     reg_level_a;
    logic [31:0]     reg_level_b;
    logic [31:0]     reg_level_c;
    logic [31:0]     reg_width_lo;
    logic [31:0]     reg_width_hi;
    logic [31:0]     reg_holdoff;
    logic [31:0]     reg_auto;
    logic [31:0]     reg_pattern_lo;
    logic [31:0]     reg_pattern_hi;
    logic [31:0]     reg_mask_lo;
    logic [31:0]     reg_mask_hi;
    bit              cfg_err;
    logic [3:0]      irq_status;
    logic [3:0]      irq_enable;
    longint unsigned trig_count;
    longint unsigned forced_count;
    longint unsigned gap_count;
    rec_t            last_rec;
    bit              last_any;
    rec_t            snap_rec;
    bit              snap_any;

    // Active set and APPLY mark
    set_t            active;
    bit              mark_pending;
    longint          mark_cycle;  // cycle in which the marked word is presented
    set_t            mark_set;

    // Front and qualifiers
    bit              prev_valid;
    bit              state_a;
    bit              state_b;
    bit              state_c;
    longint          next_index;  // samples since the last restart
    code_t           prev_primary;
    code_t           prev_clock;
    bit              pulse_started;
    longint          pulse_start;
    bit              runt_pos_open;
    longint          runt_pos_start;
    bit              runt_neg_open;
    longint          runt_neg_start;
    logic [63:0]     history;
    int unsigned     bits_taken;
    word_t           pipe[$];

    // Accept unit
    bit              enabled;
    bit              armed;
    bit              single_done;
    bit              force_pending;
    longint          holdoff_end;  // first unblocked sample position
    longint unsigned timer;
    logic [15:0]     seq;
    cmd_t            cmds[$];

    // Predictions
    timed_rec_t      expect_q[$];
    timed_rec_t      reg_q[$];
    longint          gap_edges[$];
    longint          single_edges[$];
    xfer_t           xfer;
    bit              irq_next;
    longint unsigned predicted;
    longint unsigned applies;
    longint          enable_log[$];  // first judging cycle of each ENABLE set
    apply_log_t      apply_log[$];

    function new(int unsigned num_ch);
      this.num_ch = num_ch;
      errors = 0;
      predicted = 0;
      applies = 0;
      reset();
    endfunction

    function void model_error(string msg);
      errors++;
      last_error = msg;
      $display("ERROR reference model: %s", msg);
    endfunction

    // RESET
    function void reset();
      reg_ctrl = '0;
      reg_mode = '0;
      reg_source = '0;
      reg_level_a = 32'h0000_0080;
      reg_level_b = 32'h0000_0040;
      reg_level_c = 32'h0000_0080;
      reg_width_lo = '0;
      reg_width_hi = 32'h00FF_FFFF;
      reg_holdoff = 32'd64;
      reg_auto = 32'h0001_0000;
      reg_pattern_lo = '0;
      reg_pattern_hi = '0;
      reg_mask_lo = '0;
      reg_mask_hi = '0;
      cfg_err = 1'b0;
      irq_status = '0;
      irq_enable = '0;
      trig_count = 0;
      forced_count = 0;
      gap_count = 0;
      last_rec = '0;
      last_any = 1'b0;
      snap_rec = '0;
      snap_any = 1'b0;
      active = staged();
      mark_pending = 1'b0;
      mark_cycle = -1;
      prev_valid = 1'b0;
      state_a = 1'b0;
      state_b = 1'b0;
      state_c = 1'b0;
      next_index = 0;
      prev_primary = '0;
      prev_clock = '0;
      clear_history();
      pipe.delete();
      enabled = 1'b0;
      armed = 1'b0;
      single_done = 1'b0;
      force_pending = 1'b0;
      holdoff_end = NoHoldoff;
      timer = 0;
      seq = '0;
      cmds.delete();
      expect_q.delete();
      reg_q.delete();
      gap_edges.delete();
      single_edges.delete();
      enable_log.delete();
      apply_log.delete();
      xfer = '{default: 0};
      irq_next = 1'b0;
    endfunction

    function void clear_history();
      pulse_started = 1'b0;
      pulse_start = 0;
      runt_pos_open = 1'b0;
      runt_pos_start = 0;
      runt_neg_open = 1'b0;
      runt_neg_start = 0;
      history = '0;
      bits_taken = 0;
    endfunction

    // SETTINGS
    function set_t staged();
      set_t s;
      s.mode = reg_mode[1:0];
      s.edge_slope = reg_mode[5:4];
      s.polarity = reg_mode[7:6];
      s.cond = reg_mode[9:8];
      s.runt_width = reg_mode[10];
      s.arming = reg_mode[13:12];
      s.clock_fall = reg_mode[14];
      s.primary = reg_source[7:0];
      s.clock = reg_source[15:8];
      s.ta = int'(reg_level_a[7:0]);
      s.ha = int'(reg_level_a[15:8]);
      s.tb = int'(reg_level_b[7:0]);
      s.hb = int'(reg_level_b[15:8]);
      s.tc = int'(reg_level_c[7:0]);
      s.hc = int'(reg_level_c[15:8]);
      s.lo = reg_width_lo[23:0];
      s.hi = reg_width_hi[23:0];
      s.holdoff = reg_holdoff;
      s.auto_timeout = reg_auto;
      s.pattern = {reg_pattern_hi, reg_pattern_lo};
      s.mask = {reg_mask_hi, reg_mask_lo};
      return s;
    endfunction

    function bit consistent(set_t s);
      if (s.ha > s.ta || s.hb > s.tb || s.hc > s.tc) return 1'b0;
      if (s.mode == ModeRunt && s.ta - s.ha <= s.tb) return 1'b0;
      if (s.lo > s.hi) return 1'b0;
      if (s.primary >= num_ch || s.clock >= num_ch) return 1'b0;
      if (s.edge_slope == 3 || s.polarity == 3 || s.arming == 3) return 1'b0;
      return 1'b1;
    endfunction

    // REGISTER READS
    // Value in cycle e, before the updates at the edge that ends it.
    function void read_value(longint e, logic [11:0] addr, output logic [31:0] data,
                             output bit err);
      longint judged_position;
      data = '0;
      err = 1'b0;
      judged_position = (e - JudgeStage) * Lanes;
      case ({addr[11:2], 2'b00})
        AddrId: data = SpecId;
        AddrConfig: data = {8'd0, 8'(LTrig), 8'(SpecSampleBits), 8'(num_ch)};
        AddrCtrl: data = reg_ctrl;
        AddrCmd, AddrApply: data = '0;
        AddrStatus: begin
          data[BitEnabled] = reg_ctrl[0];
          data[BitArmed] = armed;
          data[BitHoldoff] = holdoff_end > judged_position;
          data[BitSingleDone] = single_done;
          data[BitForcePending] = force_pending;
          data[BitCfgErr] = cfg_err;
        end
        AddrIrqStatus: data = 32'(irq_status);
        AddrIrqEnable: data = 32'(irq_enable);
        AddrMode: data = reg_mode;
        AddrSource: data = reg_source;
        AddrLevelA: data = reg_level_a;
        AddrLevelB: data = reg_level_b;
        AddrLevelC: data = reg_level_c;
        AddrWidthLo: data = reg_width_lo;
        AddrWidthHi: data = reg_width_hi;
        AddrHoldoff: data = reg_holdoff;
        AddrAutoTimeout: data = reg_auto;
        AddrPatternLo: data = reg_pattern_lo;
        AddrPatternHi: data = reg_pattern_hi;
        AddrMaskLo: data = reg_mask_lo;
        AddrMaskHi: data = reg_mask_hi;
        AddrTrigCount: data = 32'(trig_count);
        AddrForcedCount: data = 32'(forced_count);
        AddrGapCount: data = 32'(gap_count);
        AddrLastTs0: data = last_rec.ts[31:0];
        AddrLastTs1: data = snap_rec.ts[63:32];
        AddrLastTs2: data = 32'(snap_rec.ts[71:64]);
        AddrLastInfo: begin
          data[15:0] = snap_rec.seq;
          data[17:16] = snap_rec.mode;
          data[18] = snap_rec.negative;
          data[19] = snap_rec.forced;
          data[20] = snap_any;
        end
        AddrLastWidth: data = 32'(snap_rec.width);
        default: err = 1'b1;
      endcase
      if (err) data = '0;
    endfunction

    // REGISTER WRITES
    // Effect at the edge that ends cycle setup + 1.
    function bit write_effect(longint e, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb);
      set_t candidate;
      case ({addr[11:2], 2'b00})
        AddrCtrl: begin
          if (strb[0]) begin
            if (wdata[0] && !reg_ctrl[0]) enable_log.push_back(e + 1);
            reg_ctrl = merge(reg_ctrl, wdata, strb, 32'h1);
            cmds.push_back('{cycle: e + 1, kind: CmdEnable, value: reg_ctrl[0]});
          end
        end
        AddrCmd: begin
          if (strb[0] && wdata[0]) cmds.push_back('{cycle: e + 1, kind: CmdArm, value: 1'b1});
          if (strb[0] && wdata[1]) cmds.push_back('{cycle: e + 1, kind: CmdForce, value: 1'b1});
        end
        AddrApply: begin
          if (strb[0] && wdata[0]) begin
            candidate = staged();
            if (!consistent(candidate)) begin
              cfg_err = 1'b1;
              irq_status[IrqBitCfgErr] = 1'b1;
              return 1'b1;
            end
            mark_pending = 1'b1;
            mark_cycle = e + 1;
            mark_set = candidate;
            applies++;
            apply_log.push_back('{cycle: e + 2, cfg: candidate});
            xfer.apply_ok = 1'b1;
            xfer.ready = xfer.setup + ApplyReadyCycles;
          end
        end
        AddrStatus: if (strb[1] && wdata[BitCfgErr]) cfg_err = 1'b0;
        AddrIrqStatus: if (strb[0]) irq_status = irq_status & ~wdata[3:0];
        AddrIrqEnable: irq_enable = 4'(merge(32'(irq_enable), wdata, strb, 32'hF));
        AddrMode: reg_mode = merge(reg_mode, wdata, strb, ModeFields);
        AddrSource: reg_source = merge(reg_source, wdata, strb, SourceFields);
        AddrLevelA: reg_level_a = merge(reg_level_a, wdata, strb, LevelFields);
        AddrLevelB: reg_level_b = merge(reg_level_b, wdata, strb, LevelFields);
        AddrLevelC: reg_level_c = merge(reg_level_c, wdata, strb, LevelFields);
        AddrWidthLo: reg_width_lo = merge(reg_width_lo, wdata, strb, WidthFields);
        AddrWidthHi: reg_width_hi = merge(reg_width_hi, wdata, strb, WidthFields);
        AddrHoldoff: reg_holdoff = merge(reg_holdoff, wdata, strb, '1);
        AddrAutoTimeout: reg_auto = merge(reg_auto, wdata, strb, '1);
        AddrPatternLo: reg_pattern_lo = merge(reg_pattern_lo, wdata, strb, '1);
        AddrPatternHi: reg_pattern_hi = merge(reg_pattern_hi, wdata, strb, '1);
        AddrMaskLo: reg_mask_lo = merge(reg_mask_lo, wdata, strb, '1);
        AddrMaskHi: reg_mask_hi = merge(reg_mask_hi, wdata, strb, '1);
        AddrTrigCount: trig_count = 0;
        AddrForcedCount: forced_count = 0;
        AddrGapCount: gap_count = 0;
        default: return 1'b1;  // read-only or unmapped
      endcase
      return 1'b0;
    endfunction

    // LEVELS
    // Updates a level's state with one sample and returns its crossing.
    function void level_step(int x, int thresh, int hyst, bit first, inout bit state,
                             output bit rise, output bit fall);
      bit next;
      if (first) begin
        next = x >= thresh;
        rise = 1'b0;
        fall = 1'b0;
      end else begin
        if (x >= thresh) next = 1'b1;
        else if (x < thresh - hyst) next = 1'b0;
        else next = state;
        rise = !state && next;
        fall = state && !next;
      end
      state = next;
    endfunction

    function void set_event(ref word_t w, input int lane, input bit negative,
                            input longint unsigned width, input int level, input bit fall);
      w.flag[lane] = 1'b1;
      w.negative[lane] = negative;
      w.width[lane] = width;
      w.level[lane] = level;
      w.fall[lane] = fall;
    endfunction

    // FRONT AND QUALIFIERS
    function void front(ref word_t w, input codes_t primary, input codes_t clock);
      set_t            s;
      bit              rise_a;
      bit              fall_a;
      bit              rise_b;
      bit              fall_b;
      bit              rise_c;
      bit              fall_c;
      bit              first;
      bit              clock_edge;
      longint          index;
      longint unsigned width;
      s = w.cfg;
      if (w.restart) begin
        clear_history();
        next_index = 0;
      end
      if (s.mode == ModePattern) begin
        w.source = clock;
        w.source_prev = prev_clock;
      end else begin
        w.source = primary;
        w.source_prev = prev_primary;
      end

      for (int lane = 0; lane < Lanes; lane++) begin
        index = next_index + lane;
        first = w.restart && lane == 0;
        level_step(int'(primary[lane]), s.ta, s.ha, first, state_a, rise_a, fall_a);
        level_step(int'(primary[lane]), s.tb, s.hb, first, state_b, rise_b, fall_b);
        level_step(int'(clock[lane]), s.tc, s.hc, first, state_c, rise_c, fall_c);

        // Edge
        if (s.mode == ModeEdge) begin
          if ((rise_a && s.edge_slope != SlopeFall) || (fall_a && s.edge_slope != SlopeRise)) begin
            set_event(w, lane, fall_a, 0, fall_a ? s.ta - s.ha : s.ta, fall_a);
          end
        end

        // Pulse width
        if (rise_a || fall_a) begin
          if (pulse_started) begin
            width = longint'(index - pulse_start);
            if (width > WidthMax) width = WidthMax;
            if (s.mode == ModeWidth && polarity_met(s.polarity, rise_a) &&
                cond_met(s.cond, width, s.lo, s.hi)) begin
              set_event(w, lane, rise_a, width, fall_a ? s.ta - s.ha : s.ta, fall_a);
            end
          end
          pulse_started = 1'b1;
          pulse_start = index;
        end

        // Positive runt: a rise of A on the sample of the rise of B counts after it
        if (rise_b) begin
          runt_pos_open = 1'b1;
          runt_pos_start = index;
        end
        if (rise_a) runt_pos_open = 1'b0;
        if (fall_b && runt_pos_open) begin
          width = longint'(index - runt_pos_start);
          if (width > WidthMax) width = WidthMax;
          if (s.mode == ModeRunt && polarity_met(s.polarity, 1'b0) &&
              (!s.runt_width || cond_met(s.cond, width, s.lo, s.hi))) begin
            set_event(w, lane, 1'b0, width, s.tb - s.hb, 1'b1);
          end
          runt_pos_open = 1'b0;
        end

        // Negative runt: a fall of B on the sample of the fall of A counts after it
        if (fall_a) begin
          runt_neg_open = 1'b1;
          runt_neg_start = index;
        end
        if (fall_b) runt_neg_open = 1'b0;
        if (rise_a && runt_neg_open) begin
          width = longint'(index - runt_neg_start);
          if (width > WidthMax) width = WidthMax;
          if (s.mode == ModeRunt && polarity_met(s.polarity, 1'b1) &&
              (!s.runt_width || cond_met(s.cond, width, s.lo, s.hi))) begin
            set_event(w, lane, 1'b1, width, s.ta, 1'b0);
          end
          runt_neg_open = 1'b0;
        end

        // Serial pattern
        clock_edge = s.clock_fall ? fall_c : rise_c;
        if (clock_edge) begin
          history = {history[62:0], state_a};
          if (bits_taken < 1000) bits_taken++;
          if (s.mode == ModePattern && ((history ^ s.pattern) & s.mask) == '0 &&
              bits_taken >= bits_need(s.mask)) begin
            set_event(w, lane, s.clock_fall, 0, s.clock_fall ? s.tc - s.hc : s.tc, s.clock_fall);
          end
        end
      end

      next_index += Lanes;
      prev_primary = primary[Lanes-1];
      prev_clock = clock[Lanes-1];
    endfunction

    // Word presented in cycle e, held in the input register in cycle e + 1.
    function void ingest(longint e, bit adc_valid, logic [47:0] adc_cycle, chan_words_t words);
      word_t w;
      w.valid = adc_valid;
      w.input_cycle = e + 1;
      w.adc_cycle = adc_cycle;
      w.mark = mark_pending && mark_cycle == e;
      if (w.mark) begin
        active = mark_set;
        mark_pending = 1'b0;
      end
      w.cfg = active;
      w.flag = '0;
      w.negative = '0;
      w.fall = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        w.width[lane] = 0;
        w.level[lane] = 0;
      end
      w.source = '0;
      w.source_prev = '0;
      if (!adc_valid && prev_valid) gap_edges.push_back(e + 1);
      w.restart = w.mark || (adc_valid && !prev_valid);
      if (adc_valid) front(w, words[active.primary], words[active.clock]);
      prev_valid = adc_valid;
      pipe.push_back(w);
    endfunction

    // TIMESTAMP
    function logic [71:0] timestamp(word_t w, int lane);
      int              x;
      int              x_prev;
      int              n;
      int              d;
      longint unsigned phase;
      logic [71:0]     ts;
      x = int'(w.source[lane]);
      x_prev = (lane == 0) ? int'(w.source_prev) : int'(w.source[lane-1]);
      if (!w.fall[lane]) begin
        n = w.level[lane] - x_prev;
        d = x - x_prev;
        if (n < 1 || n > d) model_error($sformatf("rising crossing with n %0d, d %0d", n, d));
      end else begin
        n = x_prev - w.level[lane];
        d = x_prev - x;
        if (n < 0 || n >= d) model_error($sformatf("falling crossing with n %0d, d %0d", n, d));
      end
      if (d < 1) d = 1;
      phase = (longint'(n) * recip(d)) >> 8;
      ts = {w.adc_cycle, 24'd0};
      ts = ts + (72'(lane) << 19);
      ts = ts - 72'(longint'(PhaseOne) - longint'(phase));
      return ts;
    endfunction

    // ACCEPT UNIT
    function void take(longint e, word_t w, int lane, bit forced);
      timed_rec_t entry;
      rec_t       r;
      r = '0;
      r.valid = 1'b1;
      r.mode = 2'(w.cfg.mode);
      r.forced = forced;
      r.seq = seq;
      if (forced) begin
        r.ts = {w.adc_cycle, 24'd0};
      end else begin
        r.ts = timestamp(w, lane);
        r.negative = w.negative[lane];
        if (w.cfg.mode == ModeWidth || w.cfg.mode == ModeRunt) r.width = 24'(w.width[lane]);
      end
      seq++;
      holdoff_end = w.input_cycle * Lanes + lane +
          longint'((w.cfg.holdoff > HoldoffFloor) ? w.cfg.holdoff : HoldoffFloor);
      force_pending = 1'b0;
      timer = 0;
      // IRQ_STATUS.SINGLE_DONE is set by the trigger, not by a rise of STATUS.SINGLE_DONE, so an
      // ARM that clears the status bit in the trigger's own word still sets it.
      if (w.cfg.arming == ArmSingle) begin
        armed = 1'b0;
        single_done = 1'b1;
        single_edges.push_back(e + 1);
      end
      entry.cycle = w.input_cycle + LTrig;
      entry.rec = r;
      expect_q.push_back(entry);
      reg_q.push_back(entry);
      predicted++;
    endfunction

    function void judge(longint e);
      word_t  w;
      longint base;
      int     real_lane;
      bit     word_open;
      bit     forced_request;
      if (pipe.size() != 0 && pipe[0].input_cycle + JudgeStage < e) begin
        model_error($sformatf("word of input cycle %0d skipped", pipe[0].input_cycle));
        void'(pipe.pop_front());
      end
      if (pipe.size() != 0 && pipe[0].input_cycle + JudgeStage == e) begin
        w = pipe.pop_front();
      end else begin
        w.valid = 1'b0;
        w.restart = 1'b0;
        w.mark = 1'b0;
        w.input_cycle = e - JudgeStage;
        w.cfg = active;
        w.flag = '0;
      end

      // APPLY ends the holdoff and restarts the timer at its marked word
      if (w.mark) begin
        holdoff_end = NoHoldoff;
        timer = 0;
        if (w.cfg.arming != ArmSingle) begin
          if (enabled) armed = 1'b1;
          single_done = 1'b0;
        end
      end

      // Commands act first
      while (cmds.size() != 0 && cmds[0].cycle <= e) begin
        cmd_t cmd;
        cmd = cmds.pop_front();
        if (cmd.cycle < e) model_error("command past its word");
        case (cmd.kind)
          CmdEnable: begin
            if (cmd.value && !enabled) begin
              enabled = 1'b1;
              armed = 1'b1;
              single_done = 1'b0;
            end else if (!cmd.value && enabled) begin
              enabled = 1'b0;
              armed = 1'b0;
              holdoff_end = NoHoldoff;
              single_done = 1'b0;
              force_pending = 1'b0;
              timer = 0;
            end
          end
          CmdArm: begin
            if (enabled && w.cfg.arming == ArmSingle && !armed) begin
              armed = 1'b1;
              single_done = 1'b0;
            end
          end
          default: if (enabled) force_pending = 1'b1;
        endcase
      end

      // FORCE is dropped while SINGLE_DONE is set, after an ARM of the same write
      if (single_done) force_pending = 1'b0;

      // Eligibility and the first eligible real reference sample
      base = w.input_cycle * Lanes;
      word_open = w.valid && enabled && armed;
      real_lane = -1;
      if (word_open) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          if (w.flag[lane] && base + lane >= holdoff_end) begin
            real_lane = lane;
            break;
          end
        end
      end
      forced_request = force_pending || (w.cfg.arming == ArmAuto && timer >= w.cfg.auto_timeout);
      if (real_lane >= 0) begin
        take(e, w, real_lane, 1'b0);
      end else if (forced_request && word_open && base >= holdoff_end) begin
        take(e, w, 0, 1'b1);
      end else if (w.cfg.arming == ArmAuto && enabled && armed && base >= holdoff_end) begin
        timer = sat_count(timer);
      end
    endfunction

    // ONE EDGE
    // Called at the rising edge that ends cycle e, with the inputs presented in cycle e.
    function void step(longint e, bit psel, bit penable, bit pwrite, logic [11:0] paddr,
                       logic [31:0] pwdata, logic [3:0] pstrb, bit adc_valid,
                       logic [47:0] adc_cycle, chan_words_t words);
      irq_next = |(irq_status & irq_enable);

      // Transfer decoded in cycle setup + 1
      if (xfer.active && !xfer.decoded && xfer.setup + 1 == e) begin
        xfer.decoded = 1'b1;
        if (xfer.write) begin
          xfer.rdata = '0;
          xfer.err = write_effect(e, xfer.addr, xfer.wdata, xfer.strb);
        end else begin
          read_value(e, xfer.addr, xfer.rdata, xfer.err);
          if ({xfer.addr[11:2], 2'b00} == AddrLastTs0) begin
            snap_rec = last_rec;
            snap_any = last_any;
          end
        end
      end
      if (!xfer.active && psel && (!penable || e == 0)) begin
        xfer = '{default: 0};
        xfer.active = 1'b1;
        xfer.setup = e;
        xfer.ready = e + ReadyCycles;
        xfer.write = pwrite;
        xfer.addr = paddr;
        xfer.wdata = pwdata;
        xfer.strb = pstrb;
      end

      ingest(e, adc_valid, adc_cycle, words);
      judge(e);

      // Hardware updates at this edge
      while (reg_q.size() != 0 && reg_q[0].cycle <= e) begin
        timed_rec_t entry;
        entry = reg_q.pop_front();
        trig_count = sat_count(trig_count);
        if (entry.rec.forced) forced_count = sat_count(forced_count);
        last_rec = entry.rec;
        last_any = 1'b1;
        irq_status[IrqBitTrig] = 1'b1;
      end
      while (gap_edges.size() != 0 && gap_edges[0] <= e) begin
        void'(gap_edges.pop_front());
        gap_count = sat_count(gap_count);
        irq_status[IrqBitGap] = 1'b1;
      end
      while (single_edges.size() != 0 && single_edges[0] <= e) begin
        void'(single_edges.pop_front());
        irq_status[IrqBitSingleDone] = 1'b1;
      end
    endfunction

    // Done once the scoreboard has compared the response
    function void xfer_done();
      xfer.active = 1'b0;
    endfunction

  endclass

endpackage
