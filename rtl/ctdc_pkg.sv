// Shared widths, stage counts, constants and types of Crescent-TDC.
package ctdc_pkg;

  // BUILD LIMITS
  localparam int unsigned MaxCh = 8;
  localparam int unsigned MaxEng = 2;
  localparam int unsigned ChW = 3;  // channel index, wide enough for MaxCh
  localparam int unsigned EngW = 1;

  // TIME BASE
  localparam int unsigned CycW = 48;  // core-cycle count
  localparam int unsigned FracW = 24;  // fraction of T_ref
  localparam int unsigned TsW = CycW + FracW;
  localparam int unsigned TagW = 7;
  localparam int unsigned AgeW = TagW;

  // MACRO
  localparam int unsigned CodeW = 11;
  localparam int unsigned NumBins = 1 << CodeW;
  localparam int unsigned MonW = 20;  // ring periods per window
  localparam int unsigned WindowLen = 4096;
  localparam int unsigned WindowW = 12;

  // LUT AND CALIBRATION
  localparam int unsigned LutW = 24;  // L[k], fraction of T_ref
  localparam int unsigned HistW = 23;
  localparam int unsigned HitCntW = 23;  // up to 2^22 hits
  localparam int unsigned StepW = 16;  // mean step w, fraction of T_ref
  localparam int unsigned SpanW = 12;
  localparam int unsigned SpanFloor = 257;  // keeps w below 2^16
  localparam int unsigned VerW = 8;
  localparam int unsigned MW = 5;
  localparam int unsigned MMin = 16;
  localparam int unsigned MMax = 22;
  localparam int unsigned BinShiftW = 4;

  // DRIFT
  localparam int unsigned GainW = 24;  // unsigned 2.22
  localparam int unsigned GainFracW = 22;
  localparam logic [GainW-1:0] GainOne = GainW'(1) << GainFracW;
  localparam logic [GainW-1:0] GainMax = '1;  // g >= 4 is a fault, so this is never loaded
  localparam int unsigned XW = 26;  // interval in T_ref, unsigned 2.24
  localparam int unsigned DriftK = 44;  // r = 2^K / n
  localparam int unsigned RecipW = 28;  // 2^44 / n for n >= 2^16
  localparam int unsigned VrefW = 24;  // V = r_start - r_stop

  // ARMING AND SEQUENCING
  localparam int unsigned HoldoffW = 16;
  localparam int unsigned HoldoffMin = 64;
  localparam int unsigned ArmGap = 64;  // other arm low before one rises
  localparam int unsigned DrainLen = 64;
  localparam int unsigned CalMargin = 64;  // holdoff left when cal_arm must be low
  localparam int unsigned TimeoutW = 16;  // CAL_TIMEOUT, in monitor windows
  localparam int unsigned ErrCntW = 16;
  localparam int unsigned DropCntW = 32;

  // LATENCY BUDGET
  localparam int unsigned Latency = 72;  // capture cycle S to output cycle
  localparam int unsigned MaxAge = 56;  // latest result, cycles after S
  localparam int unsigned ReleaseAge = MaxAge + 1;  // address issue cycle
  localparam int unsigned PathStages = Latency - MaxAge;
  localparam int unsigned IngressStages = 1;
  localparam int unsigned LutStages = 3;
  localparam int unsigned GainStages = 4;
  localparam int unsigned OutStages = 1;

  // Batcher odd-even merge sort on 2^p lanes has p(p+1)/2 comparator levels.
  function automatic int unsigned sort_stages(int unsigned num_lanes);
    int unsigned levels;
    levels = $clog2(num_lanes);
    return (levels * (levels + 1)) / 2;
  endfunction

  function automatic int unsigned pad_stages(int unsigned num_lanes);
    return PathStages - IngressStages - LutStages - GainStages - OutStages
        - sort_stages(num_lanes);
  endfunction

  // Stage 1 holds the event in cycle S + 57, so the last stage is presented in S + 56 + stages.
  function automatic int unsigned path_latency(int unsigned num_lanes);
    return MaxAge + IngressStages + LutStages + GainStages + sort_stages(num_lanes)
        + pad_stages(num_lanes) + OutStages;
  endfunction

  // NOMINAL TABLE
  // Linear table for the macro's nominal 4 ps bins, with bin k centred at (k + 1/2) x 4 ps:
  // L[k] = clamp(k x NomStep + NomBias, 0, 2^24 - 1), span NomKLo to NomKHi.
  localparam int unsigned NomStep = 30199;  // 4 ps / 2,222,222 fs x 2^24
  localparam int signed NomBias = 15099 - (1 << LutW);
  localparam int unsigned NomKLo = 556;
  localparam int unsigned NomKHi = 1110;

  // STREAM
  localparam int unsigned StreamW = 128;
  localparam int unsigned FifoBankDepth = 64;  // records per stream bank

  // Stream FIFO depth in records, one bank per lane plus one for a marker.
  function automatic int unsigned fifo_depth(int unsigned num_ch);
    return (num_ch + 1) * FifoBankDepth;
  endfunction

  // REGISTER FILE
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  // ID: [31:16] block code "CT", [15:8] major and [7:0] minor version of the release.
  localparam logic [15:0] BlockCode = 16'h4354;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;
  localparam logic [31:0] BlockId = {BlockCode, VersionMajor, VersionMinor};

  // TYPES
  typedef logic [ChW-1:0] ch_t;
  typedef logic [CodeW-1:0] code_t;
  typedef logic [CycW-1:0] cyc_t;
  typedef logic [FracW-1:0] frac_t;
  typedef logic [TsW-1:0] ts_t;
  typedef logic [VerW-1:0] ver_t;
  typedef logic [GainW-1:0] gain_t;
  typedef logic [XW-1:0] interval_t;
  typedef logic [LutW-1:0] lut_word_t;
  typedef logic [StepW-1:0] step_t;
  typedef logic [VrefW-1:0] vref_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [MonW-1:0] mon_t;

  // One macro result, as it arrives on a channel's pins.
  typedef struct packed {
    logic  valid;
    logic  cal;  // calibration hit, else trigger
    logic  ovf;
    code_t code;
    tag_t  tag;  // value of tag_o in the stop cycle
  } macro_res_t;

  // Ring-period monitor counts of one channel.
  typedef struct packed {
    mon_t start;
    mon_t stop;
  } mon_count_t;

  // Trigger released into the lookup, in cycle S + 57.
  typedef struct packed {
    logic  valid;
    logic  ovf;
    code_t code;
  } lookup_req_t;

  // LUT output lane into the gain multiply.
  typedef struct packed {
    logic      valid;
    logic      ovf;
    ch_t       ch;
    ver_t      ver;
    gain_t     gain;
    interval_t x;
  } interval_lane_t;

  // Gain output lane into the sort.
  typedef struct packed {
    logic  valid;
    logic  ovf;
    ch_t   ch;
    ver_t  ver;
    frac_t frac;
  } frac_lane_t;

  // Trigger-position bus lane.
  typedef struct packed {
    logic valid;
    logic ovf;
    ch_t  ch;
    ver_t ver;
    ts_t  ts;
  } tp_lane_t;

  // Calibration hit routed to an engine.
  typedef struct packed {
    logic  valid;
    code_t code;
  } cal_hit_t;

  // Histogram scan readout, one bin per two cycles.
  typedef struct packed {
    logic               valid;
    logic               last;
    code_t              bin;
    logic [HistW-1:0]   count;
  } hist_bin_t;

  // Engine write into a channel's shadow bank.
  typedef struct packed {
    logic      valid;
    ch_t       ch;
    code_t     addr;
    lut_word_t data;
  } lut_write_t;

  // Edge registers of one bank.
  typedef struct packed {
    code_t     k_lo;
    code_t     k_hi;
    lut_word_t l_lo;
    lut_word_t l_hi;
    step_t     step;
  } lut_edge_t;

  // Result of a scan.
  typedef struct packed {
    logic      valid;
    logic      pass;
    logic      fail_sat;
    logic      fail_span;
    logic      fail_total;
    ch_t       ch;
    lut_edge_t bounds;
  } cal_result_t;

  // Edge register select in the LUT window.
  typedef enum logic [2:0] {
    EdgeKLo  = 3'd0,
    EdgeKHi  = 3'd1,
    EdgeLLo  = 3'd2,
    EdgeLHi  = 3'd3,
    EdgeStep = 3'd4
  } edge_sel_e;

  // LUT window request from the register file, held until ack.
  typedef struct packed {
    logic      valid;
    logic      write;
    logic      is_edge;  // edge register, else table word
    edge_sel_e edge_sel;
    ch_t       ch;
    logic      bank;
    code_t     index;
    lut_word_t wdata;
  } lut_window_req_t;

  // V_ref window request into the drift unit (single cycle).
  typedef struct packed {
    logic  valid;
    ch_t   ch;
    logic  bank;
    vref_t wdata;
  } vref_write_t;

  // Time-base change, held until the merge applies it.
  typedef struct packed {
    logic valid;
    logic load_cnt;
    logic set_offset;
    cyc_t cnt;
    ts_t  offset;
  } rebase_req_t;

  // Per-channel calibration state, as seen in CH_STATUS.
  typedef enum logic [2:0] {
    CalIdle    = 3'd0,
    CalDrain   = 3'd1,
    CalCollect = 3'd2,
    CalScan    = 3'd3,
    CalSettle  = 3'd4,
    CalReady   = 3'd5
  } cal_state_e;

  // Stream record kinds, TDATA[127:126].
  typedef enum logic [1:0] {
    RecEvent  = 2'd0,
    RecGap    = 2'd1,
    RecRebase = 2'd2
  } rec_kind_e;

  typedef struct packed {
    rec_kind_e          kind;  // 127:126
    logic               ovf;  // 125
    logic [1:0]         rsvd1;  // 124:123
    ch_t                ch;  // 122:120
    ver_t               ver;  // 119:112
    logic [39:0]        rsvd0;  // 111:72
    ts_t                ts;  // 71:0
  } rec_event_t;

  typedef struct packed {
    rec_kind_e          kind;  // 127:126
    logic [13:0]        rsvd1;  // 125:112
    logic [31:0]        lost;  // 111:80
    logic [7:0]         rsvd0;  // 79:72
    ts_t                ts;  // 71:0, last lost event
  } rec_gap_t;

  typedef struct packed {
    rec_kind_e          kind;  // 127:126
    logic               load_cnt;  // 125
    logic               set_offset;  // 124
    logic [3:0]         rsvd;  // 123:120
    cyc_t               cnt;  // 119:72, counter in the rebase cycle
    ts_t                offset;  // 71:0, offset from the rebase cycle on
  } rec_rebase_t;

  // Interrupt status bits.
  typedef enum int unsigned {
    IrqAgeErr    = 0,
    IrqPendErr   = 1,
    IrqCalPass   = 2,
    IrqCalFail   = 3,
    IrqStarved   = 4,
    IrqDrift     = 5,
    IrqDrop      = 6,
    IrqSwap      = 7,
    IrqRebase    = 8,
    IrqLoadFail  = 9
  } irq_bit_e;
  localparam int unsigned NumIrq = 10;

endpackage
