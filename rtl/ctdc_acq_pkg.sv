// Widths, limits, stage numbers, register map and records of the acquisition-memory controller.
package ctdc_acq_pkg;

  import ctdc_pkg::CycW;
  import ctdc_pkg::FracW;
  import ctdc_pkg::ch_t;
  import ctdc_pkg::ver_t;
  import ctdc_pkg::cyc_t;
  import ctdc_pkg::ts_t;
  import ctdc_trig_pkg::Lanes;
  import ctdc_trig_pkg::LaneW;
  import ctdc_trig_pkg::word_t;
  import ctdc_trig_pkg::mode_e;
  import ctdc_dec_pkg::dec_t;

  // BUILD LIMITS
  localparam int unsigned MaxCh = 4;  // ADC channels
  localparam int unsigned MaxTdc = 8;  // lanes of the trigger-position bus
  localparam int unsigned ChIdxW = 2;  // ADC channel index

  // ACQUISITION MEMORY
  // Per channel two banks of 256 words; a word is one cycle's 32 samples of one channel.
  localparam int unsigned WordW = Lanes * 8;
  localparam int unsigned MemLog2 = 9;  // words per channel
  localparam int unsigned MemWords = 1 << MemLog2;
  localparam int unsigned AddrW = MemLog2;  // [0] is the bank, [8:1] the bank address
  localparam int unsigned BankWords = MemWords / 2;
  localparam int unsigned BankAddrW = AddrW - 1;

  // SEGMENTS
  localparam int unsigned SegLog2Min = 3;
  localparam int unsigned SegLog2Max = MemLog2;
  localparam int unsigned SegLog2W = 4;
  localparam int unsigned MaxSeg = MemWords >> SegLog2Min;  // 64
  localparam int unsigned SegIdxW = $clog2(MaxSeg);
  localparam int unsigned SegCntW = SegIdxW + 1;  // 0 to MaxSeg
  localparam int unsigned SlotW = MemLog2;  // word position inside a segment
  localparam int unsigned FillW = MemLog2 + 1;  // F, 0 to SEG_WORDS

  // RECORDS
  localparam int unsigned SampleW = CycW + LaneW;  // absolute sample index, 53 bits
  localparam int unsigned LenW = 14;  // PRE and REC in samples, up to 511 x 32
  localparam int unsigned RecWordsW = MemLog2 + 1;  // N and REC / 32, up to 512
  localparam int unsigned RecCountW = 32;
  localparam int unsigned SeqW = 16;
  localparam int unsigned RunW = 4;  // run number, must not wrap within the distance stages
  localparam int unsigned DistW = 12;  // signed d after saturation, beyond +-2 x MemWords

  // DELAY LINE
  localparam int unsigned DelayW = 7;
  localparam int unsigned DelayEntries = 1 << DelayW;  // 128
  localparam int unsigned DelayBankWords = DelayEntries / 2;
  localparam int unsigned DelayBankAddrW = DelayW - 1;
  localparam int unsigned DelaySideW = 1 + 1 + CycW;  // valid, contiguous, cycle

  // STAGES
  // Cycles after the presentation cycle p of a trigger: input register, source select, the two
  // window stages, the two distance stages and the adjusted distance. The trigger is judged in
  // cycle p + TrigJudge against the writer's state after that cycle's own write.
  localparam int unsigned TrigSelect = 2;
  localparam int unsigned TrigWindow = 4;  // R0, off and N in the window register
  localparam int unsigned TrigJudge = 7;
  // d is formed in cycle p + TrigWindow from the writer's W of the cycle before, so the run that
  // holds the judgement has advanced W by at most this many words by then, and by exactly this
  // many without pauses.
  localparam int unsigned DistAdvance = TrigJudge - TrigWindow + 1;
  // A word presented in cycle q is at the writer's input in cycle q + DelayBase + DELAY.
  localparam int unsigned DelayBase = 2;

  // OUTPUT STREAM
  localparam int unsigned TdataW = WordW;
  localparam int unsigned TuserW = 1 + ChIdxW;  // [0] header beat, [2:1] channel

  // APB
  localparam int unsigned ApbAddrW = ctdc_pkg::ApbAddrW;
  localparam int unsigned ApbDataW = ctdc_pkg::ApbDataW;
  localparam int unsigned CountW = 32;

  // ID: block code "AQ", version 1.1
  localparam logic [ApbDataW-1:0] AcqId = 32'h4151_0101;

  // REGISTER MAP
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegConfig = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] RegCmd = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h018;
  localparam logic [ApbAddrW-1:0] RegSegLog2 = 12'h020;
  localparam logic [ApbAddrW-1:0] RegPre = 12'h024;
  localparam logic [ApbAddrW-1:0] RegRec = 12'h028;
  localparam logic [ApbAddrW-1:0] RegRecCount = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegDelay = 12'h030;
  localparam logic [ApbAddrW-1:0] RegTrigSrc = 12'h034;
  localparam logic [ApbAddrW-1:0] RegRdMask = 12'h038;
  localparam logic [ApbAddrW-1:0] RegDec = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegTakenCount = 12'h040;
  localparam logic [ApbAddrW-1:0] RegReadCount = 12'h044;
  localparam logic [ApbAddrW-1:0] RegBusyCount = 12'h048;
  localparam logic [ApbAddrW-1:0] RegEarlyCount = 12'h04C;
  localparam logic [ApbAddrW-1:0] RegLateCount = 12'h050;
  localparam logic [ApbAddrW-1:0] RegRangeCount = 12'h054;
  localparam logic [ApbAddrW-1:0] RegFullCount = 12'h058;
  localparam logic [ApbAddrW-1:0] RegOverflowCount = 12'h05C;
  localparam logic [ApbAddrW-1:0] RegBrokenCount = 12'h060;
  localparam logic [ApbAddrW-1:0] RegAbortedCount = 12'h064;

  // Bits of CTRL
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlRdEnable = 1;

  // Bits of CMD
  localparam int unsigned CmdClear = 0;

  // Bits of STATUS
  localparam int unsigned StatEnabled = 0;
  localparam int unsigned StatFilling = 1;
  localparam int unsigned StatPreFull = 2;
  localparam int unsigned StatRecSet = 3;
  localparam int unsigned StatFull = 4;
  localparam int unsigned StatDone = 5;
  localparam int unsigned StatReading = 6;
  localparam int unsigned StatCfgErr = 8;
  localparam int unsigned StatQueuedLsb = 16;

  // Bits of IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IrqRecord = 0;
  localparam int unsigned IrqDone = 1;
  localparam int unsigned IrqFull = 2;
  localparam int unsigned IrqError = 3;
  localparam int unsigned IrqW = 4;

  // Fields of TRIG_SRC
  localparam int unsigned TrigSrcTdcBit = 0;
  localparam int unsigned TrigSrcChLsb = 8;

  // Fields of DEC
  localparam int unsigned DecModeLsb = 0;
  localparam int unsigned DecKLsb = 8;

  // Reset values of the layout settings
  localparam logic [SegLog2W-1:0] SegLog2Reset = 4'd6;
  localparam logic [LenW-1:0] PreReset = '0;
  localparam logic [LenW-1:0] RecReset = LenW'(Lanes);

  // TYPES
  typedef logic [AddrW-1:0] addr_t;
  typedef logic [BankAddrW-1:0] bank_addr_t;
  typedef logic [SegIdxW-1:0] seg_idx_t;
  typedef logic [SegCntW-1:0] seg_cnt_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [FillW-1:0] fill_t;
  typedef logic [SampleW-1:0] sample_idx_t;
  typedef logic [LenW-1:0] len_t;
  typedef logic [RecWordsW-1:0] rec_words_t;
  typedef logic [RecCountW-1:0] rec_count_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [RunW-1:0] run_t;
  typedef logic signed [DistW-1:0] dist_t;
  typedef logic [DelayW-1:0] delay_t;
  typedef logic [ChIdxW-1:0] ch_idx_t;
  typedef logic [LaneW-1:0] lane_t;

  // Layout settings, written only while acquisition is disabled and every segment is free
  typedef struct packed {
    logic [SegLog2W-1:0] seg_log2;
    len_t                pre;
    len_t                rec;
    rec_count_t          rec_count;  // 0: no limit
    delay_t              delay;
    logic                src_tdc;  // trigger source: 0 engine, 1 TDC channel src_ch
    ch_t                 src_ch;
    dec_t                dec;  // decimator setting, K > 0 makes a cycle without a word a pause
  } layout_t;

  // Words at the writer's input, as they left the delay line
  typedef struct packed {
    logic valid;
    logic cont;  // valid, and the cycle after the previous cycle's valid word
    cyc_t cycle;
  } stream_info_t;

  // Trigger after the window stages, in cycle p + TrigWindow
  typedef struct packed {
    logic       valid;
    logic       ovf;  // TDC timestamp flagged overflow
    logic       armed;  // ENABLE was set when the window arithmetic began
    cyc_t       r0;  // first stored word
    lane_t      off;  // (t - PRE) mod 32
    rec_words_t words;  // N, stored words
    ts_t        ts;
    logic       src_tdc;
    ch_t        ch;
    ver_t       ver;
    logic       forced;
    mode_e      mode;
    logic       negative;
  } window_t;

  // Judgement outcomes, one per trigger
  typedef enum logic [2:0] {
    OutAccepted = 3'd0,
    OutBusy     = 3'd1,
    OutEarly    = 3'd2,
    OutLate     = 3'd3,
    OutRange    = 3'd4,
    OutFull     = 3'd5,
    OutOverflow = 3'd6,
    OutBroken   = 3'd7
  } outcome_e;

  // Events of the writer for the registers, all in one cycle
  typedef struct packed {
    logic     judged;  // a trigger was judged, with this outcome
    outcome_e outcome;
    logic     closed;  // a record closed and was queued
    logic     abandoned;  // a gap or jump before R1 broke an accepted record
    logic     aborted;  // ENABLE low while a record was set
  } write_event_t;

  // Writer state for STATUS
  typedef struct packed {
    logic  filling;
    logic  pre_full;
    logic  rec_set;
    fill_t fill;
  } write_status_t;

  // Segment ring state for STATUS and the writer
  typedef struct packed {
    logic     filling;  // the segment at fill_idx is owned by the writer
    seg_idx_t fill_idx;
    logic     queued;  // a complete segment waits at read_idx
    seg_idx_t read_idx;
    logic     reading;
    seg_cnt_t count;  // complete and reading segments
    logic     full;  // no free segment
    logic     done;  // REC_COUNT records taken
  } seg_status_t;

  // Record header, 128 bits, written at the close and sent as the header beat
  typedef struct packed {
    logic [3:0] reserved;
    logic       negative;
    mode_e      mode;
    logic       forced;
    ver_t       ver;
    ch_t        ch;
    logic       src_tdc;
    lane_t      off;
    seg_idx_t   seg;
    slot_t      start;  // R0 mod SEG_WORDS
    seq_t       seq;
    ts_t        ts;  // 71:0
  } header_t;

  localparam int unsigned HeaderW = $bits(header_t);

  // Header beat: the header, the channel mask taken at the beat, the beats per channel and DEC
  localparam int unsigned HdrMaskLsb = 128;
  localparam int unsigned HdrBeatsLsb = 136;
  localparam int unsigned HdrDecModeLsb = 160;
  localparam int unsigned HdrDecKLsb = 168;

  // Memory write of one cycle: the same address in every channel
  typedef struct packed {
    logic  valid;
    addr_t addr;
  } mem_write_t;

endpackage
