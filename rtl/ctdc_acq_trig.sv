// Trigger source select and record window arithmetic of the acquisition-memory controller.
module ctdc_acq_trig
  import ctdc_pkg::cyc_t;
  import ctdc_pkg::ts_t;
  import ctdc_pkg::ch_t;
  import ctdc_pkg::ver_t;
  import ctdc_pkg::tp_lane_t;
  import ctdc_pkg::CycW;
  import ctdc_pkg::FracW;
  import ctdc_trig_pkg::LaneW;
  import ctdc_trig_pkg::trig_rec_t;
  import ctdc_trig_pkg::mode_e;
  import ctdc_trig_pkg::ModeEdge;
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumTdc = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input tp_lane_t  [NumTdc-1:0] tp_i,
    // The engine's width and sequence number are not part of a record.
    // verilator lint_off UNUSEDSIGNAL
    input trig_rec_t              trig_i,
    // Only the source, PRE and REC are used here.
    input layout_t                layout_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                   enable_i,

    output window_t window_o
);

  `include "ctdc_assert.svh"

  localparam int unsigned LowW = 32;
  localparam int unsigned HighW = SampleW - LowW;  // 21
  localparam int unsigned SampleFracLsb = FracW - LaneW;

  // Trigger after source select, before the window arithmetic
  typedef struct packed {
    logic  ovf;
    ts_t   ts;
    logic  src_tdc;
    ch_t   ch;
    ver_t  ver;
    logic  forced;
    mode_e mode;
    logic  negative;
  } source_t;

  // INPUT REGISTER
  logic                  in_any_valid;
  tp_lane_t [NumTdc-1:0] tp_q;
  source_t               engine_q;
  logic     [NumTdc-1:0] tp_valid_q;
  logic                  trig_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tp_valid_q   <= '0;
      trig_valid_q <= 1'b0;
    end else begin
      for (int unsigned l = 0; l < NumTdc; l++) begin
        tp_valid_q[l] <= tp_i[l].valid;
      end
      trig_valid_q <= trig_i.valid;
    end
  end

  // The payload is used only under the reset valid bits.
  always_ff @(posedge clk_i) begin
    tp_q              <= tp_i;
    engine_q          <= '0;
    engine_q.ts       <= trig_i.ts;
    engine_q.forced   <= trig_i.forced;
    engine_q.mode     <= trig_i.mode;
    engine_q.negative <= trig_i.negative;
  end

  assign in_any_valid = trig_valid_q || (|tp_valid_q);

  // SOURCE SELECT
  logic    [NumTdc-1:0] lane_match;
  logic                 select_valid;
  source_t              select;
  logic                 select_valid_q;
  source_t              select_q;

  for (genvar l = 0; l < NumTdc; l++) begin : gen_match
    assign lane_match[l] = tp_valid_q[l] && tp_q[l].ch == layout_i.src_ch;
  end

  // Lowest matching lane
  always_comb begin
    select       = '0;
    select_valid = 1'b0;
    if (layout_i.src_tdc) begin
      for (int l = NumTdc - 1; l >= 0; l--) begin
        if (lane_match[l]) begin
          select_valid    = 1'b1;
          select.ovf      = tp_q[l].ovf;
          select.ts       = tp_q[l].ts;
          select.src_tdc  = 1'b1;
          select.ch       = tp_q[l].ch;
          select.ver      = tp_q[l].ver;
          select.forced   = 1'b0;
          select.mode     = ModeEdge;
          select.negative = 1'b0;
        end
      end
    end else begin
      select_valid = trig_valid_q;
      select       = engine_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= select_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    select_q <= select;
  end

  // WINDOW LOW HALF
  // t = cycle x 32 + sample lane, and s0 = t - PRE taken in two halves.
  sample_idx_t             sample;
  logic        [   LowW:0] low_diff;
  logic                    low_valid_q;
  logic                    low_armed_q;
  logic        [ LowW-1:0] low_q;
  logic                    borrow_q;
  logic        [HighW-1:0] high_q;
  source_t                 low_source_q;

  assign sample   = {select_q.ts[FracW+:CycW], select_q.ts[SampleFracLsb+:LaneW]};
  assign low_diff = {1'b0, sample[LowW-1:0]} - {{(LowW + 1 - LenW) {1'b0}}, layout_i.pre};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
      low_armed_q <= 1'b0;
    end else begin
      low_valid_q <= select_valid_q;
      low_armed_q <= enable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    low_q        <= low_diff[LowW-1:0];
    borrow_q     <= low_diff[LowW];
    high_q       <= sample[LowW+:HighW];
    low_source_q <= select_q;
  end

  // WINDOW
  logic       [HighW-1:0] high;
  cyc_t                   r0;
  lane_t                  off;
  rec_words_t             words;
  window_t                window;
  window_t                window_q;

  assign high  = high_q - HighW'(borrow_q);
  assign r0    = {high, low_q[LowW-1:LaneW]};
  assign off   = low_q[LaneW-1:0];
  assign words = rec_words_t'(layout_i.rec[LenW-1:LaneW]) + rec_words_t'(off != '0);

  always_comb begin
    window = '0;
    if (low_valid_q) begin
      window.valid    = 1'b1;
      window.ovf      = low_source_q.ovf;
      window.armed    = low_armed_q;
      window.r0       = r0;
      window.off      = off;
      window.words    = words;
      window.ts       = low_source_q.ts;
      window.src_tdc  = low_source_q.src_tdc;
      window.ch       = low_source_q.ch;
      window.ver      = low_source_q.ver;
      window.forced   = low_source_q.forced;
      window.mode     = low_source_q.mode;
      window.negative = low_source_q.negative;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
    end else begin
      window_q <= window;
    end
  end

  assign window_o = window_q;

  // ASSERTIONS
  `CTDC_ASSERT_KNOWN(WindowValidKnown_A, window_o.valid)
  `CTDC_ASSERT_KNOWN(WindowKnown_A, window_o)
  `CTDC_ASSERT(WindowZeroWhenIdle_A, !window_o.valid |-> window_o == '0)
  `CTDC_ASSERT(WindowWordsRange_A, window_o.valid |-> window_o.words == rec_words_t'($past
                                   (layout_i.rec[LenW-1:LaneW])) + rec_words_t'(window_o.off != '0))
  `CTDC_ASSERT(OverflowOnlyTdc_A, window_o.valid && window_o.ovf |-> window_o.src_tdc)
  `CTDC_ASSERT(EngineFieldsZero_A,
               window_o.valid && !window_o.src_tdc |-> window_o.ch == '0 && window_o.ver == '0)
  `CTDC_ASSERT(
      TdcFieldsZero_A,
      window_o.valid && window_o.src_tdc |-> !window_o.forced && window_o.mode == ModeEdge && !window_o.negative)
  `CTDC_ASSERT(ValidOnlyFromInput_A, window_o.valid |-> $past(in_any_valid, TrigWindow - 1))

  `CTDC_COVER(TdcOverflow_C, window_o.valid && window_o.ovf)
  `CTDC_COVER(SeveralLanesMatch_C, layout_i.src_tdc && $countones(lane_match) > 1)
  `CTDC_COVER(NotArmed_C, window_o.valid && !window_o.armed)
  `CTDC_COVER(LowHalfBorrow_C, low_valid_q && borrow_q)
  `CTDC_COVER(ExtraWord_C, window_o.valid && window_o.off != '0)

endmodule
