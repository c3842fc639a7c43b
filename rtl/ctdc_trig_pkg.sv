// Widths, stage numbers, register map and records of the digital trigger engine.
package ctdc_trig_pkg;

  import ctdc_pkg::FracW;
  import ctdc_pkg::cyc_t;
  import ctdc_pkg::ts_t;

  // BUILD LIMITS
  localparam int unsigned MaxCh = 4;
  localparam int unsigned SrcW = 8;  // source field in SOURCE, wider than MaxCh to be checked

  // SAMPLES
  localparam int unsigned Lanes = 32;
  localparam int unsigned LaneW = 5;
  localparam int unsigned SampleW = 8;
  localparam int unsigned MaxBits = Lanes / 2;  // clock crossings of one slope in a word
  localparam int unsigned SlotW = 5;  // 0 to MaxBits

  // QUALIFIERS
  localparam int unsigned WidthW = 24;
  localparam logic [WidthW-1:0] WidthMax = '1;
  localparam int unsigned PatW = 64;
  localparam int unsigned BitCntW = 7;  // bits since restart, saturating at PatW

  // ACCEPTANCE
  localparam int unsigned HoldoffW = 32;
  localparam int unsigned HoldoffMin = 2 * Lanes;
  localparam int unsigned AutoW = 32;
  localparam int unsigned SeqW = 16;
  localparam int unsigned CountW = 32;

  // INTERPOLATION
  // R[d] = ceil(2^RecipK / d) and phase = floor(n * R[d] / 2^RecipShift), so n = d gives 2^19.
  localparam int unsigned RecipK = 27;
  localparam int unsigned RecipShift = 8;
  localparam int unsigned RecipW = RecipK + 1;
  localparam int unsigned PhaseFracW = FracW - LaneW;  // 19 bits below the sample index
  localparam int unsigned PhaseW = PhaseFracW + 1;  // 0 to 2^19 inclusive

  // STAGES
  // Cycle in which a word sits in each unit's output register, counted from its input register.
  localparam int unsigned StInput = 0;
  localparam int unsigned StFront = 2;  // states and crossings
  localparam int unsigned StQual = 5;  // width and serial flags, judged by accept in this cycle
  localparam int unsigned StAccept = 6;  // winner
  localparam int unsigned LTrig = 14;  // trigger record
  localparam int unsigned InterpStages = LTrig - StAccept;

  // APPLY is answered once the marked word has been judged by the accept unit: the mark enters
  // the input register in cycle n + 3 of a transfer whose setup phase is in cycle n.
  localparam int unsigned ApplyMarkCycle = 3;
  localparam int unsigned ApplyReadyCycle = ApplyMarkCycle + StQual + 1;

  // APB
  localparam int unsigned ApbAddrW = ctdc_pkg::ApbAddrW;
  localparam int unsigned ApbDataW = ctdc_pkg::ApbDataW;

  // ID: block code "TG", version 1.0
  localparam logic [ApbDataW-1:0] TrigId = 32'h5447_0100;

  // REGISTER MAP
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegConfig = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] RegCmd = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegApply = 12'h010;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h018;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegMode = 12'h020;
  localparam logic [ApbAddrW-1:0] RegSource = 12'h024;
  localparam logic [ApbAddrW-1:0] RegLevelA = 12'h028;
  localparam logic [ApbAddrW-1:0] RegLevelB = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegLevelC = 12'h030;
  localparam logic [ApbAddrW-1:0] RegWidthLo = 12'h034;
  localparam logic [ApbAddrW-1:0] RegWidthHi = 12'h038;
  localparam logic [ApbAddrW-1:0] RegHoldoff = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegAutoTimeout = 12'h040;
  localparam logic [ApbAddrW-1:0] RegPatternLo = 12'h044;
  localparam logic [ApbAddrW-1:0] RegPatternHi = 12'h048;
  localparam logic [ApbAddrW-1:0] RegMaskLo = 12'h04C;
  localparam logic [ApbAddrW-1:0] RegMaskHi = 12'h050;
  localparam logic [ApbAddrW-1:0] RegTrigCount = 12'h060;
  localparam logic [ApbAddrW-1:0] RegForcedCount = 12'h064;
  localparam logic [ApbAddrW-1:0] RegGapCount = 12'h068;
  localparam logic [ApbAddrW-1:0] RegLastTs0 = 12'h070;
  localparam logic [ApbAddrW-1:0] RegLastTs1 = 12'h074;
  localparam logic [ApbAddrW-1:0] RegLastTs2 = 12'h078;
  localparam logic [ApbAddrW-1:0] RegLastInfo = 12'h07C;
  localparam logic [ApbAddrW-1:0] RegLastWidth = 12'h080;

  // Bits of STATUS
  localparam int unsigned StatEnabled = 0;
  localparam int unsigned StatArmed = 1;
  localparam int unsigned StatHoldoff = 2;
  localparam int unsigned StatSingleDone = 3;
  localparam int unsigned StatForcePending = 4;
  localparam int unsigned StatCfgErr = 8;

  // Bits of IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IrqTrig = 0;
  localparam int unsigned IrqSingleDone = 1;
  localparam int unsigned IrqGap = 2;
  localparam int unsigned IrqCfgErr = 3;
  localparam int unsigned IrqW = 4;

  // Bits of CMD
  localparam int unsigned CmdArm = 0;
  localparam int unsigned CmdForce = 1;

  // TYPES
  typedef logic [SampleW-1:0] sample_t;
  typedef sample_t [Lanes-1:0] word_t;  // lane 0 is the earliest sample
  typedef logic [Lanes-1:0] lanes_t;
  typedef logic [LaneW-1:0] lane_t;
  typedef logic [SrcW-1:0] src_t;
  typedef logic [WidthW-1:0] width_t;
  typedef logic [PatW-1:0] pattern_t;
  typedef logic [HoldoffW-1:0] holdoff_t;
  typedef logic [AutoW-1:0] auto_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [PhaseW-1:0] phase_t;
  typedef logic [RecipW-1:0] recip_t;

  typedef enum logic [1:0] {
    ModeEdge    = 2'd0,
    ModeWidth   = 2'd1,
    ModeRunt    = 2'd2,
    ModePattern = 2'd3
  } mode_e;

  // Edge slope, and polarity of pulses and runts (rise = positive)
  typedef enum logic [1:0] {
    SlopeRise   = 2'd0,
    SlopeFall   = 2'd1,
    SlopeEither = 2'd2
  } slope_e;

  typedef enum logic [1:0] {
    CondBelow   = 2'd0,  // width < LO
    CondAbove   = 2'd1,  // width > HI
    CondInside  = 2'd2,  // LO <= width <= HI
    CondOutside = 2'd3   // width < LO or width > HI
  } cond_e;

  typedef enum logic [1:0] {
    ArmNormal = 2'd0,
    ArmSingle = 2'd1,
    ArmAuto   = 2'd2
  } arm_e;

  typedef struct packed {
    sample_t hyst;  // H, state clears below thresh - hyst
    sample_t thresh;  // T, state sets at or above
  } level_t;

  // Qualification settings: one staged set in the registers, one active set behind APPLY
  typedef struct packed {
    mode_e    mode;
    slope_e   edge_slope;
    slope_e   polarity;
    cond_e    cond;
    logic     runt_width;  // runts also meet the width condition
    arm_e     arming;
    logic     clock_fall;  // serial clock on falling crossings of level C
    src_t     primary;
    src_t     clock_src;
    level_t   level_a;
    level_t   level_b;
    level_t   level_c;
    width_t   width_lo;
    width_t   width_hi;
    holdoff_t holdoff;  // samples, at least HoldoffMin in the active set
    auto_t    auto_timeout;  // words
    pattern_t pattern;
    pattern_t mask;
  } cfg_t;

  // Reset values of the register map, which are also the active set until the first APPLY
  localparam cfg_t CfgReset = '{
      mode: ModeEdge,
      edge_slope: SlopeRise,
      polarity: SlopeRise,
      cond: CondBelow,
      runt_width: 1'b0,
      arming: ArmNormal,
      clock_fall: 1'b0,
      primary: '0,
      clock_src: '0,
      level_a: '{hyst: '0, thresh: sample_t'(8'h80)},
      level_b: '{hyst: '0, thresh: sample_t'(8'h40)},
      level_c: '{hyst: '0, thresh: sample_t'(8'h80)},
      width_lo: '0,
      width_hi: WidthMax,
      holdoff: holdoff_t'(HoldoffMin),
      auto_timeout: auto_t'(32'h0001_0000),
      pattern: '0,
      mask: '0
  };

  // Field positions of MODE
  localparam int unsigned ModeLsb = 0;
  localparam int unsigned EdgeSlopeLsb = 4;
  localparam int unsigned PolarityLsb = 6;
  localparam int unsigned CondLsb = 8;
  localparam int unsigned RuntWidthBit = 10;
  localparam int unsigned ArmingLsb = 12;
  localparam int unsigned ClockFallBit = 14;

  // One level's view of a word
  typedef struct packed {
    lanes_t state;  // after each sample
    lanes_t rise;
    lanes_t fall;
  } level_cross_t;

  // Front output, in its register in cycle StFront
  typedef struct packed {
    logic         valid;
    logic         restart;  // first word after reset, a gap or APPLY: histories start here
    logic         mark;  // APPLY mark, always with restart
    cyc_t         cycle;  // adc_cycle of lane 0
    level_cross_t a;
    level_cross_t b;
    level_cross_t c;
    word_t        source;  // interpolation source: primary, or clock source in pattern mode
    sample_t      source_prev;  // lane 31 of the source's previous word
  } front_t;

  // Width unit output, in its register in cycle StQual
  typedef struct packed {
    lanes_t                  flag;  // ending crossing of a qualifying pulse or runt
    lanes_t                  negative;  // its polarity
    width_t [Lanes-1:0]      width;  // its width in samples, saturated
  } width_out_t;

  // Accepted trigger, in the accept unit's register in cycle StAccept
  typedef struct packed {
    logic    valid;
    logic    forced;
    mode_e   mode;
    logic    negative;  // falling slope, or negative polarity
    width_t  width;
    seq_t    seq;
    lane_t   lane;  // reference sample i
    logic    fall;  // crossing direction used by the interpolation
    sample_t level;  // T for a rising crossing, T - H for a falling one
    cyc_t    cycle;
    word_t   source;
    sample_t source_prev;
  } winner_t;

  // Trigger record on trig_o, LTrig cycles after the input register of its word
  typedef struct packed {
    logic   valid;
    ts_t    ts;
    mode_e  mode;
    logic   negative;
    logic   forced;
    width_t width;
    seq_t   seq;
  } trig_rec_t;

  // Accept unit status
  typedef struct packed {
    logic armed;
    logic holdoff;
    logic single_done;
    logic force_pending;
    logic single_taken;  // a single trigger was taken in the last judged word
  } accept_status_t;

  // Index of the highest set bit of a mask plus one, 0 for an empty mask
  function automatic logic [BitCntW-1:0] bits_needed(pattern_t mask);
    logic [BitCntW-1:0] need;
    need = '0;
    for (int unsigned bit_index = 0; bit_index < PatW; bit_index++) begin
      if (mask[bit_index]) need = BitCntW'(bit_index + 1);
    end
    return need;
  endfunction

endpackage
