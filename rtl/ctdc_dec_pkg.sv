// Widths, latencies, settings, register map and records of the acquisition decimator.
package ctdc_dec_pkg;

  import ctdc_pkg::CycW;
  import ctdc_pkg::FracW;
  import ctdc_pkg::TsW;
  import ctdc_pkg::cyc_t;
  import ctdc_trig_pkg::Lanes;
  import ctdc_trig_pkg::LaneW;
  import ctdc_trig_pkg::SampleW;

  // BUILD LIMITS
  localparam int unsigned MaxCh = 4;  // ADC channels
  localparam int unsigned MaxTdc = 8;  // lanes of the trigger-position bus

  // DECIMATION
  // D = 2^k input samples per decimated sample. Peak detect needs k >= 1.
  localparam int unsigned KW = 5;
  localparam int unsigned KMax = 16;
  localparam int unsigned WordLog2 = LaneW;  // 32 lanes a word
  localparam int unsigned PhaseW = FracW - LaneW;  // 19 bits of phase below the sample index
  localparam int unsigned SumW = SampleW + LaneW;  // sum of up to 32 samples, 13 bits
  localparam int unsigned AccW = SampleW + KMax;  // sum of up to 2^16 samples, 24 bits

  // EXTENDED TIME
  // E = {wrap count, cycle of the newest valid word}.
  localparam int unsigned EpochW = 16;
  localparam int unsigned ExtW = EpochW + CycW;
  // In cycle t the extended time seen by the conversion holds the valid words presented up to
  // cycle t - ExtLag.
  localparam int unsigned ExtLag = 4;

  // LATENCIES
  // An interval whose last word is presented in cycle q leaves in cycle q + WordLatency. A
  // trigger presented in cycle p leaves in cycle p + TrigLatency. They are equal, so the
  // controller's DELAY rule does not change with the decimator in front of it.
  localparam int unsigned WordLatency = 8;  // L_DW
  localparam int unsigned TrigLatency = 8;  // L_DT

  // APB
  localparam int unsigned ApbAddrW = ctdc_pkg::ApbAddrW;
  localparam int unsigned ApbDataW = ctdc_pkg::ApbDataW;
  localparam int unsigned CountW = 32;

  // ID: block code "DC", version 1.0
  localparam logic [ApbDataW-1:0] DecId = 32'h4443_0100;

  // REGISTER MAP
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegConfig = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h018;
  localparam logic [ApbAddrW-1:0] RegMode = 12'h020;
  localparam logic [ApbAddrW-1:0] RegK = 12'h024;
  localparam logic [ApbAddrW-1:0] RegWordCount = 12'h040;
  localparam logic [ApbAddrW-1:0] RegDiscardCount = 12'h044;
  localparam logic [ApbAddrW-1:0] RegDropCount = 12'h048;
  localparam logic [ApbAddrW-1:0] RegTrigCount = 12'h04C;

  // Bits of CTRL
  localparam int unsigned CtrlEnable = 0;

  // Bits of STATUS
  localparam int unsigned StatEnabled = 0;
  localparam int unsigned StatBuilding = 1;
  localparam int unsigned StatCfgErr = 8;

  // Bits of IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IrqDiscard = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqW = 2;

  // Fields of MODE and K
  localparam int unsigned ModeW = 2;

  // TYPES
  typedef logic [KW-1:0] k_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [AccW-1:0] acc_t;
  typedef logic [SumW-1:0] sum_t;

  typedef enum logic [ModeW-1:0] {
    DecSample   = 2'd0,
    DecPeak     = 2'd1,
    DecBoxcar   = 2'd2,
    DecReserved = 2'd3
  } dec_mode_e;

  // Decimation setting: the decimator's MODE and K, and the controller's DEC
  typedef struct packed {
    dec_mode_e mode;
    k_t        k;
  } dec_t;

  // Extended time of the newest valid word
  typedef struct packed {
    logic   seen;  // a valid word has been presented since reset
    epoch_t epoch;  // wrap count
    cyc_t   cycle;  // cycle of the newest valid word
  } ext_t;

  // Events of one cycle for the counters and interrupts, aligned to the output cycle
  typedef struct packed {
    logic                  word;  // an output word left
    logic                  discard;  // an interval was broken by a gap or jump
    logic                  drop;  // a complete interval was dropped after an unsent one
    logic [$clog2(MaxTdc + 2)-1:0] trigs;  // valid lanes and records converted
  } dec_event_t;

  // A setting is consistent when its mode is defined, k is at most 16 and peak detect has k >= 1
  function automatic logic dec_valid(dec_t dec);
    return dec.mode != DecReserved && dec.k <= k_t'(KMax) && !(dec.mode == DecPeak && dec.k == '0);
  endfunction

endpackage
