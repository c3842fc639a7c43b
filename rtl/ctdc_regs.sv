// APB4 slave, address decode and plain registers of the register file.
module ctdc_regs
  import ctdc_pkg::*;
  import ctdc_seq_pkg::*;
#(
    parameter int unsigned NumCh  = 8,
    parameter int unsigned NumEng = 2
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
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o,

    // STATUS
    input logic                     init_done_i,
    input cyc_t                     cnt_i,
    input logic        [ NumCh-1:0] err_age_i,
    input logic        [ NumCh-1:0] err_pend_i,
    input logic        [ NumCh-1:0] cal_stray_i,
    input logic        [NumEng-1:0] hist_excess_i,
    input logic        [     ChW:0] drop_events_i,
    input logic        [NumEng-1:0] hist_abort_i,
    input cal_result_t [NumEng-1:0] cal_result_i,
    input ch_t         [NumEng-1:0] eng_ch_i,
    input cal_state_e  [ NumCh-1:0] cal_state_i,
    input logic        [ NumCh-1:0] swap_i,
    input logic        [ NumCh-1:0] swap_req_i,
    input logic        [ NumCh-1:0] active_bank_i,
    input ver_t        [ NumCh-1:0] version_i,
    input logic        [ NumCh-1:0] shadow_valid_i,
    input logic        [ NumCh-1:0] check_busy_i,
    input logic        [ NumCh-1:0] check_fail_i,
    input logic        [ NumCh-1:0] gain_ready_i,
    input logic        [ NumCh-1:0] no_ref_i,
    input logic        [ NumCh-1:0] drift_fault_i,
    input gain_t       [ NumCh-1:0] gain_i,

    // CONTROL
    output logic [    NumCh-1:0] trig_en_o,
    output logic [    NumCh-1:0] cal_en_o,
    output logic [ HoldoffW-1:0] holdoff_o,
    output logic                 auto_swap_o,
    output logic                 drift_en_o,
    output logic [       MW-1:0] cal_m_o,
    output logic [BinShiftW-1:0] bin_shift_o,
    output logic [ TimeoutW-1:0] cal_timeout_o,
    output logic [    SpanW-1:0] span_min_o,
    output logic [    SpanW-1:0] span_max_o,

    // COMMANDS
    output logic [NumCh-1:0] swap_cmd_o,
    output logic [NumCh-1:0] load_cmd_o,
    output logic [NumCh-1:0] unload_o,
    output logic [NumCh-1:0] hold_o,
    output logic [NumCh-1:0] shadow_loaded_o,

    // WINDOWS
    output lut_window_req_t                  win_req_o,
    input  logic                             win_ack_i,
    input  lut_word_t                        win_rdata_i,
    output vref_write_t                      vref_wr_o,
    input  vref_t           [NumCh-1:0][1:0] vref_i,

    // REBASE
    output rebase_req_t rebase_req_o,
    input  logic        rebase_applied_i,
    input  logic        rebase_busy_i
);

  `include "ctdc_assert.svh"

  localparam int unsigned FifoDepth = fifo_depth(NumCh);
  localparam int unsigned CmdW = 2;  // REBASE command bits
  localparam int unsigned CycHiW = CycW - ApbDataW;  // high half of counter and offset

  // Bits of LUT_SEL.
  localparam int unsigned LutSelBankBit = 8;

  // APB ACCESS REGISTER
  // The setup phase is registered and decoded in the first access cycle, so the APB inputs see
  // only a flop. Every access therefore takes at least one wait state.
  apb_req_t req_d, req_q;
  logic access;
  logic held_d, held_q;  // access started, PREADY not yet given
  logic pready_d, pready_q;
  logic in_flight;

  // A master whose setup phase fell while this block was in reset waits in the access phase,
  // so an access phase with nothing in flight starts the access as well.
  assign in_flight   = access || held_q || pready_q;
  assign req_d.valid = psel_i && (!penable_i || !in_flight);
  assign req_d.write = pwrite_i;
  assign req_d.addr = paddr_i;
  assign req_d.wdata = pwdata_i;
  assign req_d.strb = pstrb_i;

  assign access = req_q.valid;

  // DECODE
  logic [ApbWordW-1:0] word;
  ch_t addr_ch;
  reg_e sel;
  apb_word_t wmask;
  // Command and W1C registers use only some of the bits.
  /* verilator lint_off UNUSEDSIGNAL */
  apb_word_t cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign word = req_q.addr[ApbAddrW-1:2];
  assign addr_ch = req_q.addr[ChStride+ChW-1:ChStride];

  always_comb begin
    for (int unsigned b = 0; b < ApbStrbW; b++) begin
      wmask[8*b+:8] = {8{req_q.strb[b]}};
    end
  end
  assign cmd = req_q.wdata & wmask;
  assign sel = reg_decode(word, NumCh);

  // REGISTERS
  logic [1:0] ctrl_d, ctrl_q;  // {AUTO_SWAP, DRIFT_EN}
  logic [NumCh-1:0] trig_en_d, trig_en_q;
  logic [NumCh-1:0] cal_en_d, cal_en_q;
  logic [HoldoffW-1:0] holdoff_d, holdoff_q;
  logic [MW-1:0] cal_m_d, cal_m_q;
  logic [TimeoutW-1:0] cal_timeout_d, cal_timeout_q;
  logic [BinShiftW-1:0] bin_shift_d, bin_shift_q;
  logic [SpanW-1:0] span_min_d, span_min_q;
  logic [SpanW-1:0] span_max_d, span_max_q;
  logic [NumIrq-1:0] irq_enable_d, irq_enable_q;
  frac_t offset_frac_d, offset_frac_q;
  apb_word_t offset_lo_d, offset_lo_q;
  logic [CycHiW-1:0] offset_hi_d, offset_hi_q;
  apb_word_t cnt_load_lo_d, cnt_load_lo_q;
  logic [CycHiW-1:0] cnt_load_hi_d, cnt_load_hi_q;
  logic [CycHiW-1:0] cnt_hi_d, cnt_hi_q;
  ts_t act_offset_d, act_offset_q;
  rebase_req_t rebase_req_d, rebase_req_q;
  ch_t lut_sel_ch_d, lut_sel_ch_q;
  logic lut_sel_bank_d, lut_sel_bank_q;
  logic [NumCh-1:0] shadow_loaded_q;
  code_t lut_index;
  logic rebase_busy;
  apb_word_t lut_sel_word;

  assign lut_sel_word = apb_word_t'(lut_sel_ch_q) | (apb_word_t'(lut_sel_bank_q) << LutSelBankBit);

  // ACCESS CHECKS
  logic is_ro;
  logic is_window;
  logic is_lut;
  logic sel_ok;
  logic sel_active;
  logic sel_busy;
  vref_t sel_vref;
  logic [NumCh-1:0] busy;
  logic [NumCh-1:0] swap_ok;
  logic lut_refused;
  logic refused;
  logic error;
  logic wr_ok;

  assign is_ro = sel inside {RegId, RegConfig, RegStatus, RegCntLo, RegCntHi, RegActOffsetFrac,
                             RegActOffsetLo, RegActOffsetHi, RegChGain};
  assign is_window = sel inside {RegLutData, RegEdgeKlo, RegEdgeKhi, RegEdgeLlo, RegEdgeLhi,
                                 RegEdgeStep};
  assign is_lut = is_window || sel == RegEdgeVref;

  assign rebase_busy = rebase_req_q.valid || rebase_busy_i;

  // A channel is busy while it calibrates and while its loaded table is checked.
  always_comb begin
    for (int unsigned c = 0; c < NumCh; c++) begin
      busy[c] = cal_state_i[c] inside {CalDrain, CalCollect, CalScan, CalSettle} || check_busy_i[c];
    end
    swap_ok    = shadow_valid_i & gain_ready_i & ~swap_req_i;

    sel_ok     = 32'(lut_sel_ch_q) < NumCh;
    sel_active = 1'b0;
    sel_busy   = 1'b0;
    sel_vref   = '0;
    for (int unsigned c = 0; c < NumCh; c++) begin
      if (lut_sel_ch_q == ch_t'(c)) begin
        sel_active = lut_sel_bank_q == active_bank_i[c];
        sel_busy   = busy[c];
        sel_vref   = vref_i[c][lut_sel_bank_q];
      end
    end
  end

  assign lut_refused = !init_done_i || !sel_ok || (req_q.write && sel_active)
      || (!sel_active && sel_busy);

  always_comb begin
    refused = 1'b0;
    if (is_lut) begin
      refused = lut_refused;
    end else if (req_q.write) begin
      case (sel)
        RegSwap:         refused = |(cmd[NumCh-1:0] & ~swap_ok);
        RegShadowLoaded: refused = !init_done_i || |(cmd[NumCh-1:0] & busy);
        RegRebase:       refused = rebase_busy;
        default:         refused = 1'b0;
      endcase
    end
  end

  assign error = sel == RegNone || (req_q.write && is_ro) || refused;
  assign wr_ok = access && req_q.write && !error;

  function automatic apb_word_t merge(apb_word_t old_value);
    return (old_value & ~wmask) | (req_q.wdata & wmask);
  endfunction

  // WRITE DATA
  apb_word_t merged;

  always_comb begin
    case (sel)
      RegCtrl:       merged = merge(apb_word_t'(ctrl_q));
      RegTrigEn:     merged = merge(apb_word_t'(trig_en_q));
      RegCalEn:      merged = merge(apb_word_t'(cal_en_q));
      RegHoldoff:    merged = merge(apb_word_t'(holdoff_q));
      RegCalM:       merged = merge(apb_word_t'(cal_m_q));
      RegCalTimeout: merged = merge(apb_word_t'(cal_timeout_q));
      RegBinShift:   merged = merge(apb_word_t'(bin_shift_q));
      RegSpanMin:    merged = merge(apb_word_t'(span_min_q));
      RegSpanMax:    merged = merge(apb_word_t'(span_max_q));
      RegIrqEnable:  merged = merge(apb_word_t'(irq_enable_q));
      RegOffsetFrac: merged = merge(apb_word_t'(offset_frac_q));
      RegOffsetLo:   merged = merge(offset_lo_q);
      RegOffsetHi:   merged = merge(apb_word_t'(offset_hi_q));
      RegCntLoadLo:  merged = merge(cnt_load_lo_q);
      RegCntLoadHi:  merged = merge(apb_word_t'(cnt_load_hi_q));
      RegLutSel:     merged = merge(lut_sel_word);
      RegLutIndex:   merged = merge(apb_word_t'(lut_index));
      RegEdgeVref:   merged = merge(apb_word_t'(sel_vref));
      default:       merged = '0;
    endcase
  end

  // CONTROL WRITES
  always_comb begin
    ctrl_d         = ctrl_q;
    trig_en_d      = trig_en_q;
    cal_en_d       = cal_en_q;
    holdoff_d      = holdoff_q;
    cal_m_d        = cal_m_q;
    cal_timeout_d  = cal_timeout_q;
    bin_shift_d    = bin_shift_q;
    span_min_d     = span_min_q;
    span_max_d     = span_max_q;
    irq_enable_d   = irq_enable_q;
    offset_frac_d  = offset_frac_q;
    offset_lo_d    = offset_lo_q;
    offset_hi_d    = offset_hi_q;
    cnt_load_lo_d  = cnt_load_lo_q;
    cnt_load_hi_d  = cnt_load_hi_q;
    lut_sel_ch_d   = lut_sel_ch_q;
    lut_sel_bank_d = lut_sel_bank_q;

    if (wr_ok) begin
      case (sel)
        RegCtrl:       ctrl_d = merged[1:0];
        RegTrigEn:     trig_en_d = merged[NumCh-1:0];
        RegCalEn:      cal_en_d = merged[NumCh-1:0];
        RegHoldoff: begin
          holdoff_d = merged[HoldoffW-1:0] < HoldoffW'(HoldoffMin) ? HoldoffW'(HoldoffMin)
                                                                     : merged[HoldoffW-1:0];
        end
        RegCalM: begin
          cal_m_d = merged[MW-1:0] < MW'(MMin) ? MW'(MMin)
                  : merged[MW-1:0] > MW'(MMax) ? MW'(MMax) : merged[MW-1:0];
        end
        RegCalTimeout: begin
          cal_timeout_d = merged[TimeoutW-1:0] == '0 ? TimeoutW'(1) : merged[TimeoutW-1:0];
        end
        RegBinShift:   bin_shift_d = merged[BinShiftW-1:0];
        RegSpanMin:    span_min_d = merged[SpanW-1:0];
        RegSpanMax:    span_max_d = merged[SpanW-1:0];
        RegIrqEnable:  irq_enable_d = merged[NumIrq-1:0];
        RegOffsetFrac: offset_frac_d = merged[FracW-1:0];
        RegOffsetLo:   offset_lo_d = merged;
        RegOffsetHi:   offset_hi_d = merged[CycHiW-1:0];
        RegCntLoadLo:  cnt_load_lo_d = merged;
        RegCntLoadHi:  cnt_load_hi_d = merged[CycHiW-1:0];
        RegLutSel: begin
          lut_sel_ch_d   = merged[ChW-1:0];
          lut_sel_bank_d = merged[LutSelBankBit];
        end
        default:       ;
      endcase
    end
  end

  // REBASE
  always_comb begin
    rebase_req_d = rebase_req_q;
    act_offset_d = act_offset_q;
    if (rebase_applied_i) begin
      rebase_req_d.valid = 1'b0;
      if (rebase_req_q.set_offset) begin
        act_offset_d = rebase_req_q.offset;
      end
    end
    if (wr_ok && sel == RegRebase && cmd[CmdW-1:0] != '0) begin
      rebase_req_d.valid      = 1'b1;
      rebase_req_d.set_offset = cmd[0];
      rebase_req_d.load_cnt   = cmd[1];
      rebase_req_d.cnt        = {cnt_load_hi_q, cnt_load_lo_q};
      rebase_req_d.offset     = {offset_hi_q, offset_lo_q, offset_frac_q};
    end
  end

  assign cnt_hi_d = (access && !req_q.write && sel == RegCntLo) ? cnt_i[CycW-1:ApbDataW] : cnt_hi_q;

  // COUNTERS AND INTERRUPTS
  reg_write_t reg_wr;
  logic [NumIrq-1:0] irq_status;
  logic [ErrCntW-1:0] err_age;
  logic [ErrCntW-1:0] err_pend;
  logic [ErrCntW-1:0] cal_stray;
  logic [ErrCntW-1:0] cal_excess;
  logic [DropCntW-1:0] drop_events;
  sticky_t [NumCh-1:0] sticky;
  logic [NumCh-1:0] load_fail;

  assign reg_wr.valid = wr_ok;
  assign reg_wr.sel   = sel;
  assign reg_wr.ch    = addr_ch;
  assign reg_wr.data  = cmd;

  ctdc_regs_irq #(
      .NumCh (NumCh),
      .NumEng(NumEng)
  ) u_irq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_i            (reg_wr),
      .irq_enable_i    (irq_enable_q),
      .err_age_i       (err_age_i),
      .err_pend_i      (err_pend_i),
      .cal_stray_i     (cal_stray_i),
      .hist_excess_i   (hist_excess_i),
      .drop_events_i   (drop_events_i),
      .hist_abort_i    (hist_abort_i),
      .cal_result_i    (cal_result_i),
      .eng_ch_i        (eng_ch_i),
      .drift_fault_i   (drift_fault_i),
      .swap_i          (swap_i),
      .rebase_applied_i(rebase_applied_i),
      .check_fail_i    (check_fail_i),
      .irq_status_o    (irq_status),
      .irq_o           (irq_o),
      .err_age_o       (err_age),
      .err_pend_o      (err_pend),
      .cal_stray_o     (cal_stray),
      .cal_excess_o    (cal_excess),
      .drop_events_o   (drop_events),
      .sticky_o        (sticky),
      .load_fail_o     (load_fail)
  );

  // WINDOWS
  logic win_go;
  logic win_done;
  logic win_busy;
  apb_word_t win_rdata;

  assign win_go = access && is_window && !error;

  ctdc_regs_win u_win (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .access_i      (access),
      .write_i       (req_q.write),
      .wdata_i       (req_q.wdata),
      .strb_i        (req_q.strb),
      .sel_i         (sel),
      .go_i          (win_go),
      .index_wr_i    (wr_ok && sel == RegLutIndex),
      .vref_wr_i     (wr_ok && sel == RegEdgeVref),
      .merged_i      (merged[VrefW-1:0]),
      .lut_sel_ch_i  (lut_sel_ch_q),
      .lut_sel_bank_i(lut_sel_bank_q),
      .done_o        (win_done),
      .rdata_o       (win_rdata),
      .busy_o        (win_busy),
      .lut_index_o   (lut_index),
      .win_req_o     (win_req_o),
      .win_ack_i     (win_ack_i),
      .win_rdata_i   (win_rdata_i),
      .vref_wr_o     (vref_wr_o)
  );

  // SCHEDULER HOLD
  // The hold is decoded from the address alone and skips the access checks, because the
  // scheduler's pick follows it in the same cycle. A refused access only delays a pick by a cycle.
  logic hold_lut;
  logic [NumCh-1:0] hold_load;

  assign hold_lut = access && word inside {
      AddrLutData[ApbAddrW-1:2],
      AddrEdgeKlo[ApbAddrW-1:2],
      AddrEdgeKhi[ApbAddrW-1:2],
      AddrEdgeLlo[ApbAddrW-1:2],
      AddrEdgeLhi[ApbAddrW-1:2],
      AddrEdgeStep[ApbAddrW-1:2],
      AddrEdgeVref[ApbAddrW-1:2]
  };
  assign hold_load = (access && req_q.write && word == AddrShadowLoaded[ApbAddrW-1:2])
      ? cmd[NumCh-1:0] : '0;

  // COMMANDS
  always_comb begin
    swap_cmd_o = '0;
    load_cmd_o = '0;
    unload_o   = '0;
    hold_o     = '0;
    if (wr_ok && sel == RegSwap) begin
      swap_cmd_o = cmd[NumCh-1:0];
    end
    if (wr_ok && sel == RegShadowLoaded) begin
      load_cmd_o = cmd[NumCh-1:0];
    end

    // Keep the scheduler off a channel while software works on its shadow bank. A V_ref write
    // leaves a Ready table Ready, because the shadow validity is kept and only the pending gain
    // is worked out again.
    for (int unsigned c = 0; c < NumCh; c++) begin
      if (lut_sel_ch_q == ch_t'(c)) begin
        unload_o[c] = wr_ok && is_window;
        hold_o[c]   = hold_lut;
      end
      if (win_busy && win_req_o.ch == ch_t'(c)) begin
        hold_o[c] = 1'b1;
      end
    end
    hold_o = hold_o | hold_load;
  end

  // READ DATA
  apb_word_t rdata;
  apb_word_t [NumCh-1:0] ch_status;

  always_comb begin
    for (int unsigned c = 0; c < NumCh; c++) begin
      ch_status[c] = apb_word_t'({
        load_fail[c],
        check_busy_i[c],
        sticky[c],
        no_ref_i[c],
        gain_ready_i[c],
        shadow_valid_i[c],
        cal_state_i[c],
        active_bank_i[c],
        version_i[c]
      });
    end
  end

  always_comb begin
    rdata = '0;
    case (sel)
      RegId:            rdata = BlockId;
      RegConfig:        rdata = {8'(FifoDepth / 8), 8'(Latency), 8'(NumEng), 8'(NumCh)};
      RegCtrl:          rdata = apb_word_t'(ctrl_q);
      RegTrigEn:        rdata = apb_word_t'(trig_en_q);
      RegCalEn:         rdata = apb_word_t'(cal_en_q);
      RegHoldoff:       rdata = apb_word_t'(holdoff_q);
      RegCalM:          rdata = apb_word_t'(cal_m_q);
      RegCalTimeout:    rdata = apb_word_t'(cal_timeout_q);
      RegBinShift:      rdata = apb_word_t'(bin_shift_q);
      RegSpanMin:       rdata = apb_word_t'(span_min_q);
      RegSpanMax:       rdata = apb_word_t'(span_max_q);
      RegStatus:        rdata = apb_word_t'({rebase_busy, init_done_i});
      RegIrqStatus:     rdata = apb_word_t'(irq_status);
      RegIrqEnable:     rdata = apb_word_t'(irq_enable_q);
      RegErrAge:        rdata = apb_word_t'(err_age);
      RegErrPend:       rdata = apb_word_t'(err_pend);
      RegCalStray:      rdata = apb_word_t'(cal_stray);
      RegCalExcess:     rdata = apb_word_t'(cal_excess);
      RegDropEvents:    rdata = drop_events;
      RegOffsetFrac:    rdata = apb_word_t'(offset_frac_q);
      RegOffsetLo:      rdata = offset_lo_q;
      RegOffsetHi:      rdata = apb_word_t'(offset_hi_q);
      RegCntLoadLo:     rdata = cnt_load_lo_q;
      RegCntLoadHi:     rdata = apb_word_t'(cnt_load_hi_q);
      RegCntLo:         rdata = cnt_i[ApbDataW-1:0];
      RegCntHi:         rdata = apb_word_t'(cnt_hi_q);
      RegActOffsetFrac: rdata = apb_word_t'(act_offset_q[FracW-1:0]);
      RegActOffsetLo:   rdata = act_offset_q[FracW+:ApbDataW];
      RegActOffsetHi:   rdata = apb_word_t'(act_offset_q[TsW-1:FracW+ApbDataW]);
      RegLutSel:        rdata = lut_sel_word;
      RegLutIndex:      rdata = apb_word_t'(lut_index);
      RegEdgeVref:      rdata = apb_word_t'(sel_vref);
      RegChStatus: begin
        for (int unsigned c = 0; c < NumCh; c++) begin
          if (addr_ch == ch_t'(c)) begin
            rdata = ch_status[c];
          end
        end
      end
      RegChGain: begin
        for (int unsigned c = 0; c < NumCh; c++) begin
          if (addr_ch == ch_t'(c)) begin
            rdata = apb_word_t'(gain_i[c]);
          end
        end
      end
      default:          rdata = '0;
    endcase
  end

  // APB RESPONSE
  logic pslverr_d, pslverr_q;
  apb_word_t prdata_d, prdata_q;

  always_comb begin
    pready_d  = (access && !win_go) || win_done;
    held_d    = (held_q || access) && !pready_d;
    pslverr_d = access && error;
    prdata_d  = '0;
    if (access && !req_q.write && !error && !win_go) begin
      prdata_d = rdata;
    end else if (win_done) begin
      prdata_d = win_rdata;
    end
  end

  // FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q           <= '0;
      held_q          <= 1'b0;
      ctrl_q          <= 2'b11;
      trig_en_q       <= '0;
      cal_en_q        <= '0;
      holdoff_q       <= HoldoffW'(HoldoffMin);
      cal_m_q         <= MW'(MMax);
      cal_timeout_q   <= TimeoutW'(16);
      bin_shift_q     <= BinShiftW'(6);
      span_min_q      <= SpanW'(400);
      span_max_q      <= SpanW'(720);
      irq_enable_q    <= '0;
      offset_frac_q   <= '0;
      offset_lo_q     <= '0;
      offset_hi_q     <= '0;
      cnt_load_lo_q   <= '0;
      cnt_load_hi_q   <= '0;
      cnt_hi_q        <= '0;
      act_offset_q    <= '0;
      rebase_req_q    <= '0;
      lut_sel_ch_q    <= '0;
      lut_sel_bank_q  <= 1'b0;
      shadow_loaded_q <= '0;
      pready_q        <= 1'b0;
      pslverr_q       <= 1'b0;
      prdata_q        <= '0;
    end else begin
      req_q           <= req_d;
      held_q          <= held_d;
      ctrl_q          <= ctrl_d;
      trig_en_q       <= trig_en_d;
      cal_en_q        <= cal_en_d;
      holdoff_q       <= holdoff_d;
      cal_m_q         <= cal_m_d;
      cal_timeout_q   <= cal_timeout_d;
      bin_shift_q     <= bin_shift_d;
      span_min_q      <= span_min_d;
      span_max_q      <= span_max_d;
      irq_enable_q    <= irq_enable_d;
      offset_frac_q   <= offset_frac_d;
      offset_lo_q     <= offset_lo_d;
      offset_hi_q     <= offset_hi_d;
      cnt_load_lo_q   <= cnt_load_lo_d;
      cnt_load_hi_q   <= cnt_load_hi_d;
      cnt_hi_q        <= cnt_hi_d;
      act_offset_q    <= act_offset_d;
      rebase_req_q    <= rebase_req_d;
      lut_sel_ch_q    <= lut_sel_ch_d;
      lut_sel_bank_q  <= lut_sel_bank_d;
      shadow_loaded_q <= load_cmd_o;
      pready_q        <= pready_d;
      pslverr_q       <= pslverr_d;
      prdata_q        <= prdata_d;
    end
  end

  // OUTPUTS
  assign prdata_o        = prdata_q;
  assign pready_o        = pready_q;
  assign pslverr_o       = pslverr_q;
  assign trig_en_o       = trig_en_q;
  assign cal_en_o        = cal_en_q;
  assign holdoff_o       = holdoff_q;
  assign drift_en_o      = ctrl_q[0];
  assign auto_swap_o     = ctrl_q[1];
  assign cal_m_o         = cal_m_q;
  assign bin_shift_o     = bin_shift_q;
  assign cal_timeout_o   = cal_timeout_q;
  assign span_min_o      = span_min_q;
  assign span_max_o      = span_max_q;
  assign shadow_loaded_o = shadow_loaded_q;
  assign rebase_req_o    = rebase_req_q;

  // ASSERTIONS
  logic win_bank_active;

  always_comb begin
    win_bank_active = 1'b0;
    for (int unsigned c = 0; c < NumCh; c++) begin
      if (win_req_o.ch == ch_t'(c)) begin
        win_bank_active = win_req_o.bank == active_bank_i[c];
      end
    end
  end

  `CTDC_ASSERT(ReadyInAccess_A, pready_o |-> psel_i && penable_i)
  `CTDC_ASSERT(SlverrWithReady_A, pslverr_o |-> pready_o)
  `CTDC_ASSERT(SetupThenAccess_A, psel_i && !penable_i |=> psel_i && penable_i)
  `CTDC_ASSERT(AccessHeld_A, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                             ({pwrite_i, paddr_i, pwdata_i, pstrb_i}))
  `CTDC_ASSERT(AccessInAccessPhase_A, access |-> psel_i && penable_i && !pready_o)
  `CTDC_ASSERT(OneWaitState_A, access && !win_go |=> pready_o)
  `CTDC_ASSERT(ReadyOnce_A, pready_o |=> !pready_o)
  `CTDC_ASSERT(LoadHeld_A, (load_cmd_o & ~hold_o) == '0)
  `CTDC_ASSERT(LutHeld_A, hold_lut == (access && is_lut))
  `CTDC_ASSERT(LoadNotChecking_A, (load_cmd_o & check_busy_i) == '0)
  `CTDC_ASSERT(WinWriteShadow_A, win_req_o.valid && win_req_o.write |-> !win_bank_active)
  `CTDC_ASSERT(RebaseHeld_A, rebase_req_q.valid && !rebase_applied_i |=> $stable(rebase_req_q))
  `CTDC_ASSERT(RebaseExpected_A, rebase_applied_i |-> rebase_req_q.valid)
  `CTDC_ASSERT(HoldoffFloor_A, holdoff_q >= HoldoffW'(HoldoffMin))
  `CTDC_ASSERT(CalMRange_A, cal_m_q >= MW'(MMin) && cal_m_q <= MW'(MMax))
  `CTDC_ASSERT(TimeoutNonzero_A, cal_timeout_q != '0)
  `CTDC_ASSERT_KNOWN(ApbKnown_A, {pready_o, pslverr_o})

endmodule
