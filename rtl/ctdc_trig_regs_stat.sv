// Counters, last record, snapshot and interrupt status of the trigger engine registers.
module ctdc_trig_regs_stat
  import ctdc_trig_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REGISTER ACCESS
    input logic [IrqW-1:0] irq_clear_bits_i,  // W1C data of IRQ_STATUS, strobed
    input logic            clear_irq_i,
    input logic            clear_cfg_err_i,
    input logic            clear_trig_i,
    input logic            clear_forced_i,
    input logic            clear_gap_i,
    input logic            snap_i,            // LAST_TS0 read in its access cycle
    input logic            refused_i,         // APPLY refused in its access cycle
    input logic [IrqW-1:0] irq_enable_i,

    // EVENTS
    // Only the single trigger raises an interrupt.
    /* verilator lint_off UNUSEDSIGNAL */
    input accept_status_t status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           gap_i,
    input trig_rec_t      trig_i,

    // REGISTER VALUES
    output logic [    IrqW-1:0] irq_status_o,
    output logic                irq_o,
    output logic                cfg_err_o,
    output logic [  CountW-1:0] trig_count_o,
    output logic [  CountW-1:0] forced_count_o,
    output logic [  CountW-1:0] gap_count_o,
    output logic [ApbDataW-1:0] last_ts0_o,
    output logic [ApbDataW-1:0] last_ts1_o,
    output logic [ApbDataW-1:0] last_ts2_o,
    output logic [ApbDataW-1:0] last_info_o,
    output logic [ApbDataW-1:0] last_width_o
);

  `include "ctdc_assert.svh"

  localparam int unsigned TsHiW = ctdc_pkg::TsW - ApbDataW;  // timestamp bits above LAST_TS0

  // Record fields that LAST_TS0 copies into the snapshot
  typedef struct packed {
    logic             left;      // a record has left since reset
    logic [TsHiW-1:0] ts_hi;
    mode_e            mode;
    logic             negative;
    logic             forced;
    width_t           width;
    seq_t             seq;
  } snap_t;

  function automatic logic [CountW-1:0] count_up(logic [CountW-1:0] base, logic inc);
    return (inc && base != '1) ? base + 1'b1 : base;
  endfunction

  // COUNTERS
  // A write clears a counter, and an increment in the same cycle still counts.
  logic [CountW-1:0] trig_count_d, trig_count_q;
  logic [CountW-1:0] forced_count_d, forced_count_q;
  logic [CountW-1:0] gap_count_d, gap_count_q;

  assign trig_count_d = count_up(clear_trig_i ? '0 : trig_count_q, trig_i.valid);
  assign forced_count_d = count_up(
      clear_forced_i ? '0 : forced_count_q, trig_i.valid && trig_i.forced
  );
  assign gap_count_d = count_up(clear_gap_i ? '0 : gap_count_q, gap_i);

  // LAST RECORD AND SNAPSHOT
  logic [ApbDataW-1:0] last_lo_d, last_lo_q;
  snap_t last_d, last_q;
  snap_t snap_d, snap_q;

  always_comb begin
    last_lo_d = last_lo_q;
    last_d    = last_q;
    if (trig_i.valid) begin
      last_lo_d       = trig_i.ts[ApbDataW-1:0];
      last_d.left     = 1'b1;
      last_d.ts_hi    = trig_i.ts[ctdc_pkg::TsW-1:ApbDataW];
      last_d.mode     = trig_i.mode;
      last_d.negative = trig_i.negative;
      last_d.forced   = trig_i.forced;
      last_d.width    = trig_i.width;
      last_d.seq      = trig_i.seq;
    end
    snap_d = snap_i ? last_q : snap_q;
  end

  // INTERRUPTS
  // A hardware set wins over a W1C in the same cycle.
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_status_d, irq_status_q;
  logic cfg_err_d, cfg_err_q;
  logic irq_q;

  always_comb begin
    irq_set = '0;
    irq_set[IrqTrig] = trig_i.valid;
    irq_set[IrqSingleDone] = status_i.single_taken;
    irq_set[IrqGap] = gap_i;
    irq_set[IrqCfgErr] = refused_i;

    irq_status_d = irq_status_q;
    if (clear_irq_i) begin
      irq_status_d = irq_status_q & ~irq_clear_bits_i;
    end
    irq_status_d = irq_status_d | irq_set;

    cfg_err_d = (cfg_err_q && !clear_cfg_err_i) || refused_i;
  end

  // FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_count_q   <= '0;
      forced_count_q <= '0;
      gap_count_q    <= '0;
      last_lo_q      <= '0;
      last_q         <= '0;
      snap_q         <= '0;
      irq_status_q   <= '0;
      cfg_err_q      <= 1'b0;
      irq_q          <= 1'b0;
    end else begin
      trig_count_q   <= trig_count_d;
      forced_count_q <= forced_count_d;
      gap_count_q    <= gap_count_d;
      last_lo_q      <= last_lo_d;
      last_q         <= last_d;
      snap_q         <= snap_d;
      irq_status_q   <= irq_status_d;
      cfg_err_q      <= cfg_err_d;
      irq_q          <= |(irq_status_q & irq_enable_i);
    end
  end

  // OUTPUTS
  assign irq_status_o = irq_status_q;
  assign irq_o = irq_q;
  assign cfg_err_o = cfg_err_q;
  assign trig_count_o = trig_count_q;
  assign forced_count_o = forced_count_q;
  assign gap_count_o = gap_count_q;
  assign last_ts0_o = last_lo_q;
  assign last_ts1_o = snap_q.ts_hi[ApbDataW-1:0];
  assign last_ts2_o = ApbDataW'(snap_q.ts_hi[TsHiW-1:ApbDataW]);
  assign last_info_o = ApbDataW'({
    snap_q.left, snap_q.forced, snap_q.negative, snap_q.mode, snap_q.seq
  });
  assign last_width_o = ApbDataW'(snap_q.width);

  // ASSERTIONS
  `CTDC_ASSERT(TrigCountNoWrap_A, trig_count_q == '1 && !clear_trig_i |=> trig_count_q == '1)
  `CTDC_ASSERT(ForcedCountNoWrap_A,
               forced_count_q == '1 && !clear_forced_i |=> forced_count_q == '1)
  `CTDC_ASSERT(GapCountNoWrap_A, gap_count_q == '1 && !clear_gap_i |=> gap_count_q == '1)
  `CTDC_ASSERT(ForcedWithinTrig_A, trig_i.forced |-> trig_i.valid)
  `CTDC_ASSERT(IrqSetWins_A, irq_set != '0 |=> (irq_status_q & $past(irq_set)) == $past(irq_set))
  `CTDC_ASSERT(CfgErrSetWins_A, refused_i |=> cfg_err_q)
  `CTDC_ASSERT(RecordLeaves_A, trig_i.valid |=> last_q.left && last_lo_q == $past(trig_i.ts[31:0]))
  `CTDC_ASSERT_KNOWN(IrqKnown_A, {irq_o, irq_status_q, cfg_err_q})

  `CTDC_COVER(IrqClearMeetsSet_C, clear_irq_i && (irq_clear_bits_i & irq_set) != '0)
  `CTDC_COVER(TrigClearMeetsCount_C, clear_trig_i && trig_i.valid)
  `CTDC_COVER(ForcedClearMeetsCount_C, clear_forced_i && trig_i.valid && trig_i.forced)
  `CTDC_COVER(GapClearMeetsCount_C, clear_gap_i && gap_i)
  `CTDC_COVER(SnapMeetsRecord_C, snap_i && trig_i.valid)
  `CTDC_COVER(SingleDoneSet_C, irq_set[IrqSingleDone])

endmodule
