// Hit-weighted drift reference of one calibration engine.
module ctdc_drift_acc
  import ctdc_pkg::*;
  import ctdc_drift_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           strobe_i,
    input  ch_t            eng_ch_i,
    input  logic           collect_i,
    input  logic           hit_i,
    input  logic           done_i,
    input  logic           abort_i,    // collection ended by the watchdog
    input  logic           sat_i,
    input  logic  [MW-1:0] m_i,
    input  logic           v_valid_i,  // V of channel v_ch_i for the last closed window
    input  ch_t            v_ch_i,
    input  logic           v_ok_i,
    input  vref_t          v_i,
    output logic           start_o,    // collection of eng_ch_i starts
    output ch_t            ch_o,
    output logic           final_o,    // reference of ch_o is ready
    output vref_t          vref_o,
    output logic           drop_o      // context of ch_o ends without a reference
);

  `include "ctdc_assert.svh"

  localparam int unsigned HitW = WindowW + 1;  // a window can hold 4,097 hits
  localparam int unsigned SumW = VrefW + MMax;
  localparam int unsigned SumHiW = SumW - VrefW;
  localparam int unsigned MulLoW = 16;
  localparam int unsigned MulHiW = VrefW - MulLoW;
  localparam int unsigned ProdW = VrefW + HitW;
  localparam int unsigned ProdHiW = ProdW - MulLoW;
  localparam int unsigned MacStages = 5;

  ctx_state_e            state_q;
  ctx_state_e            state_d;
  logic                  collect_q;
  logic                  rise;
  ch_t                   ch_q;
  logic       [  MW-1:0] m_q;
  logic       [HitW-1:0] hit_cnt_q;
  logic       [HitW-1:0] hit_cnt_d;
  logic       [HitW-1:0] hit_closed_q;
  logic       [HitW-1:0] hit_closed_d;
  logic                  pend_q;
  logic                  pend_d;
  logic                  mac_req;
  logic                  finalize;

  assign rise    = collect_i && !collect_q;
  assign mac_req = v_valid_i && pend_q && v_ch_i == ch_q && state_q != CtxIdle;

  // HIT COUNTS
  // Hits are counted by window, and a closed window waits for its V. The count keeps going
  // after collect_i falls because the last hit pulse can trail it.
  always_comb begin
    state_d      = state_q;
    hit_cnt_d    = hit_cnt_q;
    hit_closed_d = hit_closed_q;
    pend_d       = pend_q && !mac_req;
    drop_o       = 1'b0;

    if (rise) begin
      drop_o       = state_q != CtxIdle;
      state_d      = CtxCollect;
      hit_cnt_d    = HitW'(hit_i);
      hit_closed_d = '0;
      pend_d       = 1'b0;
    end else begin
      if (state_q == CtxCollect || state_q == CtxLast) begin
        if (strobe_i) begin
          hit_closed_d = hit_cnt_q + HitW'(hit_i);
          hit_cnt_d    = '0;
          pend_d       = 1'b1;
        end else begin
          hit_cnt_d = hit_cnt_q + HitW'(hit_i);
        end
      end
      unique case (state_q)
        CtxCollect: begin
          if (done_i && !sat_i) begin
            state_d = strobe_i ? CtxFinal : CtxLast;
          end else if (done_i || abort_i) begin
            state_d = CtxIdle;
            drop_o  = 1'b1;
            pend_d  = 1'b0;
          end
        end
        CtxLast: begin
          if (strobe_i) begin
            state_d = CtxFinal;
          end
        end
        CtxFinal: begin
          if (finalize) begin
            state_d = CtxIdle;
          end
        end
        CtxIdle: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= CtxIdle;
      collect_q    <= 1'b0;
      ch_q         <= '0;
      m_q          <= '0;
      hit_cnt_q    <= '0;
      hit_closed_q <= '0;
      pend_q       <= 1'b0;
    end else begin
      state_q      <= state_d;
      collect_q    <= collect_i;
      hit_cnt_q    <= hit_cnt_d;
      hit_closed_q <= hit_closed_d;
      pend_q       <= pend_d;
      if (rise) begin
        ch_q <= eng_ch_i;
      end
      if (state_q == CtxCollect && done_i && !sat_i) begin
        m_q <= m_i;
      end
    end
  end

  // WEIGHTED SUM
  // V x h is a 16 x 13 and an 8 x 13 product, and it joins the 46-bit sum in two 24-bit
  // halves with a registered carry. A window whose V faulted reuses the last good V.
  logic  [  MacStages-1:0] mac_stage_q;
  logic                    mac_last_q;
  vref_t                   mac_v;
  vref_t                   mac_v_q;
  logic  [       HitW-1:0] mac_h_q;
  logic  [MulLoW+HitW-1:0] mac_lo_q;
  logic  [MulHiW+HitW-1:0] mac_hi_q;
  logic  [    ProdHiW-1:0] prod_upper;
  logic  [      ProdW-1:0] prod_q;
  logic  [        VrefW:0] sum_lo;
  logic                    sum_carry_q;
  vref_t                   v_last_q;
  vref_t                   sum_lo_q;
  logic  [     SumHiW-1:0] sum_hi_q;

  assign mac_v      = v_ok_i ? v_i : v_last_q;
  assign prod_upper = mac_hi_q + ProdHiW'(mac_lo_q[MulLoW+HitW-1:MulLoW]);
  assign sum_lo     = {1'b0, sum_lo_q} + {1'b0, prod_q[VrefW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_stage_q <= '0;
      mac_last_q  <= 1'b0;
      v_last_q    <= '0;
      sum_lo_q    <= '0;
      sum_hi_q    <= '0;
    end else if (rise) begin
      mac_stage_q <= '0;
      mac_last_q  <= 1'b0;
      v_last_q    <= '0;
      sum_lo_q    <= '0;
      sum_hi_q    <= '0;
    end else begin
      mac_stage_q <= {mac_stage_q[MacStages-2:0], mac_req};
      if (mac_req) begin
        mac_last_q <= state_q == CtxFinal;
        v_last_q   <= mac_v;
      end
      if (mac_stage_q[2]) begin
        sum_lo_q <= sum_lo[VrefW-1:0];
      end
      if (mac_stage_q[3]) begin
        sum_hi_q <= sum_hi_q + SumHiW'(prod_q[ProdW-1:VrefW]) + SumHiW'(sum_carry_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mac_req) begin
      mac_v_q <= mac_v;
      mac_h_q <= hit_closed_q;
    end
    if (mac_stage_q[0]) begin
      mac_lo_q <= (MulLoW + HitW)'(mac_v_q[MulLoW-1:0]) * (MulLoW + HitW)'(mac_h_q);
      mac_hi_q <= (MulHiW + HitW)'(mac_v_q[VrefW-1:MulLoW]) * (MulHiW + HitW)'(mac_h_q);
    end
    if (mac_stage_q[1]) begin
      prod_q <= {prod_upper, mac_lo_q[MulLoW-1:0]};
    end
    if (mac_stage_q[2]) begin
      sum_carry_q <= sum_lo[VrefW];
    end
  end

  // REFERENCE
  // The sum holds exactly 2^M hits, so the mean is a shift.
  assign finalize = mac_stage_q[4] && mac_last_q && state_q == CtxFinal;

  assign start_o = rise;
  assign ch_o    = ch_q;
  assign final_o = finalize;
  assign vref_o  = VrefW'({sum_hi_q, sum_lo_q} >> m_q);

  // ASSERTIONS
  `CTDC_ASSERT(AccMacIdle_A, mac_req |-> mac_stage_q == '0)
  `CTDC_ASSERT(AccWindowTaken_A,
               strobe_i && (state_q == CtxCollect || state_q == CtxLast) && !rise |-> !pend_q)
  `CTDC_ASSERT(AccMeanFits_A, finalize |-> ({sum_hi_q, sum_lo_q} >> m_q) >> VrefW == '0)
  `CTDC_ASSERT(AccMRange_A, finalize |-> m_q >= MW'(MMin) && m_q <= MW'(MMax))
  `CTDC_ASSERT_KNOWN(AccFinalKnown_A, {start_o, final_o, drop_o})

endmodule
