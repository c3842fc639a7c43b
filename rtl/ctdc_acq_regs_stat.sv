// Counters, configuration error flag and interrupt status of the acquisition-memory registers.
module ctdc_acq_regs_stat
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumCounts = 10
) (
    input logic clk_i,
    input logic rst_ni,

    // REGISTER ACCESS
    input logic [     IrqW-1:0] irq_clear_bits_i,  // W1C data of IRQ_STATUS, strobed
    input logic                 clear_irq_i,
    input logic                 clear_cfg_err_i,
    input logic [NumCounts-1:0] clear_count_i,  // any write to the counter
    input logic                 refused_i,  // ENABLE refused in its access cycle
    input logic [     IrqW-1:0] irq_enable_i,

    // EVENTS
    input write_event_t write_event_i,
    input logic         done_i,
    input logic         full_i,
    input logic         read_free_i,

    // REGISTER VALUES
    output logic [IrqW-1:0]                irq_status_o,
    output logic                           irq_o,
    output logic                           cfg_err_o,
    output logic [NumCounts-1:0][CountW-1:0] count_o
);

  `include "ctdc_assert.svh"

  // Counter order, which is also the order of the register map
  localparam int unsigned CntTaken = 0;
  localparam int unsigned CntRead = 1;
  localparam int unsigned CntBusy = 2;
  localparam int unsigned CntEarly = 3;
  localparam int unsigned CntLate = 4;
  localparam int unsigned CntRange = 5;
  localparam int unsigned CntFull = 6;
  localparam int unsigned CntOverflow = 7;
  localparam int unsigned CntBroken = 8;
  localparam int unsigned CntAborted = 9;

  if (NumCounts != CntAborted + 1) begin : gen_bad_counts
    $error("the register map has ten counters");
  end

  typedef logic [CountW-1:0] count_t;
  typedef logic [1:0] step_t;  // a broken judgement and an abandoned record can meet

  function automatic count_t count_up(count_t base, step_t inc);
    logic [CountW:0] sum;
    sum = {1'b0, base} + (CountW + 1)'(inc);
    return sum[CountW] ? '1 : sum[CountW-1:0];
  endfunction

  // READ EVENT
  // The free comes straight from the stream handshake, so it is registered once here.
  logic read_free_q;

  // COUNTERS
  // A write clears a counter, and an increment in the same cycle still counts.
  logic judged;
  outcome_e outcome;
  step_t [NumCounts-1:0] step;

  assign judged  = write_event_i.judged;
  assign outcome = write_event_i.outcome;

  count_t [NumCounts-1:0] count_d, count_q;

  always_comb begin
    step              = '0;
    step[CntTaken]    = step_t'(write_event_i.closed);
    step[CntRead]     = step_t'(read_free_q);
    step[CntBusy]     = step_t'(judged && outcome == OutBusy);
    step[CntEarly]    = step_t'(judged && outcome == OutEarly);
    step[CntLate]     = step_t'(judged && outcome == OutLate);
    step[CntRange]    = step_t'(judged && outcome == OutRange);
    step[CntFull]     = step_t'(judged && outcome == OutFull);
    step[CntOverflow] = step_t'(judged && outcome == OutOverflow);
    step[CntBroken]   = step_t'(judged && outcome == OutBroken)
        + step_t'(write_event_i.abandoned);
    step[CntAborted]  = step_t'(write_event_i.aborted);
    for (int unsigned c = 0; c < NumCounts; c++) begin
      count_d[c] = count_up(clear_count_i[c] ? '0 : count_q[c], step[c]);
    end
  end

  // INTERRUPTS
  // A hardware set wins over a W1C in the same cycle.
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_status_d, irq_status_q;
  logic done_q;
  logic full_q;
  logic cfg_err_d, cfg_err_q;
  logic irq_q;

  always_comb begin
    irq_set            = '0;
    irq_set[IrqRecord] = write_event_i.closed;
    irq_set[IrqDone]   = done_i && !done_q;
    irq_set[IrqFull]   = full_i && !full_q;
    irq_set[IrqError]  = refused_i || step[CntBroken] != '0 || write_event_i.aborted;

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
      read_free_q  <= 1'b0;
      count_q      <= '0;
      irq_status_q <= '0;
      done_q       <= 1'b0;
      full_q       <= 1'b0;
      cfg_err_q    <= 1'b0;
      irq_q        <= 1'b0;
    end else begin
      read_free_q  <= read_free_i;
      count_q      <= count_d;
      irq_status_q <= irq_status_d;
      done_q       <= done_i;
      full_q       <= full_i;
      cfg_err_q    <= cfg_err_d;
      irq_q        <= |(irq_status_q & irq_enable_i);
    end
  end

  // OUTPUTS
  assign irq_status_o = irq_status_q;
  assign irq_o        = irq_q;
  assign cfg_err_o    = cfg_err_q;
  assign count_o      = count_q;

  // ASSERTIONS
  for (genvar c = 0; c < NumCounts; c++) begin : gen_count_checks
    `CTDC_ASSERT(CountNoWrap_A, count_q[c] == '1 && !clear_count_i[c] |=> count_q[c] == '1)
    `CTDC_ASSERT(CountSteps_A,
                 !clear_count_i[c] && count_q[c] != '1 |=> count_q[c] - $past(count_q[c]) <= 2)
  end

  `CTDC_ASSERT(IrqSetWins_A, irq_set != '0 |=> (irq_status_q & $past(irq_set)) == $past(irq_set))
  `CTDC_ASSERT(CfgErrSetWins_A, refused_i |=> cfg_err_q)
  `CTDC_ASSERT(ErrorWithRefusal_A, refused_i |=> irq_status_q[IrqError])
  `CTDC_ASSERT_KNOWN(IrqKnown_A, {irq_o, irq_status_q, cfg_err_q})
  `CTDC_ASSERT_KNOWN(CountKnown_A, count_q)

  `CTDC_COVER(IrqClearMeetsSet_C, clear_irq_i && (irq_clear_bits_i & irq_set) != '0)
  `CTDC_COVER(CountClearMeetsStep_C, (clear_count_i & {NumCounts{write_event_i.closed}}) != '0)
  `CTDC_COVER(BrokenTwice_C, step[CntBroken] == step_t'(2))
  `CTDC_COVER(DoneRise_C, irq_set[IrqDone])
  `CTDC_COVER(FullRise_C, irq_set[IrqFull])

endmodule
