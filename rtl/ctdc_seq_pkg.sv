// Register file and scheduler types of the sequencer.
package ctdc_seq_pkg;

  import ctdc_pkg::*;

  // APB WORDS
  localparam int unsigned ApbStrbW = ApbDataW / 8;
  localparam int unsigned ApbWordW = ApbAddrW - 2;  // word address

  typedef logic [ApbDataW-1:0] apb_word_t;
  typedef logic [ApbStrbW-1:0] apb_strb_t;

  // INTERRUPTS
  localparam int unsigned IrqLoadFailBit = 9;  // loaded table failed its check
  localparam int unsigned IrqW = IrqLoadFailBit + 1;  // IRQ_STATUS and IRQ_ENABLE width

  // Stream FIFO depth in records, derived as the stream FIFO does.
  function automatic int unsigned fifo_depth(int unsigned num_ch);
    return (num_ch + 1) * ((FifoMinDepth + num_ch) / (num_ch + 1));
  endfunction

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
