// APB4 register file of the acquisition decimator.
module ctdc_dec_regs
  import ctdc_dec_pkg::*;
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
    // The byte offset and the protection bits are ignored.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [           2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // SETTINGS
    output logic enable_o,
    output dec_t dec_o,

    // EVENTS AND STATE
    input  logic       building_i,
    input  dec_event_t event_i,
    output logic       irq_o
);

  `include "ctdc_assert.svh"

  localparam int unsigned StrbW = ApbDataW / 8;
  localparam int unsigned WordAddrW = ApbAddrW - 2;
  localparam int unsigned NumCounts = 4;
  localparam int unsigned StepW = $clog2(MaxTdc + 2);  // lanes and the record of one cycle

  // Counter order, which is also the order of the register map
  localparam int unsigned CntWord = 0;
  localparam int unsigned CntDiscard = 1;
  localparam int unsigned CntDrop = 2;
  localparam int unsigned CntTrig = 3;

  typedef logic [ApbDataW-1:0] word_data_t;
  typedef logic [WordAddrW-1:0] word_addr_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [StepW-1:0] step_t;

  typedef struct packed {
    logic             valid;
    logic             write;
    word_addr_t       addr;
    word_data_t       wdata;
    logic [StrbW-1:0] strb;
  } req_t;

  // The counters keep the order of the register map.
  typedef enum logic [3:0] {
    SelNone,
    SelId,
    SelConfig,
    SelCtrl,
    SelStatus,
    SelIrqStatus,
    SelIrqEnable,
    SelMode,
    SelK,
    SelWordCount,
    SelDiscardCount,
    SelDropCount,
    SelTrigCount
  } sel_e;

  function automatic sel_e decode(word_addr_t word);
    sel_e result;
    case (word)
      RegId[ApbAddrW-1:2]:           result = SelId;
      RegConfig[ApbAddrW-1:2]:       result = SelConfig;
      RegCtrl[ApbAddrW-1:2]:         result = SelCtrl;
      RegStatus[ApbAddrW-1:2]:       result = SelStatus;
      RegIrqStatus[ApbAddrW-1:2]:    result = SelIrqStatus;
      RegIrqEnable[ApbAddrW-1:2]:    result = SelIrqEnable;
      RegMode[ApbAddrW-1:2]:         result = SelMode;
      RegK[ApbAddrW-1:2]:            result = SelK;
      RegWordCount[ApbAddrW-1:2]:    result = SelWordCount;
      RegDiscardCount[ApbAddrW-1:2]: result = SelDiscardCount;
      RegDropCount[ApbAddrW-1:2]:    result = SelDropCount;
      RegTrigCount[ApbAddrW-1:2]:    result = SelTrigCount;
      default:                       result = SelNone;
    endcase
    return result;
  endfunction

  function automatic count_t count_up(count_t base, step_t inc);
    logic [CountW:0] sum;
    sum = {1'b0, base} + (CountW + 1)'(inc);
    return sum[CountW] ? '1 : sum[CountW-1:0];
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
  assign req_d.addr  = paddr_i[ApbAddrW-1:2];
  assign req_d.wdata = pwdata_i;
  assign req_d.strb  = pstrb_i;

  assign access      = req_q.valid;

  // DECODE
  sel_e sel;
  logic is_count;
  logic [$clog2(NumCounts)-1:0] count_idx;
  word_data_t wmask;
  word_data_t cmd;  // write data with strobed-off bytes as zero

  assign sel       = decode(req_q.addr);
  assign is_count  = sel inside {[SelWordCount : SelTrigCount]};
  assign count_idx = $clog2(NumCounts)'(sel - SelWordCount);

  always_comb begin
    for (int unsigned b = 0; b < StrbW; b++) begin
      wmask[8*b+:8] = {8{req_q.strb[b]}};
    end
  end

  assign cmd = req_q.wdata & wmask;

  // REGISTERS
  logic enable_d, enable_q;
  dec_t dec_d, dec_q;
  logic [IrqW-1:0] irq_enable_d, irq_enable_q;

  // ACCESS CHECKS
  // The settings are checked as held in cycle n + 1, when a CTRL write sets ENABLE.
  word_data_t old_word;
  word_data_t merged;
  logic is_ro;
  logic is_setting;
  logic setting_refused;
  logic enable_rise;
  logic enable_refused;
  logic error;
  logic wr_ok;

  always_comb begin
    case (sel)
      SelCtrl:      old_word = word_data_t'(enable_q);
      SelIrqEnable: old_word = word_data_t'(irq_enable_q);
      SelMode:      old_word = word_data_t'(dec_q.mode);
      SelK:         old_word = word_data_t'(dec_q.k);
      default:      old_word = '0;
    endcase
  end

  assign merged = (old_word & ~wmask) | (req_q.wdata & wmask);

  assign is_ro = sel inside {SelId, SelConfig};
  assign is_setting = sel inside {SelMode, SelK};
  assign setting_refused = access && req_q.write && is_setting && enable_q;
  assign enable_rise = access && req_q.write && sel == SelCtrl && merged[CtrlEnable] && !enable_q;
  assign enable_refused = enable_rise && !dec_valid(dec_q);
  assign error           = access && (sel == SelNone || (req_q.write && is_ro) || setting_refused
      || enable_refused);
  assign wr_ok = access && req_q.write && !error;

  // WRITES
  always_comb begin
    enable_d     = enable_q;
    dec_d        = dec_q;
    irq_enable_d = irq_enable_q;
    if (wr_ok) begin
      case (sel)
        SelCtrl:      enable_d = merged[CtrlEnable];
        SelIrqEnable: irq_enable_d = merged[IrqW-1:0];
        SelMode:      dec_d.mode = dec_mode_e'(merged[ModeW-1:0]);
        SelK:         dec_d.k = merged[KW-1:0];
        default:      ;
      endcase
    end
  end

  // EVENT REGISTER
  // The events come from the ends of the word and trigger pipelines, so they are registered once
  // here. An event of cycle e counts at the edge that ends e + 1, which a counter write in that
  // cycle does not undo.
  dec_event_t event_q;

  // COUNTERS
  // A write clears a counter, and an increment in the same cycle still counts.
  logic [NumCounts-1:0] clear_count;
  step_t [NumCounts-1:0] step;
  count_t [NumCounts-1:0] count_d, count_q;

  assign clear_count = (wr_ok && is_count) ? NumCounts'(1) << count_idx : '0;

  always_comb begin
    step             = '0;
    step[CntWord]    = step_t'(event_q.word);
    step[CntDiscard] = step_t'(event_q.discard);
    step[CntDrop]    = step_t'(event_q.drop);
    step[CntTrig]    = event_q.trigs;
    for (int unsigned c = 0; c < NumCounts; c++) begin
      count_d[c] = count_up(clear_count[c] ? '0 : count_q[c], step[c]);
    end
  end

  // INTERRUPTS
  // A hardware set wins over a W1C in the same cycle.
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_status_d, irq_status_q;
  logic cfg_err_d, cfg_err_q;
  logic irq_d, irq_q;

  always_comb begin
    irq_set             = '0;
    irq_set[IrqDiscard] = event_q.discard || event_q.drop;
    irq_set[IrqError]   = enable_refused;

    irq_status_d        = irq_status_q;
    if (wr_ok && sel == SelIrqStatus) begin
      irq_status_d = irq_status_q & ~cmd[IrqW-1:0];
    end
    irq_status_d = irq_status_d | irq_set;

    cfg_err_d    = (cfg_err_q && !(wr_ok && sel == SelStatus && cmd[StatCfgErr])) || enable_refused;
    irq_d        = |(irq_status_q & irq_enable_q);
  end

  // READ DATA
  word_data_t rdata;
  word_data_t status_word;
  word_data_t config_word;

  always_comb begin
    status_word               = '0;
    status_word[StatEnabled]  = enable_q;
    status_word[StatBuilding] = building_i;
    status_word[StatCfgErr]   = cfg_err_q;
    config_word               = {16'd0, 8'(NumTdc), 8'(NumCh)};
  end

  always_comb begin
    case (sel)
      SelId:        rdata = DecId;
      SelConfig:    rdata = config_word;
      SelCtrl:      rdata = word_data_t'(enable_q);
      SelStatus:    rdata = status_word;
      SelIrqStatus: rdata = word_data_t'(irq_status_q);
      SelIrqEnable: rdata = word_data_t'(irq_enable_q);
      SelMode:      rdata = word_data_t'(dec_q.mode);
      SelK:         rdata = word_data_t'(dec_q.k);
      default:      rdata = is_count ? count_q[count_idx] : '0;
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
      enable_q     <= 1'b0;
      dec_q        <= '0;
      irq_enable_q <= '0;
      pready_q     <= 1'b0;
      pslverr_q    <= 1'b0;
      prdata_q     <= '0;
      event_q      <= '0;
      count_q      <= '0;
      irq_status_q <= '0;
      cfg_err_q    <= 1'b0;
      irq_q        <= 1'b0;
    end else begin
      req_q        <= req_d;
      enable_q     <= enable_d;
      dec_q        <= dec_d;
      irq_enable_q <= irq_enable_d;
      pready_q     <= pready_d;
      pslverr_q    <= pslverr_d;
      prdata_q     <= prdata_d;
      event_q      <= event_i;
      count_q      <= count_d;
      irq_status_q <= irq_status_d;
      cfg_err_q    <= cfg_err_d;
      irq_q        <= irq_d;
    end
  end

  // OUTPUTS
  assign prdata_o  = prdata_q;
  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign enable_o  = enable_q;
  assign dec_o     = dec_q;
  assign irq_o     = irq_q;

  // ASSERTIONS
  `CTDC_ASSERT(ReadyInAccess_A, pready_o |-> psel_i && penable_i)
  `CTDC_ASSERT(ReadyOnce_A, pready_o |=> !pready_o)
  `CTDC_ASSERT(SlverrWithReady_A, pslverr_o |-> pready_o)
  `CTDC_ASSERT(ErrorDataZero_A, pslverr_o |-> prdata_o == '0)
  `CTDC_ASSERT(AccessInAccessPhase_A, access |-> psel_i && penable_i && !pready_o)
  `CTDC_ASSERT(SettingsHeldWhileEnabled_A, enable_o |=> $stable(dec_o))
  `CTDC_ASSERT(EnabledConsistent_A, enable_o |-> dec_valid(dec_o))
  `CTDC_ASSERT(EnableRiseChecked_A, enable_o && !$past(enable_o) |-> $past(dec_valid(dec_o)))
  `CTDC_ASSERT(RefusalIsError_A, enable_refused || setting_refused |-> error && !wr_ok)
  for (genvar c = 0; c < NumCounts; c++) begin : gen_count_checks
    `CTDC_ASSERT(CountNoWrap_A, count_q[c] == '1 && !clear_count[c] |=> count_q[c] == '1)
    `CTDC_ASSERT(CountSteps_A,
                 !clear_count[c] && count_q[c] != '1 |=> count_q[c] - $past(
                     count_q[c]
                 ) <= count_t'(MaxTdc + 1))
    `CTDC_ASSERT(ClearKeepsStep_A, clear_count[c] |=> count_q[c] == count_t'($past(step[c])))
  end

  `CTDC_ASSERT(TrigStepRange_A, event_q.trigs <= step_t'(MaxTdc + 1))
  `CTDC_ASSERT(IrqSetWins_A, irq_set != '0 |=> (irq_status_q & $past(irq_set)) == $past(irq_set))
  `CTDC_ASSERT(CfgErrWithRefusal_A, enable_refused |=> cfg_err_q && irq_status_q[IrqError])
  `CTDC_ASSERT_KNOWN(ApbKnown_A, {pready_o, pslverr_o, prdata_o, irq_o})
  `CTDC_ASSERT_KNOWN(ControlKnown_A, {enable_o, dec_o})
  `CTDC_ASSERT_KNOWN(StatKnown_A, {count_q, irq_status_q, cfg_err_q})

  `CTDC_COVER(RefusedEnableReserved_C, enable_refused && dec_q.mode == DecReserved)
  `CTDC_COVER(RefusedEnableK_C, enable_refused && dec_q.k > k_t'(KMax))
  `CTDC_COVER(RefusedEnablePeak_C, enable_refused && dec_q.mode == DecPeak && dec_q.k == '0)
  `CTDC_COVER(RefusedSetting_C, setting_refused)
  `CTDC_COVER(EnableRise_C, wr_ok && enable_rise)
  `CTDC_COVER(IrqClearMeetsSet_C, wr_ok && sel == SelIrqStatus && (cmd[IrqW-1:0] & irq_set) != '0)
  `CTDC_COVER(CountClearMeetsStep_C, (clear_count & {NumCounts{event_q.word}}) != '0)
  `CTDC_COVER(DropAndDiscard_C, event_q.drop && event_q.discard)
  `CTDC_COVER(ManyTrigs_C, event_q.trigs > step_t'(1))
  `CTDC_COVER(LateSetup_C, access && $past(psel_i && penable_i && !in_flight))

endmodule
