// Error counters, interrupt status and sticky channel status of the register file.
module ctdc_regs_irq
  import ctdc_pkg::*;
  import ctdc_seq_pkg::*;
#(
    parameter int unsigned NumCh  = 8,
    parameter int unsigned NumEng = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // REGISTER WRITES
    input reg_write_t            wr_i,
    input logic       [NumIrq-1:0] irq_enable_i,

    // EVENTS
    input logic        [ NumCh-1:0] err_age_i,
    input logic        [ NumCh-1:0] err_pend_i,
    input logic        [ NumCh-1:0] cal_stray_i,
    input logic        [NumEng-1:0] hist_excess_i,
    input logic        [     ChW:0] drop_events_i,
    input logic        [NumEng-1:0] hist_abort_i,
    input cal_result_t [NumEng-1:0] cal_result_i,
    input ch_t         [NumEng-1:0] eng_ch_i,
    input logic        [ NumCh-1:0] drift_fault_i,
    input logic        [ NumCh-1:0] swap_i,
    input logic                     rebase_applied_i,
    input logic        [ NumCh-1:0] check_fail_i,

    // REGISTER VALUES
    output logic    [    NumIrq-1:0] irq_status_o,
    output logic                   irq_o,
    output logic    [ ErrCntW-1:0] err_age_o,
    output logic    [ ErrCntW-1:0] err_pend_o,
    output logic    [ ErrCntW-1:0] cal_stray_o,
    output logic    [ ErrCntW-1:0] cal_excess_o,
    output logic    [DropCntW-1:0] drop_events_o,
    output sticky_t [   NumCh-1:0] sticky_o,
    output logic    [   NumCh-1:0] load_fail_o
);

  `include "ctdc_assert.svh"

  localparam int unsigned StickyW = $bits(sticky_t);  // CH_STATUS bits 19:15
  localparam int unsigned StickyLsb = 15;
  localparam int unsigned LoadFailBit = 21;

  function automatic logic [ChW:0] popcount(logic [MaxCh-1:0] bits);
    logic [ChW:0] count;
    count = '0;
    for (int unsigned i = 0; i < MaxCh; i++) begin
      count = count + (ChW + 1)'(bits[i]);
    end
    return count;
  endfunction

  function automatic logic [ErrCntW-1:0] err_count(logic [ErrCntW-1:0] base, logic [ChW:0] inc);
    logic [ErrCntW:0] sum;
    sum = {1'b0, base} + (ErrCntW + 1)'(inc);
    return sum[ErrCntW] ? '1 : sum[ErrCntW-1:0];
  endfunction

  // Only some bits of a W1C write are used.
  /* verilator lint_off UNUSEDSIGNAL */
  apb_word_t cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmd = wr_i.data;

  // COUNTERS
  // A write clears a counter and that cycle's increments still count.
  logic [ErrCntW-1:0] err_age_d, err_age_q;
  logic [ErrCntW-1:0] err_pend_d, err_pend_q;
  logic [ErrCntW-1:0] cal_stray_d, cal_stray_q;
  logic [ErrCntW-1:0] cal_excess_d, cal_excess_q;
  logic [DropCntW-1:0] drop_events_d, drop_events_q;
  logic [DropCntW:0] drop_sum;
  logic clear_err_age;
  logic clear_err_pend;
  logic clear_cal_stray;
  logic clear_cal_excess;
  logic clear_drop_events;

  assign clear_err_age = wr_i.valid && wr_i.sel == RegErrAge;
  assign clear_err_pend = wr_i.valid && wr_i.sel == RegErrPend;
  assign clear_cal_stray = wr_i.valid && wr_i.sel == RegCalStray;
  assign clear_cal_excess = wr_i.valid && wr_i.sel == RegCalExcess;
  assign clear_drop_events = wr_i.valid && wr_i.sel == RegDropEvents;

  assign err_age_d = err_count(clear_err_age ? '0 : err_age_q, popcount(MaxCh'(err_age_i)));
  assign err_pend_d = err_count(clear_err_pend ? '0 : err_pend_q, popcount(MaxCh'(err_pend_i)));
  assign cal_stray_d = err_count(clear_cal_stray ? '0 : cal_stray_q, popcount(MaxCh'(cal_stray_i)));
  assign cal_excess_d = err_count(
      clear_cal_excess ? '0 : cal_excess_q, popcount(MaxCh'(hist_excess_i))
  );

  assign drop_sum = {1'b0, clear_drop_events ? '0 : drop_events_q} + (DropCntW + 1)'(drop_events_i);
  assign drop_events_d = drop_sum[DropCntW] ? '1 : drop_sum[DropCntW-1:0];

  // INTERRUPTS
  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_status_d, irq_status_q;
  logic irq_q;

  always_comb begin
    irq_set = '0;
    irq_set[IrqAgeErr] = |err_age_i;
    irq_set[IrqPendErr] = |err_pend_i;
    for (int unsigned e = 0; e < NumEng; e++) begin
      irq_set[IrqCalPass] |= cal_result_i[e].valid && cal_result_i[e].pass;
      irq_set[IrqCalFail] |= cal_result_i[e].valid && !cal_result_i[e].pass;
    end
    irq_set[IrqStarved] = |hist_abort_i;
    irq_set[IrqDrift] = |drift_fault_i;
    irq_set[IrqDrop] = drop_events_i != '0;
    irq_set[IrqSwap] = |swap_i;
    irq_set[IrqRebase] = rebase_applied_i;
    irq_set[IrqLoadFail] = |check_fail_i;

    // A hardware set wins over a clear in the same cycle.
    irq_status_d = irq_status_q;
    if (wr_i.valid && wr_i.sel == RegIrqStatus) begin
      irq_status_d = irq_status_q & ~cmd[NumIrq-1:0];
    end
    irq_status_d = irq_status_d | irq_set;
  end

  // CHANNEL STATUS
  sticky_t [NumCh-1:0] sticky_d, sticky_q;
  logic [NumCh-1:0] load_fail_d, load_fail_q;

  always_comb begin
    for (int unsigned c = 0; c < NumCh; c++) begin
      sticky_t hw_set;

      hw_set = '0;
      for (int unsigned e = 0; e < NumEng; e++) begin
        if (hist_abort_i[e] && eng_ch_i[e] == ch_t'(c)) begin
          hw_set.starved = 1'b1;
        end
        if (cal_result_i[e].valid && !cal_result_i[e].pass && cal_result_i[e].ch == ch_t'(c)) begin
          hw_set.fail_sat |= cal_result_i[e].fail_sat;
          hw_set.fail_span |= cal_result_i[e].fail_span;
          hw_set.fail_total |= cal_result_i[e].fail_total;
        end
      end
      hw_set.drift_fault = drift_fault_i[c];

      sticky_d[c] = sticky_q[c];
      load_fail_d[c] = load_fail_q[c];
      if (wr_i.valid && wr_i.sel == RegChStatus && wr_i.ch == ch_t'(c)) begin
        sticky_d[c] = sticky_q[c] & ~sticky_t'(cmd[StickyLsb+:StickyW]);
        load_fail_d[c] = load_fail_q[c] && !cmd[LoadFailBit];
      end
      sticky_d[c] = sticky_d[c] | hw_set;
      load_fail_d[c] = load_fail_d[c] || check_fail_i[c];
    end
  end

  // FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_age_q     <= '0;
      err_pend_q    <= '0;
      cal_stray_q   <= '0;
      cal_excess_q  <= '0;
      drop_events_q <= '0;
      irq_status_q  <= '0;
      irq_q         <= 1'b0;
      sticky_q      <= '0;
      load_fail_q   <= '0;
    end else begin
      err_age_q     <= err_age_d;
      err_pend_q    <= err_pend_d;
      cal_stray_q   <= cal_stray_d;
      cal_excess_q  <= cal_excess_d;
      drop_events_q <= drop_events_d;
      irq_status_q  <= irq_status_d;
      irq_q         <= |(irq_status_q & irq_enable_i);
      sticky_q      <= sticky_d;
      load_fail_q   <= load_fail_d;
    end
  end

  // OUTPUTS
  assign irq_status_o  = irq_status_q;
  assign irq_o         = irq_q;
  assign err_age_o     = err_age_q;
  assign err_pend_o    = err_pend_q;
  assign cal_stray_o   = cal_stray_q;
  assign cal_excess_o  = cal_excess_q;
  assign drop_events_o = drop_events_q;
  assign sticky_o      = sticky_q;
  assign load_fail_o   = load_fail_q;

  // ASSERTIONS
  `CTDC_ASSERT(IrqSetWins_A, irq_set != '0 |=> (irq_status_q & $past(irq_set)) == $past(irq_set))
  `CTDC_ASSERT_KNOWN(IrqKnown_A, irq_o)
  `CTDC_COVER(IrqSetAndClear_C,
              wr_i.valid && wr_i.sel == RegIrqStatus && (cmd[NumIrq-1:0] & irq_set) != '0)
  `CTDC_COVER(LoadFail_C, check_fail_i != '0)

  for (genvar c = 0; c < NumCh; c++) begin : gen_sticky
    `CTDC_ASSERT(StickySetWins_A, drift_fault_i[c] |=> sticky_q[c].drift_fault)
    `CTDC_ASSERT(LoadFailSetWins_A, check_fail_i[c] |=> load_fail_q[c])
  end

endmodule
