// APB4 register file of the acquisition-memory controller.
module ctdc_acq_regs
  import ctdc_dec_pkg::dec_valid;
  import ctdc_dec_pkg::DecPeak;
  import ctdc_dec_pkg::DecSample;
  import ctdc_dec_pkg::dec_mode_e;
  import ctdc_dec_pkg::KW;
  import ctdc_dec_pkg::ModeW;
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumCh  = 4,
    parameter int unsigned NumTdc = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    // The protection bits are ignored.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [           2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // SETTINGS AND COMMANDS
    output layout_t            layout_o,
    output logic               enable_o,
    output logic               start_o,
    output logic               clear_o,
    output logic               delay_load_o,
    output logic               rd_enable_o,
    output logic [NumCh-1:0]   rd_mask_o,

    // EVENTS AND STATE
    input write_event_t  write_event_i,
    // F and the ring indices are not registers.
    // verilator lint_off UNUSEDSIGNAL
    input write_status_t write_status_i,
    input seg_status_t   seg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic          read_free_i,
    output logic         irq_o
);

  `include "ctdc_assert.svh"

  localparam int unsigned StrbW = ApbDataW / 8;
  localparam int unsigned WordAddrW = ApbAddrW - 2;
  localparam int unsigned NumCounts = 10;
  localparam int unsigned TrigSrcW = TrigSrcChLsb + ctdc_pkg::ChW;
  localparam logic [NumCh-1:0] RdMaskReset = '1;

  typedef logic [ApbDataW-1:0] word_data_t;

  typedef struct packed {
    logic                valid;
    logic                write;
    logic [ApbAddrW-1:0] addr;
    word_data_t          wdata;
    logic [StrbW-1:0]    strb;
  } req_t;

  // The counters keep the order of the register map.
  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelConfig,
    SelCtrl,
    SelCmd,
    SelStatus,
    SelIrqStatus,
    SelIrqEnable,
    SelSegLog2,
    SelPre,
    SelRec,
    SelRecCount,
    SelDelay,
    SelTrigSrc,
    SelRdMask,
    SelDec,
    SelTakenCount,
    SelReadCount,
    SelBusyCount,
    SelEarlyCount,
    SelLateCount,
    SelRangeCount,
    SelFullCount,
    SelOverflowCount,
    SelBrokenCount,
    SelAbortedCount
  } sel_e;

  localparam layout_t LayoutReset = '{
      seg_log2: SegLog2Reset,
      pre: PreReset,
      rec: RecReset,
      rec_count: '0,
      delay: '0,
      src_tdc: 1'b0,
      src_ch: '0,
      dec: '{mode: DecSample, k: '0}
  };

  function automatic sel_e decode(logic [WordAddrW-1:0] word);
    sel_e result;
    case (word)
      RegId[ApbAddrW-1:2]:            result = SelId;
      RegConfig[ApbAddrW-1:2]:        result = SelConfig;
      RegCtrl[ApbAddrW-1:2]:          result = SelCtrl;
      RegCmd[ApbAddrW-1:2]:           result = SelCmd;
      RegStatus[ApbAddrW-1:2]:        result = SelStatus;
      RegIrqStatus[ApbAddrW-1:2]:     result = SelIrqStatus;
      RegIrqEnable[ApbAddrW-1:2]:     result = SelIrqEnable;
      RegSegLog2[ApbAddrW-1:2]:       result = SelSegLog2;
      RegPre[ApbAddrW-1:2]:           result = SelPre;
      RegRec[ApbAddrW-1:2]:           result = SelRec;
      RegRecCount[ApbAddrW-1:2]:      result = SelRecCount;
      RegDelay[ApbAddrW-1:2]:         result = SelDelay;
      RegTrigSrc[ApbAddrW-1:2]:       result = SelTrigSrc;
      RegRdMask[ApbAddrW-1:2]:        result = SelRdMask;
      RegDec[ApbAddrW-1:2]:           result = SelDec;
      RegTakenCount[ApbAddrW-1:2]:    result = SelTakenCount;
      RegReadCount[ApbAddrW-1:2]:     result = SelReadCount;
      RegBusyCount[ApbAddrW-1:2]:     result = SelBusyCount;
      RegEarlyCount[ApbAddrW-1:2]:    result = SelEarlyCount;
      RegLateCount[ApbAddrW-1:2]:     result = SelLateCount;
      RegRangeCount[ApbAddrW-1:2]:    result = SelRangeCount;
      RegFullCount[ApbAddrW-1:2]:     result = SelFullCount;
      RegOverflowCount[ApbAddrW-1:2]: result = SelOverflowCount;
      RegBrokenCount[ApbAddrW-1:2]:   result = SelBrokenCount;
      RegAbortedCount[ApbAddrW-1:2]:  result = SelAbortedCount;
      default:                        result = SelNone;
    endcase
    return result;
  endfunction

  // APB ACCESS REGISTER
  // The setup phase is registered and decoded in the first access cycle. A master whose setup
  // phase fell in reset waits in its access phase, so an access phase with nothing in flight
  // also starts an access.
  req_t req_d, req_q;
  logic access;
  logic in_flight;
  logic pready_d, pready_q;

  assign in_flight   = access || pready_q;
  assign req_d.valid = psel_i && (!penable_i || !in_flight);
  assign req_d.write = pwrite_i;
  assign req_d.addr  = paddr_i;
  assign req_d.wdata = pwdata_i;
  assign req_d.strb  = pstrb_i;

  assign access = req_q.valid;

  // DECODE
  sel_e sel;
  logic is_count;
  logic [$clog2(NumCounts)-1:0] count_idx;
  word_data_t wmask;
  word_data_t cmd;  // write data with strobed-off bytes as zero

  assign sel       = decode(req_q.addr[ApbAddrW-1:2]);
  assign is_count  = sel inside {[SelTakenCount : SelAbortedCount]};
  assign count_idx = $clog2(NumCounts)'(sel - SelTakenCount);

  always_comb begin
    for (int unsigned b = 0; b < StrbW; b++) begin
      wmask[8*b+:8] = {8{req_q.strb[b]}};
    end
  end

  assign cmd = req_q.wdata & wmask;

  // REGISTERS
  layout_t layout_d, layout_q;
  logic enable_d, enable_q;
  logic rd_enable_d, rd_enable_q;
  logic [NumCh-1:0] rd_mask_d, rd_mask_q;
  logic [IrqW-1:0] irq_enable_d, irq_enable_q;

  // CONSISTENCY
  // Checked on the settings held in cycle n + 1, when a CTRL write sets ENABLE.
  rec_words_t rec_words;
  logic bad_seg;
  logic bad_rec;
  logic bad_pre;
  logic bad_src;
  logic bad_dec;
  logic consistent;

  assign rec_words  = rec_words_t'(layout_q.rec[LenW-1:$clog2(ctdc_trig_pkg::Lanes)]);
  assign bad_seg    = layout_q.seg_log2 < SegLog2W'(SegLog2Min)
      || layout_q.seg_log2 > SegLog2W'(SegLog2Max);
  assign bad_rec    = layout_q.rec[$clog2(ctdc_trig_pkg::Lanes)-1:0] != '0 || rec_words == '0
      || (rec_words >> layout_q.seg_log2) != '0;
  assign bad_pre    = layout_q.pre > layout_q.rec;
  assign bad_src    = layout_q.src_tdc && 32'(layout_q.src_ch) >= NumTdc;
  // A peak-detect record must start on the first sample of a pair.
  assign bad_dec    = !dec_valid(layout_q.dec)
      || (layout_q.dec.mode == DecPeak && layout_q.pre[0]);
  assign consistent = !(bad_seg || bad_rec || bad_pre || bad_src || bad_dec);

  // ACCESS CHECKS
  word_data_t old_word;
  word_data_t dec_word;
  word_data_t merged;
  logic is_ro;
  logic is_layout;
  logic layout_open;
  logic layout_refused;
  logic enable_rise;
  logic enable_refused;
  logic clear_req;
  logic clear_open;
  logic clear_refused;
  logic error;
  logic wr_ok;

  assign dec_word = (word_data_t'(layout_q.dec.mode) << DecModeLsb)
      | (word_data_t'(layout_q.dec.k) << DecKLsb);

  always_comb begin
    case (sel)
      SelCtrl:      old_word = word_data_t'({rd_enable_q, enable_q});
      SelIrqEnable: old_word = word_data_t'(irq_enable_q);
      SelSegLog2:   old_word = word_data_t'(layout_q.seg_log2);
      SelPre:       old_word = word_data_t'(layout_q.pre);
      SelRec:       old_word = word_data_t'(layout_q.rec);
      SelRecCount:  old_word = layout_q.rec_count;
      SelDelay:     old_word = word_data_t'(layout_q.delay);
      SelTrigSrc:   old_word = word_data_t'({layout_q.src_ch, 7'd0, layout_q.src_tdc});
      SelRdMask:    old_word = word_data_t'(rd_mask_q);
      SelDec:       old_word = dec_word;
      default:      old_word = '0;
    endcase
  end

  assign merged = (old_word & ~wmask) | (req_q.wdata & wmask);

  assign is_ro          = sel inside {SelId, SelConfig};
  assign is_layout      = sel inside {[SelSegLog2 : SelTrigSrc], SelDec};
  assign layout_open    = !enable_q && seg_i.count == '0;
  assign layout_refused = access && req_q.write && is_layout && !layout_open;
  assign enable_rise    = access && req_q.write && sel == SelCtrl && merged[CtrlEnable]
      && !enable_q;
  assign enable_refused = enable_rise && !consistent;
  assign clear_req      = access && req_q.write && sel == SelCmd && cmd[CmdClear];
  assign clear_open     = !enable_q && !seg_i.reading && (!rd_enable_q || !seg_i.queued);
  assign clear_refused  = clear_req && !clear_open;
  assign error          = access && (sel == SelNone || (req_q.write && is_ro) || layout_refused
      || enable_refused || clear_refused);
  assign wr_ok          = access && req_q.write && !error;

  // WRITES
  always_comb begin
    layout_d     = layout_q;
    enable_d     = enable_q;
    rd_enable_d  = rd_enable_q;
    rd_mask_d    = rd_mask_q;
    irq_enable_d = irq_enable_q;
    if (wr_ok) begin
      case (sel)
        SelCtrl: begin
          enable_d    = merged[CtrlEnable];
          rd_enable_d = merged[CtrlRdEnable];
        end
        SelIrqEnable: irq_enable_d = merged[IrqW-1:0];
        SelSegLog2:   layout_d.seg_log2 = merged[SegLog2W-1:0];
        SelPre:       layout_d.pre = merged[LenW-1:0];
        SelRec:       layout_d.rec = merged[LenW-1:0];
        SelRecCount:  layout_d.rec_count = merged;
        SelDelay:     layout_d.delay = merged[DelayW-1:0];
        SelTrigSrc: begin
          layout_d.src_tdc = merged[TrigSrcTdcBit];
          layout_d.src_ch  = merged[TrigSrcW-1:TrigSrcChLsb];
        end
        SelRdMask:    rd_mask_d = merged[NumCh-1:0];
        SelDec: begin
          layout_d.dec.mode = dec_mode_e'(merged[DecModeLsb+:ModeW]);
          layout_d.dec.k    = merged[DecKLsb+:KW];
        end
        default:      ;
      endcase
    end
  end

  // COUNTERS AND INTERRUPTS
  logic [NumCounts-1:0] clear_count;
  logic [IrqW-1:0] irq_status;
  logic cfg_err;
  logic [NumCounts-1:0][CountW-1:0] counts;

  assign clear_count = (wr_ok && is_count) ? NumCounts'(1) << count_idx : '0;

  ctdc_acq_regs_stat #(
      .NumCounts(NumCounts)
  ) u_stat (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .irq_clear_bits_i(cmd[IrqW-1:0]),
      .clear_irq_i     (wr_ok && sel == SelIrqStatus),
      .clear_cfg_err_i (wr_ok && sel == SelStatus && cmd[StatCfgErr]),
      .clear_count_i   (clear_count),
      .refused_i       (enable_refused),
      .irq_enable_i    (irq_enable_q),
      .write_event_i   (write_event_i),
      .done_i          (seg_i.done),
      .full_i          (seg_i.full),
      .read_free_i     (read_free_i),
      .irq_status_o    (irq_status),
      .irq_o           (irq_o),
      .cfg_err_o       (cfg_err),
      .count_o         (counts)
  );

  // READ DATA
  word_data_t rdata;
  word_data_t status_word;
  word_data_t config_word;

  always_comb begin
    status_word                                = '0;
    status_word[StatEnabled]                   = enable_q;
    status_word[StatFilling]                   = write_status_i.filling;
    status_word[StatPreFull]                   = write_status_i.pre_full;
    status_word[StatRecSet]                    = write_status_i.rec_set;
    status_word[StatFull]                      = seg_i.full;
    status_word[StatDone]                      = seg_i.done;
    status_word[StatReading]                   = seg_i.reading;
    status_word[StatCfgErr]                    = cfg_err;
    status_word[StatQueuedLsb+:SegCntW]        = seg_i.count;
    config_word                                = {12'd0, 4'(MemLog2), 8'(NumTdc), 8'(NumCh)};
  end

  always_comb begin
    case (sel)
      SelId:        rdata = AcqId;
      SelConfig:    rdata = config_word;
      SelCtrl:      rdata = word_data_t'({rd_enable_q, enable_q});
      SelStatus:    rdata = status_word;
      SelIrqStatus: rdata = word_data_t'(irq_status);
      SelIrqEnable: rdata = word_data_t'(irq_enable_q);
      SelSegLog2:   rdata = word_data_t'(layout_q.seg_log2);
      SelPre:       rdata = word_data_t'(layout_q.pre);
      SelRec:       rdata = word_data_t'(layout_q.rec);
      SelRecCount:  rdata = layout_q.rec_count;
      SelDelay:     rdata = word_data_t'(layout_q.delay);
      SelTrigSrc:   rdata = word_data_t'({layout_q.src_ch, 7'd0, layout_q.src_tdc});
      SelRdMask:    rdata = word_data_t'(rd_mask_q);
      SelDec:       rdata = dec_word;
      default:      rdata = is_count ? counts[count_idx] : '0;
    endcase
  end

  // APB RESPONSE
  logic pslverr_d, pslverr_q;
  word_data_t prdata_d, prdata_q;

  always_comb begin
    pready_d  = access;
    pslverr_d = error;
    prdata_d  = (access && !req_q.write && !error) ? rdata : '0;
  end

  // FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q        <= '0;
      layout_q     <= LayoutReset;
      enable_q     <= 1'b0;
      rd_enable_q  <= 1'b0;
      rd_mask_q    <= RdMaskReset;
      irq_enable_q <= '0;
      pready_q     <= 1'b0;
      pslverr_q    <= 1'b0;
      prdata_q     <= '0;
    end else begin
      req_q        <= req_d;
      layout_q     <= layout_d;
      enable_q     <= enable_d;
      rd_enable_q  <= rd_enable_d;
      rd_mask_q    <= rd_mask_d;
      irq_enable_q <= irq_enable_d;
      pready_q     <= pready_d;
      pslverr_q    <= pslverr_d;
      prdata_q     <= prdata_d;
    end
  end

  // OUTPUTS
  // The command pulses are decoded in the access cycle n + 1 and act at the edge that ends it.
  assign prdata_o     = prdata_q;
  assign pready_o     = pready_q;
  assign pslverr_o    = pslverr_q;
  assign layout_o     = layout_q;
  assign enable_o     = enable_q;
  assign start_o      = wr_ok && enable_rise;
  assign clear_o      = wr_ok && clear_req;
  assign delay_load_o = wr_ok && sel == SelDelay;
  assign rd_enable_o  = rd_enable_q;
  assign rd_mask_o    = rd_mask_q;

  // ASSERTIONS
  `CTDC_ASSERT(ReadyInAccess_A, pready_o |-> psel_i && penable_i)
  `CTDC_ASSERT(ReadyOnce_A, pready_o |=> !pready_o)
  `CTDC_ASSERT(SlverrWithReady_A, pslverr_o |-> pready_o)
  `CTDC_ASSERT(ErrorDataZero_A, pslverr_o |-> prdata_o == '0)
  `CTDC_ASSERT(AccessInAccessPhase_A, access |-> psel_i && penable_i && !pready_o)
  `CTDC_ASSERT(StartEnables_A, start_o |=> enable_o && $past(!enable_o))
  `CTDC_ASSERT(StartConsistent_A, start_o |-> consistent)
  `CTDC_ASSERT(LayoutOnlyWhenOpen_A, layout_o != $past(layout_o) |-> $past(layout_open))
  `CTDC_ASSERT(LayoutHeldWhileUsed_A, enable_o || seg_i.count != '0 |=> $stable(layout_o))
  `CTDC_ASSERT(ClearOnlyWhenIdle_A, clear_o |-> !enable_o && !seg_i.reading)
  `CTDC_ASSERT(CommandPulse_A, start_o || clear_o || delay_load_o
               |=> !(start_o || clear_o || delay_load_o))
  `CTDC_ASSERT(DelayLoadChangesOnly_A,
               layout_o.delay != $past(layout_o.delay) |-> $past(delay_load_o))
  `CTDC_ASSERT_KNOWN(ApbKnown_A, {pready_o, pslverr_o, prdata_o, irq_o})
  `CTDC_ASSERT_KNOWN(ControlKnown_A,
                     {layout_o, enable_o, start_o, clear_o, delay_load_o, rd_enable_o, rd_mask_o})

  `CTDC_COVER(RefusedEnableSeg_C, enable_refused && bad_seg)
  `CTDC_COVER(RefusedEnableRec_C, enable_refused && bad_rec && !bad_seg)
  `CTDC_COVER(RefusedEnablePre_C, enable_refused && bad_pre)
  `CTDC_COVER(RefusedEnableSrc_C, enable_refused && bad_src)
  `CTDC_COVER(RefusedEnableDec_C, enable_refused && !dec_valid(layout_q.dec))
  `CTDC_COVER(RefusedEnablePeakPre_C, enable_refused && bad_dec && dec_valid(layout_q.dec))
  `CTDC_COVER(RefusedLayout_C, layout_refused)
  `CTDC_COVER(RefusedClear_C, clear_refused)
  `CTDC_COVER(AcceptedClear_C, clear_o)
  `CTDC_COVER(StartPulse_C, start_o)
  `CTDC_COVER(LateSetup_C, access && $past(psel_i && penable_i && !in_flight))

endmodule
