// Scan of a loaded shadow table for order and for extensions that join it.
module ctdc_lut_check
  import ctdc_pkg::*;
  import ctdc_lut_pkg::*;
(
    input  logic      clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic      start_i,
    input  lut_edge_t edge_i,   // shadow edge registers, held while busy
    output logic      read_o,
    output code_t     addr_o,
    input  lut_word_t rdata_i,  // one cycle after read_o
    output logic      busy_o,
    output logic      pass_o,   // last busy cycle of a passing check
    output logic      fail_o    // last busy cycle of a failing check
);
  `include "ctdc_assert.svh"

  localparam int unsigned BoundW = LutW + 1;

  // READ SEQUENCE
  check_state_e              state_q;
  check_state_e              state_d;
  code_t                     addr_q;
  logic                      first_q;
  logic                      order_bad_q;   // k_lo > k_hi
  logic         [BoundW-1:0] low_bound_q;   // L_lo - w, negative when the top bit is set
  logic         [BoundW-1:0] high_bound_q;  // L_hi + w
  logic                      last_read;
  logic                      end_q;
  logic                      done;

  assign last_read = addr_q == edge_i.k_hi;
  assign read_o    = (state_q == CheckRead) & ~order_bad_q;
  assign addr_o    = addr_q;

  assign done = ((state_q == CheckRead) & order_bad_q) | ((state_q == CheckDrain) & end_q);

  always_comb begin
    state_d = state_q;
    case (state_q)
      CheckIdle: begin
        if (start_i) begin
          state_d = CheckRead;
        end
      end
      CheckRead: begin
        if (order_bad_q) begin
          state_d = CheckIdle;
        end else if (last_read) begin
          state_d = CheckDrain;
        end
      end
      CheckDrain: begin
        if (end_q) begin
          state_d = CheckIdle;
        end
      end
      default: state_d = CheckIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CheckIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // The bounds are sums of edge registers only, so they are formed once at the start.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      addr_q       <= edge_i.k_lo;
      first_q      <= 1'b1;
      order_bad_q  <= edge_i.k_lo > edge_i.k_hi;
      low_bound_q  <= {1'b0, edge_i.l_lo} - BoundW'(edge_i.step);
      high_bound_q <= {1'b0, edge_i.l_hi} + BoundW'(edge_i.step);
    end else if (read_o) begin
      addr_q  <= addr_q + 1'b1;
      first_q <= 1'b0;
    end
  end

  // DATA STAGE
  check_tag_t read_tag_q;
  check_tag_t word_tag_q;
  lut_word_t  word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_q <= '0;
      word_tag_q <= '0;
    end else begin
      read_tag_q <= '{valid: read_o, first: first_q, last: last_read};
      word_tag_q <= read_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_tag_q.valid) begin
      word_q <= rdata_i;
    end
  end

  // COMPARE STAGE
  lut_word_t prev_q;
  logic      fail_q;
  logic      step_down;
  logic      low_gap;
  logic      high_gap;

  assign step_down = ~word_tag_q.first & (word_q < prev_q);
  assign low_gap   = word_tag_q.first & ~low_bound_q[BoundW-1] & (word_q < low_bound_q[LutW-1:0]);
  assign high_gap  = word_tag_q.last & ({1'b0, word_q} > high_bound_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q  <= 1'b0;
      fail_q <= 1'b0;
    end else begin
      end_q <= word_tag_q.valid & word_tag_q.last;
      if (start_i) begin
        fail_q <= 1'b0;
      end else if (word_tag_q.valid) begin
        fail_q <= fail_q | step_down | low_gap | high_gap;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_tag_q.valid) begin
      prev_q <= word_q;
    end
  end

  // RESULT
  assign busy_o = state_q != CheckIdle;
  assign pass_o = done & ~order_bad_q & ~fail_q;
  assign fail_o = done & (order_bad_q | fail_q);

  // ASSERTIONS
  `CTDC_ASSERT_KNOWN(BusyKnown_A, busy_o)
  `CTDC_ASSERT_KNOWN(ResultKnown_A, {pass_o, fail_o})

  `CTDC_ASSERT(StartWhenIdle_A, start_i |-> state_q == CheckIdle)
  `CTDC_ASSERT(EdgesHeld_A, busy_o |-> $stable(edge_i))
  `CTDC_ASSERT(ReadInSpan_A, read_o |-> addr_o >= edge_i.k_lo && addr_o <= edge_i.k_hi)
  `CTDC_ASSERT(ReadAdvances_A, read_o && !last_read |=> read_o && addr_o == $past(addr_o) + 1'b1)
  `CTDC_ASSERT(DrainEnds_A, read_o && last_read |-> ##3 done)
  `CTDC_ASSERT(EmptySpanEnds_A, start_i && edge_i.k_lo > edge_i.k_hi |=> done)
  `CTDC_ASSERT(OneResult_A, !(pass_o && fail_o))
  `CTDC_ASSERT(ResultEndsBusy_A, pass_o || fail_o |-> busy_o ##1 !busy_o)

  `CTDC_COVER(CheckPass_C, pass_o)
  `CTDC_COVER(CheckFailOrder_C, fail_o && order_bad_q)
  `CTDC_COVER(CheckStepDown_C, word_tag_q.valid && step_down)
  `CTDC_COVER(CheckLowGap_C, word_tag_q.valid && low_gap)
  `CTDC_COVER(CheckHighGap_C, word_tag_q.valid && high_gap)
  `CTDC_COVER(CheckOneWord_C, start_i && edge_i.k_lo == edge_i.k_hi)

endmodule
