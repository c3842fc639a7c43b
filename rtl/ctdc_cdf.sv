// Cumulative scan of one engine's histogram into bin-centre table words.
module ctdc_cdf
  import ctdc_pkg::*;
  import ctdc_cdf_pkg::*;
(
    input  logic                    clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic        [   MW-1:0] m_i,
    input  ch_t                     ch_i,
    input  logic                    sat_i,
    input  logic        [SpanW-1:0] span_min_i,
    input  logic        [SpanW-1:0] span_max_i,
    input  hist_bin_t               bin_i,
    output lut_write_t              lut_wr_o,
    output cal_result_t             result_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned CumW = HistW;  // C[k], at most 2^22
  localparam int unsigned PairW = CumW + 1;  // C[k-1] + C[k]
  localparam int unsigned CentreExp = LutW - 1;  // L = (C[k-1] + C[k]) x 2^(23 - M)
  localparam int unsigned ShiftW = 3;  // 23 - M, 1 to 7
  localparam int unsigned ScaledW = PairW + (1 << ShiftW) - 1;
  localparam int unsigned RemW = SpanW + 1;
  localparam int unsigned StepCntW = $clog2(StepW);
  localparam int unsigned ResultLatency = 64;

  // 2^24 / span has 16 quotient bits for span >= 257, so the division starts from the
  // partial remainder 2^24 >> 16 and runs 16 steps.
  localparam logic [SpanW-1:0] RemStart = SpanW'(1 << (LutW - StepW));

  typedef logic [CumW-1:0] cum_t;
  typedef logic [PairW-1:0] pair_t;
  typedef logic [SpanW-1:0] span_t;
  typedef logic [RemW-1:0] rem_t;

  // SCAN SETTINGS
  // These are taken with bin 0 because the engine may start its next collection
  // while the division of this one is still running.
  logic  [ShiftW-1:0] shift_q;
  cum_t               total_q;  // 2^M
  ch_t                ch_q;
  logic               sat_q;
  span_t              span_min_q;
  span_t              span_max_q;
  logic               first_bin;
  cum_t               total_d;
  span_t              span_floor;

  assign first_bin  = bin_i.valid && bin_i.bin == '0;
  assign span_floor = span_t'(SpanFloor);

  always_comb begin
    for (int unsigned i = 0; i < CumW; i++) begin
      total_d[i] = i == 32'(m_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q    <= '0;
      total_q    <= '0;
      ch_q       <= '0;
      sat_q      <= 1'b0;
      span_min_q <= '0;
      span_max_q <= '0;
    end else if (first_bin) begin
      shift_q    <= ShiftW'(CentreExp - 32'(m_i));
      total_q    <= total_d;
      ch_q       <= ch_i;
      sat_q      <= sat_i;
      span_min_q <= (span_min_i > span_floor) ? span_min_i : span_floor;
      span_max_q <= span_max_i;
    end
  end

  // CUMULATIVE SUM
  cum_t     cum_q;
  cum_t     prev_q;
  cum_t     cum_base;
  logic     occupied;
  logic     seen_q;
  logic     seen_base;
  code_t    k_lo_q;
  code_t    k_hi_q;
  cdf_bin_t sum_q;
  logic     sum_last_q;

  assign cum_base  = first_bin ? '0 : cum_q;
  assign seen_base = first_bin ? 1'b0 : seen_q;
  assign occupied  = bin_i.count != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cum_q      <= '0;
      prev_q     <= '0;
      seen_q     <= 1'b0;
      k_lo_q     <= '0;
      k_hi_q     <= '0;
      sum_q      <= '0;
      sum_last_q <= 1'b0;
    end else begin
      sum_q.valid <= bin_i.valid;
      if (bin_i.valid) begin
        cum_q          <= cum_base + cum_t'(bin_i.count);
        prev_q         <= cum_base;
        seen_q         <= seen_base || occupied;
        sum_last_q     <= bin_i.last;
        sum_q.occupied <= occupied;
        sum_q.lead     <= occupied && !seen_base;
        sum_q.bin      <= bin_i.bin;
        if (first_bin) begin
          k_lo_q <= '0;
          k_hi_q <= '0;
        end
        if (occupied && !seen_base) begin
          k_lo_q <= bin_i.bin;
        end
        if (occupied) begin
          k_hi_q <= bin_i.bin;
        end
      end
    end
  end

  // BIN CENTRE
  pair_t    pair_q;
  cdf_bin_t pair_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q     <= '0;
      pair_bin_q <= '0;
    end else begin
      pair_bin_q <= sum_q;
      if (sum_q.valid) begin
        pair_q <= pair_t'(prev_q) + pair_t'(cum_q);
      end
    end
  end

  // TABLE WRITE
  logic       [ScaledW-1:0] scaled;
  lut_word_t                word;
  lut_write_t               lut_wr_q;
  lut_word_t                l_lo_q;
  lut_word_t                l_hi_q;

  assign scaled = ScaledW'(pair_q) << shift_q;
  assign word   = (scaled[ScaledW-1:LutW] != '0) ? '1 : scaled[LutW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lut_wr_q <= '0;
      l_lo_q   <= '0;
      l_hi_q   <= '0;
    end else begin
      lut_wr_q.valid <= pair_bin_q.valid;
      lut_wr_q.ch    <= ch_q;
      lut_wr_q.addr  <= pair_bin_q.bin;
      lut_wr_q.data  <= word;
      if (pair_bin_q.valid && pair_bin_q.bin == '0) begin
        l_lo_q <= '0;
        l_hi_q <= '0;
      end
      if (pair_bin_q.valid && pair_bin_q.lead) begin
        l_lo_q <= word;
      end
      if (pair_bin_q.valid && pair_bin_q.occupied) begin
        l_hi_q <= word;
      end
    end
  end

  // SPAN AND STEP
  // The division is one compare and subtract a cycle. Spans below the floor would need
  // more than 16 quotient bits, and their step is clamped in the check.
  cdf_state_e                 state_q;
  span_t                      span_q;
  logic                       any_q;
  logic                       total_ok_q;
  span_t                      rem_q;
  rem_t                       rem_shift;
  logic        [      RemW:0] rem_diff;
  logic                       rem_fit;
  step_t                      quot_q;
  logic        [StepCntW-1:0] step_cnt_q;
  cal_result_t                result_q;
  logic                       span_low;
  logic                       span_high;
  logic                       fail_span;
  logic                       fail_total;

  assign rem_shift  = {rem_q, 1'b0};
  assign rem_diff   = {1'b0, rem_shift} - (RemW + 1)'(span_q);
  assign rem_fit    = !rem_diff[RemW];
  assign span_low   = span_q < span_min_q;
  assign span_high  = span_q > span_max_q;
  assign fail_span  = !any_q || span_low || span_high;
  assign fail_total = !total_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= CdfIdle;
      span_q     <= '0;
      any_q      <= 1'b0;
      total_ok_q <= 1'b0;
      rem_q      <= '0;
      quot_q     <= '0;
      step_cnt_q <= '0;
      result_q   <= '0;
    end else begin
      result_q.valid <= 1'b0;
      case (state_q)
        CdfIdle: begin
          if (sum_q.valid && sum_last_q) begin
            any_q      <= seen_q;
            total_ok_q <= cum_q == total_q;
            state_q    <= CdfSpan;
          end
        end
        CdfSpan: begin
          span_q     <= span_t'(k_hi_q) - span_t'(k_lo_q) + span_t'(1);
          rem_q      <= RemStart;
          step_cnt_q <= '0;
          state_q    <= CdfDivide;
        end
        CdfDivide: begin
          rem_q      <= rem_fit ? rem_diff[SpanW-1:0] : rem_shift[SpanW-1:0];
          quot_q     <= {quot_q[StepW-2:0], rem_fit};
          step_cnt_q <= step_cnt_q + 1'b1;
          if (step_cnt_q == '1) begin
            state_q <= CdfCheck;
          end
        end
        CdfCheck: begin
          result_q.valid       <= 1'b1;
          result_q.pass        <= !sat_q && !fail_span && !fail_total;
          result_q.fail_sat    <= sat_q;
          result_q.fail_span   <= fail_span;
          result_q.fail_total  <= fail_total;
          result_q.ch          <= ch_q;
          result_q.bounds.k_lo <= any_q ? k_lo_q : '0;
          result_q.bounds.k_hi <= any_q ? k_hi_q : '0;
          result_q.bounds.l_lo <= l_lo_q;
          result_q.bounds.l_hi <= l_hi_q;
          if (!any_q) begin
            result_q.bounds.step <= '0;
          end else if (span_q < span_floor) begin
            result_q.bounds.step <= '1;
          end else begin
            result_q.bounds.step <= quot_q;
          end
          state_q <= CdfIdle;
        end
        default: begin
          state_q <= CdfIdle;
        end
      endcase
    end
  end

  assign lut_wr_o = lut_wr_q;
  assign result_o = result_q;

  // ASSERTIONS
`ifdef CTDC_ASSERTIONS_ON
  // Last word written and cycles since the last bin, kept for the checks.
  lut_word_t                               prev_word_q;
  code_t                                   next_bin_q;
  logic      [$clog2(ResultLatency+1)-1:0] wait_q;
  logic                                    waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_word_q <= '0;
      next_bin_q  <= '0;
      wait_q      <= '0;
      waiting_q   <= 1'b0;
    end else begin
      if (lut_wr_o.valid) begin
        prev_word_q <= lut_wr_o.data;
      end
      if (bin_i.valid) begin
        next_bin_q <= bin_i.last ? '0 : bin_i.bin + 1'b1;
      end
      if (bin_i.valid && bin_i.last) begin
        waiting_q <= 1'b1;
        wait_q    <= '0;
      end else if (result_o.valid) begin
        waiting_q <= 1'b0;
      end else if (waiting_q) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  `CTDC_ASSERT(TableMonotone_A,
               lut_wr_o.valid && lut_wr_o.addr != '0 |-> lut_wr_o.data >= prev_word_q)
  `CTDC_ASSERT(BinsInOrder_A, bin_i.valid |-> bin_i.bin == next_bin_q)
  `CTDC_ASSERT(LastIsTop_A, bin_i.valid |-> bin_i.last == (bin_i.bin == '1))
  `CTDC_ASSERT(ResultInTime_A, waiting_q |-> 32'(wait_q) < ResultLatency)
  `CTDC_ASSERT(
      PassIsClean,
      result_o.valid && result_o.pass |-> !result_o.fail_sat && !result_o.fail_span && !result_o.fail_total)
`endif

  `CTDC_ASSERT(CumNoWrap_A,
               bin_i.valid |-> {1'b0, cum_base} + (CumW + 1)'(bin_i.count) < (1 << CumW))
  `CTDC_ASSERT(ScanNotDuringDivide_A, bin_i.valid && bin_i.bin == '0 |-> state_q == CdfIdle)
  `CTDC_ASSERT(MInRange_A, first_bin |-> m_i >= MW'(MMin) && m_i <= MW'(MMax))
  `CTDC_ASSERT_KNOWN(LutWriteValidKnown_A, lut_wr_o.valid)
  `CTDC_ASSERT_KNOWN(LutWriteKnown_A, lut_wr_o.valid ? lut_wr_o : '0)
  `CTDC_ASSERT_KNOWN(ResultValidKnown_A, result_o.valid)
  `CTDC_ASSERT_KNOWN(ResultKnown_A, result_o.valid ? result_o : '0)

  `CTDC_COVER(TablePass_C, result_o.valid && result_o.pass)
  `CTDC_COVER(TableFailSpan_C, result_o.valid && result_o.fail_span)
  `CTDC_COVER(TableFailTotal_C, result_o.valid && result_o.fail_total)
  `CTDC_COVER(WordClamped_C, pair_bin_q.valid && scaled[ScaledW-1:LutW] != '0)

endmodule
