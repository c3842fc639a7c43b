// Register file and scheduler types of the sequencer.
package ctdc_seq_pkg;

  import ctdc_pkg::*;

  // APB WORDS
  localparam int unsigned ApbStrbW = ApbDataW / 8;
  localparam int unsigned ApbWordW = ApbAddrW - 2;  // word address

  typedef logic [ApbDataW-1:0] apb_word_t;
  typedef logic [ApbStrbW-1:0] apb_strb_t;

  // Setup phase of an APB transfer, registered for the first access cycle.
  typedef struct packed {
    logic                valid;  // first access cycle of a transfer
    logic                write;
    logic [ApbAddrW-1:0] addr;
    apb_word_t           wdata;
    apb_strb_t           strb;
  } apb_req_t;

  // Decoded register of an access.
  typedef enum logic [5:0] {
    RegNone,
    RegId,
    RegConfig,
    RegCtrl,
    RegTrigEn,
    RegCalEn,
    RegHoldoff,
    RegCalM,
    RegCalTimeout,
    RegBinShift,
    RegSpanMin,
    RegSpanMax,
    RegStatus,
    RegIrqStatus,
    RegIrqEnable,
    RegErrAge,
    RegErrPend,
    RegCalStray,
    RegCalExcess,
    RegDropEvents,
    RegOffsetFrac,
    RegOffsetLo,
    RegOffsetHi,
    RegCntLoadLo,
    RegCntLoadHi,
    RegRebase,
    RegCntLo,
    RegCntHi,
    RegActOffsetFrac,
    RegActOffsetLo,
    RegActOffsetHi,
    RegSwap,
    RegShadowLoaded,
    RegLutSel,
    RegLutIndex,
    RegLutData,
    RegEdgeKlo,
    RegEdgeKhi,
    RegEdgeLlo,
    RegEdgeLhi,
    RegEdgeStep,
    RegEdgeVref,
    RegChStatus,
    RegChGain
  } reg_e;

  // ADDRESS MAP
  localparam logic [ApbAddrW-1:0] AddrId = 'h000;
  localparam logic [ApbAddrW-1:0] AddrConfig = 'h004;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 'h008;
  localparam logic [ApbAddrW-1:0] AddrTrigEn = 'h00C;
  localparam logic [ApbAddrW-1:0] AddrCalEn = 'h010;
  localparam logic [ApbAddrW-1:0] AddrHoldoff = 'h014;
  localparam logic [ApbAddrW-1:0] AddrCalM = 'h018;
  localparam logic [ApbAddrW-1:0] AddrCalTimeout = 'h01C;
  localparam logic [ApbAddrW-1:0] AddrBinShift = 'h020;
  localparam logic [ApbAddrW-1:0] AddrSpanMin = 'h024;
  localparam logic [ApbAddrW-1:0] AddrSpanMax = 'h028;
  localparam logic [ApbAddrW-1:0] AddrStatus = 'h02C;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 'h030;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 'h034;
  localparam logic [ApbAddrW-1:0] AddrErrAge = 'h038;
  localparam logic [ApbAddrW-1:0] AddrErrPend = 'h03C;
  localparam logic [ApbAddrW-1:0] AddrCalStray = 'h040;
  localparam logic [ApbAddrW-1:0] AddrCalExcess = 'h044;
  localparam logic [ApbAddrW-1:0] AddrDropEvents = 'h048;
  localparam logic [ApbAddrW-1:0] AddrOffsetFrac = 'h050;
  localparam logic [ApbAddrW-1:0] AddrOffsetLo = 'h054;
  localparam logic [ApbAddrW-1:0] AddrOffsetHi = 'h058;
  localparam logic [ApbAddrW-1:0] AddrCntLoadLo = 'h05C;
  localparam logic [ApbAddrW-1:0] AddrCntLoadHi = 'h060;
  localparam logic [ApbAddrW-1:0] AddrRebase = 'h064;
  localparam logic [ApbAddrW-1:0] AddrCntLo = 'h068;
  localparam logic [ApbAddrW-1:0] AddrCntHi = 'h06C;
  localparam logic [ApbAddrW-1:0] AddrActOffsetFrac = 'h070;
  localparam logic [ApbAddrW-1:0] AddrActOffsetLo = 'h074;
  localparam logic [ApbAddrW-1:0] AddrActOffsetHi = 'h078;
  localparam logic [ApbAddrW-1:0] AddrSwap = 'h080;
  localparam logic [ApbAddrW-1:0] AddrShadowLoaded = 'h084;
  localparam logic [ApbAddrW-1:0] AddrLutSel = 'h0C0;
  localparam logic [ApbAddrW-1:0] AddrLutIndex = 'h0C4;
  localparam logic [ApbAddrW-1:0] AddrLutData = 'h0C8;
  localparam logic [ApbAddrW-1:0] AddrEdgeKlo = 'h0D0;
  localparam logic [ApbAddrW-1:0] AddrEdgeKhi = 'h0D4;
  localparam logic [ApbAddrW-1:0] AddrEdgeLlo = 'h0D8;
  localparam logic [ApbAddrW-1:0] AddrEdgeLhi = 'h0DC;
  localparam logic [ApbAddrW-1:0] AddrEdgeStep = 'h0E0;
  localparam logic [ApbAddrW-1:0] AddrEdgeVref = 'h0E4;
  localparam logic [ApbAddrW-1:0] AddrChBase = 'h100;  // 0x10 per channel
  localparam int unsigned ChStride = 4;  // log2 of the channel block size
  localparam int unsigned ChBlockLsb = ChStride + ChW - 2;  // above the channel, word address

  // Channel block words.
  localparam logic [1:0] ChWordStatus = 2'd0;
  localparam logic [1:0] ChWordGain = 2'd1;

  // Register at a word address.
  function automatic reg_e reg_decode(logic [ApbWordW-1:0] word, int unsigned num_ch);
    ch_t  ch;
    reg_e sel;

    ch  = word[ChBlockLsb-1:ChStride-2];
    sel = RegNone;
    case (word)
      AddrId[ApbAddrW-1:2]:            sel = RegId;
      AddrConfig[ApbAddrW-1:2]:        sel = RegConfig;
      AddrCtrl[ApbAddrW-1:2]:          sel = RegCtrl;
      AddrTrigEn[ApbAddrW-1:2]:        sel = RegTrigEn;
      AddrCalEn[ApbAddrW-1:2]:         sel = RegCalEn;
      AddrHoldoff[ApbAddrW-1:2]:       sel = RegHoldoff;
      AddrCalM[ApbAddrW-1:2]:          sel = RegCalM;
      AddrCalTimeout[ApbAddrW-1:2]:    sel = RegCalTimeout;
      AddrBinShift[ApbAddrW-1:2]:      sel = RegBinShift;
      AddrSpanMin[ApbAddrW-1:2]:       sel = RegSpanMin;
      AddrSpanMax[ApbAddrW-1:2]:       sel = RegSpanMax;
      AddrStatus[ApbAddrW-1:2]:        sel = RegStatus;
      AddrIrqStatus[ApbAddrW-1:2]:     sel = RegIrqStatus;
      AddrIrqEnable[ApbAddrW-1:2]:     sel = RegIrqEnable;
      AddrErrAge[ApbAddrW-1:2]:        sel = RegErrAge;
      AddrErrPend[ApbAddrW-1:2]:       sel = RegErrPend;
      AddrCalStray[ApbAddrW-1:2]:      sel = RegCalStray;
      AddrCalExcess[ApbAddrW-1:2]:     sel = RegCalExcess;
      AddrDropEvents[ApbAddrW-1:2]:    sel = RegDropEvents;
      AddrOffsetFrac[ApbAddrW-1:2]:    sel = RegOffsetFrac;
      AddrOffsetLo[ApbAddrW-1:2]:      sel = RegOffsetLo;
      AddrOffsetHi[ApbAddrW-1:2]:      sel = RegOffsetHi;
      AddrCntLoadLo[ApbAddrW-1:2]:     sel = RegCntLoadLo;
      AddrCntLoadHi[ApbAddrW-1:2]:     sel = RegCntLoadHi;
      AddrRebase[ApbAddrW-1:2]:        sel = RegRebase;
      AddrCntLo[ApbAddrW-1:2]:         sel = RegCntLo;
      AddrCntHi[ApbAddrW-1:2]:         sel = RegCntHi;
      AddrActOffsetFrac[ApbAddrW-1:2]: sel = RegActOffsetFrac;
      AddrActOffsetLo[ApbAddrW-1:2]:   sel = RegActOffsetLo;
      AddrActOffsetHi[ApbAddrW-1:2]:   sel = RegActOffsetHi;
      AddrSwap[ApbAddrW-1:2]:          sel = RegSwap;
      AddrShadowLoaded[ApbAddrW-1:2]:  sel = RegShadowLoaded;
      AddrLutSel[ApbAddrW-1:2]:        sel = RegLutSel;
      AddrLutIndex[ApbAddrW-1:2]:      sel = RegLutIndex;
      AddrLutData[ApbAddrW-1:2]:       sel = RegLutData;
      AddrEdgeKlo[ApbAddrW-1:2]:       sel = RegEdgeKlo;
      AddrEdgeKhi[ApbAddrW-1:2]:       sel = RegEdgeKhi;
      AddrEdgeLlo[ApbAddrW-1:2]:       sel = RegEdgeLlo;
      AddrEdgeLhi[ApbAddrW-1:2]:       sel = RegEdgeLhi;
      AddrEdgeStep[ApbAddrW-1:2]:      sel = RegEdgeStep;
      AddrEdgeVref[ApbAddrW-1:2]:      sel = RegEdgeVref;
      default:                         sel = RegNone;
    endcase


    // Channel blocks of channels the build lacks stay unmapped.
    if (word[ApbWordW-1:ChBlockLsb] == AddrChBase[ApbAddrW-1:ChBlockLsb+2]
        && 32'(ch) < num_ch) begin
      if (word[ChStride-3:0] == ChWordStatus) begin
        sel = RegChStatus;
      end else if (word[ChStride-3:0] == ChWordGain) begin
        sel = RegChGain;
      end
    end
    return sel;
  endfunction

  // Accepted register write, with unstrobed byte lanes zero.
  typedef struct packed {
    logic      valid;
    reg_e      sel;
    ch_t       ch;     // channel block of the address
    apb_word_t data;
  } reg_write_t;

  // Sticky status of a channel, in CH_STATUS order from bit 15.
  typedef struct packed {
    logic drift_fault;
    logic fail_total;
    logic fail_span;
    logic fail_sat;
    logic starved;
  } sticky_t;

  // LUT window access.
  typedef enum logic [1:0] {
    WinIdle,
    WinAccess,  // request out, waiting for the ack
    WinMerge    // read half of a partial write done
  } win_state_e;

endpackage
