// APB4 register file of the digital trigger engine.
module ctdc_trig_regs
  import ctdc_trig_pkg::*;
#(
    parameter int unsigned NumCh = 4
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o,

    // SETTINGS AND COMMANDS
    output cfg_t cfg_o,
    output logic apply_o,
    output logic enable_o,
    output logic arm_o,
    output logic force_o,

    // EVENTS
    input accept_status_t status_i,
    input logic           gap_i,
    input trig_rec_t      trig_i
);

  `include "ctdc_assert.svh"

  localparam int unsigned StrbW = ApbDataW / 8;
  localparam int unsigned WordW = ApbAddrW - 2;
  localparam int unsigned ModeW = ClockFallBit + 1;
  localparam int unsigned SourceW = 2 * SrcW;
  localparam int unsigned LevelW = $bits(level_t);
  localparam int unsigned WaitW = $clog2(ApplyReadyCycle);
  localparam logic [WaitW-1:0] WaitLoad = WaitW'(ApplyReadyCycle - 2);
  localparam logic [WaitW-1:0] WaitLast = WaitW'(1);

  localparam logic [ModeW-1:0] ModeMask = ModeW'(
      (32'h3 << ModeLsb) | (32'h3 << EdgeSlopeLsb) | (32'h3 << PolarityLsb) | (32'h3 << CondLsb)
      | (32'h1 << RuntWidthBit) | (32'h3 << ArmingLsb) | (32'h1 << ClockFallBit));

  typedef logic [ApbDataW-1:0] word_data_t;

  typedef struct packed {
    logic                valid;
    logic                write;
    logic [ApbAddrW-1:0] addr;
    word_data_t          wdata;
    logic [StrbW-1:0]    strb;
  } req_t;

  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelConfig,
    SelCtrl,
    SelCmd,
    SelApply,
    SelStatus,
    SelIrqStatus,
    SelIrqEnable,
    SelMode,
    SelSource,
    SelLevelA,
    SelLevelB,
    SelLevelC,
    SelWidthLo,
    SelWidthHi,
    SelHoldoff,
    SelAutoTimeout,
    SelPatternLo,
    SelPatternHi,
    SelMaskLo,
    SelMaskHi,
    SelTrigCount,
    SelForcedCount,
    SelGapCount,
    SelLastTs0,
    SelLastTs1,
    SelLastTs2,
    SelLastInfo,
    SelLastWidth
  } sel_e;

  // Staging registers as written, reserved codes included
  typedef struct packed {
    logic [ModeW-1:0]   mode;
    logic [SourceW-1:0] source;        // {CLOCK, PRIMARY}
    level_t             level_a;
    level_t             level_b;
    level_t             level_c;
    width_t             width_lo;
    width_t             width_hi;
    holdoff_t           holdoff;
    auto_t              auto_timeout;
    pattern_t           pattern;
    pattern_t           mask;
  } stage_t;

  localparam stage_t StageReset = '{
      mode: '0,
      source: '0,
      level_a: CfgReset.level_a,
      level_b: CfgReset.level_b,
      level_c: CfgReset.level_c,
      width_lo: CfgReset.width_lo,
      width_hi: CfgReset.width_hi,
      holdoff: CfgReset.holdoff,
      auto_timeout: CfgReset.auto_timeout,
      pattern: CfgReset.pattern,
      mask: CfgReset.mask
  };

  function automatic sel_e decode(logic [WordW-1:0] word);
    sel_e sel;
    case (word)
      RegId[ApbAddrW-1:2]:          sel = SelId;
      RegConfig[ApbAddrW-1:2]:      sel = SelConfig;
      RegCtrl[ApbAddrW-1:2]:        sel = SelCtrl;
      RegCmd[ApbAddrW-1:2]:         sel = SelCmd;
      RegApply[ApbAddrW-1:2]:       sel = SelApply;
      RegStatus[ApbAddrW-1:2]:      sel = SelStatus;
      RegIrqStatus[ApbAddrW-1:2]:   sel = SelIrqStatus;
      RegIrqEnable[ApbAddrW-1:2]:   sel = SelIrqEnable;
      RegMode[ApbAddrW-1:2]:        sel = SelMode;
      RegSource[ApbAddrW-1:2]:      sel = SelSource;
      RegLevelA[ApbAddrW-1:2]:      sel = SelLevelA;
      RegLevelB[ApbAddrW-1:2]:      sel = SelLevelB;
      RegLevelC[ApbAddrW-1:2]:      sel = SelLevelC;
      RegWidthLo[ApbAddrW-1:2]:     sel = SelWidthLo;
      RegWidthHi[ApbAddrW-1:2]:     sel = SelWidthHi;
      RegHoldoff[ApbAddrW-1:2]:     sel = SelHoldoff;
      RegAutoTimeout[ApbAddrW-1:2]: sel = SelAutoTimeout;
      RegPatternLo[ApbAddrW-1:2]:   sel = SelPatternLo;
      RegPatternHi[ApbAddrW-1:2]:   sel = SelPatternHi;
      RegMaskLo[ApbAddrW-1:2]:      sel = SelMaskLo;
      RegMaskHi[ApbAddrW-1:2]:      sel = SelMaskHi;
      RegTrigCount[ApbAddrW-1:2]:   sel = SelTrigCount;
      RegForcedCount[ApbAddrW-1:2]: sel = SelForcedCount;
      RegGapCount[ApbAddrW-1:2]:    sel = SelGapCount;
      RegLastTs0[ApbAddrW-1:2]:     sel = SelLastTs0;
      RegLastTs1[ApbAddrW-1:2]:     sel = SelLastTs1;
      RegLastTs2[ApbAddrW-1:2]:     sel = SelLastTs2;
      RegLastInfo[ApbAddrW-1:2]:    sel = SelLastInfo;
      RegLastWidth[ApbAddrW-1:2]:   sel = SelLastWidth;
      default:                      sel = SelNone;
    endcase
    return sel;
  endfunction

  // Active set of a consistent staged set, HOLDOFF raised to its floor
  function automatic cfg_t to_active(stage_t stage);
    cfg_t cfg;
    cfg.mode = mode_e'(stage.mode[ModeLsb+:2]);
    cfg.edge_slope = slope_e'(stage.mode[EdgeSlopeLsb+:2]);
    cfg.polarity = slope_e'(stage.mode[PolarityLsb+:2]);
    cfg.cond = cond_e'(stage.mode[CondLsb+:2]);
    cfg.runt_width = stage.mode[RuntWidthBit];
    cfg.arming = arm_e'(stage.mode[ArmingLsb+:2]);
    cfg.clock_fall = stage.mode[ClockFallBit];
    cfg.primary = stage.source[SrcW-1:0];
    cfg.clock_src = stage.source[SourceW-1:SrcW];
    cfg.level_a = stage.level_a;
    cfg.level_b = stage.level_b;
    cfg.level_c = stage.level_c;
    cfg.width_lo = stage.width_lo;
    cfg.width_hi = stage.width_hi;
    cfg.holdoff = stage.holdoff < holdoff_t'(HoldoffMin) ? holdoff_t'(HoldoffMin) : stage.holdoff;
    cfg.auto_timeout = stage.auto_timeout;
    cfg.pattern = stage.pattern;
    cfg.mask = stage.mask;
    return cfg;
  endfunction

  // MODE and SOURCE reset to zero, which decodes to the reset modes and sources.
  if (to_active(StageReset) != CfgReset) begin : gen_bad_reset
    $error("staging reset values do not decode to the active set's reset values");
  end

  // APB ACCESS REGISTER
  // The setup phase is registered and decoded in the first access cycle. A master whose setup
  // phase fell in reset waits in its access phase, so an access phase with nothing in flight
  // also starts an access.
  req_t req_d, req_q;
  logic access;
  logic in_flight;
  logic held_d, held_q;
  logic pready_d, pready_q;
  logic [WaitW-1:0] wait_d, wait_q;  // cycles left before an accepted APPLY is answered

  assign in_flight = access || held_q || pready_q;
  assign req_d.valid = psel_i && (!penable_i || !in_flight);
  assign req_d.write = pwrite_i;
  assign req_d.addr = paddr_i;
  assign req_d.wdata = pwdata_i;
  assign req_d.strb = pstrb_i;

  assign access = req_q.valid;

  // DECODE
  sel_e sel;
  word_data_t wmask;
  word_data_t cmd;  // write data with strobed-off bytes as zero

  assign sel = decode(req_q.addr[ApbAddrW-1:2]);

  always_comb begin
    for (int unsigned b = 0; b < StrbW; b++) begin
      wmask[8*b+:8] = {8{req_q.strb[b]}};
    end
  end

  assign cmd = req_q.wdata & wmask;

  // REGISTERS
  stage_t stage_d, stage_q;
  cfg_t cfg_d, cfg_q;
  logic enable_d, enable_q;
  logic [IrqW-1:0] irq_enable_d, irq_enable_q;
  logic apply_d, apply_q;
  logic arm_d, arm_q;
  logic force_d, force_q;

  // CONSISTENCY
  logic bad_hyst;
  logic bad_runt;
  logic bad_width;
  logic bad_source;
  logic bad_code;
  logic consistent;

  assign bad_hyst = stage_q.level_a.hyst > stage_q.level_a.thresh
      || stage_q.level_b.hyst > stage_q.level_b.thresh
      || stage_q.level_c.hyst > stage_q.level_c.thresh;
  assign bad_runt = stage_q.mode[ModeLsb+:2] == ModeRunt
      && stage_q.level_a.thresh - stage_q.level_a.hyst <= stage_q.level_b.thresh;
  assign bad_width = stage_q.width_lo > stage_q.width_hi;
  assign bad_source = 32'(stage_q.source[SrcW-1:0]) >= NumCh
      || 32'(stage_q.source[SourceW-1:SrcW]) >= NumCh;
  assign bad_code = stage_q.mode[EdgeSlopeLsb+:2] == 2'd3 || stage_q.mode[PolarityLsb+:2] == 2'd3
      || stage_q.mode[ArmingLsb+:2] == 2'd3;
  assign consistent = !(bad_hyst || bad_runt || bad_width || bad_source || bad_code);

  // ACCESS CHECKS
  logic is_ro;
  logic apply_req;
  logic refused;
  logic error;
  logic wr_ok;

  assign is_ro = sel inside {SelId, SelConfig, SelLastTs0, SelLastTs1, SelLastTs2, SelLastInfo,
                             SelLastWidth};
  assign apply_req = access && req_q.write && sel == SelApply && cmd[0];
  assign refused = apply_req && !consistent;
  assign error = access && (sel == SelNone || (req_q.write && is_ro) || refused);
  assign wr_ok = access && req_q.write && !error;

  // STAGING WRITES
  word_data_t old_word;
  word_data_t merged;

  always_comb begin
    case (sel)
      SelCtrl:        old_word = word_data_t'(enable_q);
      SelIrqEnable:   old_word = word_data_t'(irq_enable_q);
      SelMode:        old_word = word_data_t'(stage_q.mode);
      SelSource:      old_word = word_data_t'(stage_q.source);
      SelLevelA:      old_word = word_data_t'(stage_q.level_a);
      SelLevelB:      old_word = word_data_t'(stage_q.level_b);
      SelLevelC:      old_word = word_data_t'(stage_q.level_c);
      SelWidthLo:     old_word = word_data_t'(stage_q.width_lo);
      SelWidthHi:     old_word = word_data_t'(stage_q.width_hi);
      SelHoldoff:     old_word = stage_q.holdoff;
      SelAutoTimeout: old_word = stage_q.auto_timeout;
      SelPatternLo:   old_word = stage_q.pattern[ApbDataW-1:0];
      SelPatternHi:   old_word = stage_q.pattern[PatW-1:ApbDataW];
      SelMaskLo:      old_word = stage_q.mask[ApbDataW-1:0];
      SelMaskHi:      old_word = stage_q.mask[PatW-1:ApbDataW];
      default:        old_word = '0;
    endcase
  end

  assign merged = (old_word & ~wmask) | (req_q.wdata & wmask);

  always_comb begin
    stage_d      = stage_q;
    enable_d     = enable_q;
    irq_enable_d = irq_enable_q;
    if (wr_ok) begin
      case (sel)
        SelCtrl:        enable_d = merged[0];
        SelIrqEnable:   irq_enable_d = merged[IrqW-1:0];
        SelMode:        stage_d.mode = merged[ModeW-1:0] & ModeMask;
        SelSource:      stage_d.source = merged[SourceW-1:0];
        SelLevelA:      stage_d.level_a = merged[LevelW-1:0];
        SelLevelB:      stage_d.level_b = merged[LevelW-1:0];
        SelLevelC:      stage_d.level_c = merged[LevelW-1:0];
        SelWidthLo:     stage_d.width_lo = merged[WidthW-1:0];
        SelWidthHi:     stage_d.width_hi = merged[WidthW-1:0];
        SelHoldoff:     stage_d.holdoff = merged;
        SelAutoTimeout: stage_d.auto_timeout = merged;
        SelPatternLo:   stage_d.pattern[ApbDataW-1:0] = merged;
        SelPatternHi:   stage_d.pattern[PatW-1:ApbDataW] = merged;
        SelMaskLo:      stage_d.mask[ApbDataW-1:0] = merged;
        SelMaskHi:      stage_d.mask[PatW-1:ApbDataW] = merged;
        default:        ;
      endcase
    end
  end

  // APPLY AND COMMANDS
  // The active set loads at the edge that ends the access cycle and the mark goes out in the
  // next cycle. PREADY waits until the accept unit has judged the marked word.
  logic apply_ok;

  assign apply_ok = apply_req && consistent;

  always_comb begin
    cfg_d   = apply_ok ? to_active(stage_q) : cfg_q;
    apply_d = apply_ok;
    arm_d   = wr_ok && sel == SelCmd && cmd[CmdArm];
    force_d = wr_ok && sel == SelCmd && cmd[CmdForce];

    wait_d  = wait_q;
    if (apply_ok) begin
      wait_d = WaitLoad;
    end else if (wait_q != '0) begin
      wait_d = wait_q - 1'b1;
    end
  end

  // COUNTERS, LAST RECORD AND INTERRUPTS
  logic [IrqW-1:0] irq_status;
  logic cfg_err;
  logic [CountW-1:0] trig_count;
  logic [CountW-1:0] forced_count;
  logic [CountW-1:0] gap_count;
  word_data_t last_ts0;
  word_data_t last_ts1;
  word_data_t last_ts2;
  word_data_t last_info;
  word_data_t last_width;

  ctdc_trig_regs_stat u_stat (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .irq_clear_bits_i(cmd[IrqW-1:0]),
      .clear_irq_i     (wr_ok && sel == SelIrqStatus),
      .clear_cfg_err_i (wr_ok && sel == SelStatus && cmd[StatCfgErr]),
      .clear_trig_i    (wr_ok && sel == SelTrigCount),
      .clear_forced_i  (wr_ok && sel == SelForcedCount),
      .clear_gap_i     (wr_ok && sel == SelGapCount),
      .snap_i          (access && !req_q.write && sel == SelLastTs0),
      .refused_i       (refused),
      .irq_enable_i    (irq_enable_q),
      .status_i        (status_i),
      .gap_i           (gap_i),
      .trig_i          (trig_i),
      .irq_status_o    (irq_status),
      .irq_o           (irq_o),
      .cfg_err_o       (cfg_err),
      .trig_count_o    (trig_count),
      .forced_count_o  (forced_count),
      .gap_count_o     (gap_count),
      .last_ts0_o      (last_ts0),
      .last_ts1_o      (last_ts1),
      .last_ts2_o      (last_ts2),
      .last_info_o     (last_info),
      .last_width_o    (last_width)
  );

  // READ DATA
  word_data_t rdata;
  word_data_t status_word;

  always_comb begin
    status_word = '0;
    status_word[StatEnabled] = enable_q;
    status_word[StatArmed] = status_i.armed;
    status_word[StatHoldoff] = status_i.holdoff;
    status_word[StatSingleDone] = status_i.single_done;
    status_word[StatForcePending] = status_i.force_pending;
    status_word[StatCfgErr] = cfg_err;
  end

  always_comb begin
    case (sel)
      SelId:          rdata = TrigId;
      SelConfig:      rdata = {8'd0, 8'(LTrig), 8'(SampleW), 8'(NumCh)};
      SelCtrl:        rdata = word_data_t'(enable_q);
      SelStatus:      rdata = status_word;
      SelIrqStatus:   rdata = word_data_t'(irq_status);
      SelIrqEnable:   rdata = word_data_t'(irq_enable_q);
      SelMode:        rdata = word_data_t'(stage_q.mode);
      SelSource:      rdata = word_data_t'(stage_q.source);
      SelLevelA:      rdata = word_data_t'(stage_q.level_a);
      SelLevelB:      rdata = word_data_t'(stage_q.level_b);
      SelLevelC:      rdata = word_data_t'(stage_q.level_c);
      SelWidthLo:     rdata = word_data_t'(stage_q.width_lo);
      SelWidthHi:     rdata = word_data_t'(stage_q.width_hi);
      SelHoldoff:     rdata = stage_q.holdoff;
      SelAutoTimeout: rdata = stage_q.auto_timeout;
      SelPatternLo:   rdata = stage_q.pattern[ApbDataW-1:0];
      SelPatternHi:   rdata = stage_q.pattern[PatW-1:ApbDataW];
      SelMaskLo:      rdata = stage_q.mask[ApbDataW-1:0];
      SelMaskHi:      rdata = stage_q.mask[PatW-1:ApbDataW];
      SelTrigCount:   rdata = trig_count;
      SelForcedCount: rdata = forced_count;
      SelGapCount:    rdata = gap_count;
      SelLastTs0:     rdata = last_ts0;
      SelLastTs1:     rdata = last_ts1;
      SelLastTs2:     rdata = last_ts2;
      SelLastInfo:    rdata = last_info;
      SelLastWidth:   rdata = last_width;
      default:        rdata = '0;
    endcase
  end

  // APB RESPONSE
  logic pslverr_d, pslverr_q;
  word_data_t prdata_d, prdata_q;

  always_comb begin
    pready_d  = (access && !apply_ok) || wait_q == WaitLast;
    held_d    = (held_q || access) && !pready_d;
    pslverr_d = error;
    prdata_d  = (access && !req_q.write && !error) ? rdata : '0;
  end

  // FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q        <= '0;
      held_q       <= 1'b0;
      wait_q       <= '0;
      stage_q      <= StageReset;
      cfg_q        <= CfgReset;
      enable_q     <= 1'b0;
      irq_enable_q <= '0;
      apply_q      <= 1'b0;
      arm_q        <= 1'b0;
      force_q      <= 1'b0;
      pready_q     <= 1'b0;
      pslverr_q    <= 1'b0;
      prdata_q     <= '0;
    end else begin
      req_q        <= req_d;
      held_q       <= held_d;
      wait_q       <= wait_d;
      stage_q      <= stage_d;
      cfg_q        <= cfg_d;
      enable_q     <= enable_d;
      irq_enable_q <= irq_enable_d;
      apply_q      <= apply_d;
      arm_q        <= arm_d;
      force_q      <= force_d;
      pready_q     <= pready_d;
      pslverr_q    <= pslverr_d;
      prdata_q     <= prdata_d;
    end
  end

  // OUTPUTS
  assign prdata_o  = prdata_q;
  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign cfg_o     = cfg_q;
  assign apply_o   = apply_q;
  assign enable_o  = enable_q;
  assign arm_o     = arm_q;
  assign force_o   = force_q;

  // ASSERTIONS
`ifdef CTDC_ASSERTIONS_ON
  // Cycles since the last APPLY mark, saturating, kept apart from the wait counter.
  logic [WaitW:0] since_apply_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_apply_q <= '1;
    end else if (apply_o) begin
      since_apply_q <= '0;
    end else if (since_apply_q != '1) begin
      since_apply_q <= since_apply_q + 1'b1;
    end
  end

  `CTDC_ASSERT(ApplyReadyCycle_A, apply_o |-> ##(ApplyReadyCycle-2) pready_o)
  `CTDC_ASSERT(ApplySpacing_A, apply_o |-> since_apply_q >= (WaitW + 1)'(ApplyReadyCycle))
`endif

  `CTDC_ASSERT(ReadyInAccess_A, pready_o |-> psel_i && penable_i)
  `CTDC_ASSERT(ReadyOnce_A, pready_o |=> !pready_o)
  `CTDC_ASSERT(SlverrWithReady_A, pslverr_o |-> pready_o)
  `CTDC_ASSERT(ErrorDataZero_A, pslverr_o |-> prdata_o == '0)
  `CTDC_ASSERT(AccessInAccessPhase_A, access |-> psel_i && penable_i && !pready_o)
  `CTDC_ASSERT(ApplyConsistent_A, apply_o |-> $past(consistent) && cfg_o == to_active(stage_q))
  `CTDC_ASSERT(ApplyOnlyWhileHeld_A, apply_o |-> held_q && wait_q == WaitLoad)
  `CTDC_ASSERT(NoApplyWhileWaiting_A, wait_q != '0 |-> !apply_ok)
  `CTDC_ASSERT(CfgAtApply_A, cfg_o != $past(cfg_o) |-> apply_o)
  `CTDC_ASSERT(HoldoffFloor_A, cfg_o.holdoff >= holdoff_t'(HoldoffMin))
  `CTDC_ASSERT(CommandPulse_A, arm_o || force_o || apply_o |=> !(arm_o || force_o || apply_o))
  `CTDC_ASSERT_KNOWN(ApbKnown_A, {pready_o, pslverr_o, prdata_o, irq_o})
  `CTDC_ASSERT_KNOWN(ControlKnown_A, {cfg_o, apply_o, enable_o, arm_o, force_o})

  `CTDC_COVER(RefusedHyst_C, refused && bad_hyst)
  `CTDC_COVER(RefusedRunt_C, refused && bad_runt && !bad_hyst)
  `CTDC_COVER(RefusedWidth_C, refused && bad_width)
  `CTDC_COVER(RefusedSource_C, refused && bad_source)
  `CTDC_COVER(RefusedCode_C, refused && bad_code)
  `CTDC_COVER(AcceptedApply_C, apply_ok)
  `CTDC_COVER(PlainApplyWrite_C, access && req_q.write && sel == SelApply && !cmd[0])
  `CTDC_COVER(ArmAndForce_C, arm_o && force_o)
  `CTDC_COVER(LateSetup_C, access && $past(psel_i && penable_i && !in_flight))

endmodule
