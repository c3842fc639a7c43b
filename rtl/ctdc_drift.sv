// Ring drift tracking, gain references and the per-lane gain multiply.
module ctdc_drift
  import ctdc_pkg::*;
  import ctdc_drift_pkg::*;
#(
    parameter int unsigned NumCh  = 8,
    parameter int unsigned NumEng = 2
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                init_done_i,
    output logic                                mon_strobe_o,
    output logic                                win_tick_o,
    input  logic                                mon_valid_i,
    input  mon_count_t     [ NumCh-1:0]         mon_count_i,
    input  logic                                drift_en_i,
    input  interval_lane_t [ NumCh-1:0]         lane_i,
    output frac_lane_t     [ NumCh-1:0]         lane_o,
    output gain_t          [ NumCh-1:0]         gain_o,
    input  logic           [ NumCh-1:0]         active_bank_i,
    input  logic           [ NumCh-1:0]         shadow_valid_i,
    input  logic           [ NumCh-1:0]         swap_i,
    input  ch_t            [NumEng-1:0]         eng_ch_i,
    input  logic           [NumEng-1:0]         eng_collect_i,
    input  logic           [NumEng-1:0]         eng_hit_i,
    input  logic           [NumEng-1:0]         eng_done_i,
    input  logic           [NumEng-1:0]         eng_sat_i,
    input  logic           [NumEng-1:0]         eng_abort_i,
    input  logic           [NumEng-1:0][MW-1:0] eng_m_i,
    output logic           [ NumCh-1:0]         gain_ready_o,
    output logic           [ NumCh-1:0]         no_ref_o,
    output logic           [ NumCh-1:0]         drift_fault_o,
    input  vref_write_t                         vref_wr_i,
    output vref_t          [ NumCh-1:0][   1:0] vref_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned ChIdxW = (NumCh > 1) ? $clog2(NumCh) : 1;
  localparam int unsigned QuoW = DriftK + 1;  // 2^44 / 1 takes 45 bits
  localparam int unsigned IterW = $clog2(QuoW + 1);
  localparam int unsigned MsbW = $clog2(MonW);

  typedef logic [ChIdxW-1:0] ch_idx_t;

  // LANE MULTIPLY
  for (genvar c = 0; c < NumCh; c++) begin : gen_lane
    ctdc_gain_mul u_gain_mul (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .lane_i(lane_i[c]),
        .lane_o(lane_o[c])
    );
  end

  // MONITOR WINDOW
  logic [WindowW-1:0] window_cnt_q;
  logic               strobe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_cnt_q <= '0;
      strobe_q     <= 1'b0;
    end else begin
      window_cnt_q <= window_cnt_q + 1'b1;
      strobe_q     <= window_cnt_q == WindowW'(WindowLen - 2);
    end
  end

  assign mon_strobe_o = strobe_q;
  assign win_tick_o   = strobe_q;

  // COUNT CAPTURE
  logic                   mon_valid_q;
  mon_count_t [NumCh-1:0] count_q;
  logic                   capture;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_valid_q <= 1'b0;
    end else begin
      mon_valid_q <= mon_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mon_valid_i) begin
      count_q <= mon_count_i;
    end
  end

  // REFERENCE SELECT
  vref_t [NumCh-1:0][1:0] vref_q;
  vref_t [NumCh-1:0][1:0] vref_d;
  vref_t [NumCh-1:0]      vref_active;
  vref_t [NumCh-1:0]      vref_shadow;

  for (genvar c = 0; c < NumCh; c++) begin : gen_vref_sel
    assign vref_active[c] = vref_q[c][active_bank_i[c]];
    assign vref_shadow[c] = vref_q[c][!active_bank_i[c]];
  end

  // CHANNEL SEQUENCE
  drift_state_e             state_q;
  drift_state_e             state_d;
  ch_idx_t                  ch_q;
  ch_idx_t                  ch_d;
  logic                     discard_q;
  logic                     discard_now;
  logic                     advance;
  logic                     launch;
  logic                     next_bad_q;
  logic         [ QuoW-1:0] r_start_q;
  vref_t                    v_q;
  logic                     v_borrow_q;
  logic                     v_ok_q;
  logic                     v_ok;
  logic                     count_fault;
  logic                     next_bad;
  mon_count_t               count_sel;
  mon_count_t               count_next;
  vref_t                    vref_active_sel;
  vref_t                    vref_shadow_sel;
  logic         [NumCh-1:0] gp_elig_q;
  logic                     pend_go;

  logic                     div_start;
  vref_t                    div_den;
  vref_t                    div_rem;
  vref_t                    div_num;
  logic         [IterW-1:0] div_iter;
  logic                     div_busy;
  logic                     div_done;
  logic                     div_ovf;
  logic         [ QuoW-1:0] div_quo;

  assign capture         = mon_valid_q && init_done_i && state_q == DrIdle;
  assign count_sel       = count_q[ch_q];
  assign count_next      = count_q[ch_q+1'b1];
  assign vref_active_sel = vref_active[ch_q];
  assign vref_shadow_sel = vref_shadow[ch_q];
  assign discard_now     = discard_q || swap_i[ch_q];

  // Shared subtractor for the count checks and the two halves of V. The next channel is
  // checked while the start count divides, so a good one starts in the cycle this one ends.
  vref_t           aux_a;
  vref_t           aux_b;
  logic            aux_borrow_in;
  logic  [VrefW:0] aux_diff;

  always_comb begin
    aux_a         = '0;
    aux_b         = '0;
    aux_borrow_in = 1'b0;
    case (state_q)
      DrCheck: begin
        aux_a         = VrefW'(count_sel.stop);
        aux_b         = VrefW'(count_sel.start);
        aux_borrow_in = 1'b1;
      end
      DrStartDiv: begin
        aux_a         = VrefW'(count_next.stop);
        aux_b         = VrefW'(count_next.start);
        aux_borrow_in = 1'b1;
      end
      DrStopDiv: begin
        aux_a = r_start_q[VrefW-1:0];
        aux_b = div_quo[VrefW-1:0];
      end
      DrVHigh: begin
        aux_a         = VrefW'(r_start_q[QuoW-1:VrefW]);
        aux_b         = VrefW'(div_quo[QuoW-1:VrefW]);
        aux_borrow_in = v_borrow_q;
      end
      default: ;
    endcase
  end

  assign aux_diff = {1'b0, aux_a} - {1'b0, aux_b} - (VrefW + 1)'(aux_borrow_in);

  // stop <= start shows as a borrow from stop - start - 1.
  assign count_fault = count_sel.start == '0 || count_sel.stop == '0 || aux_diff[VrefW];
  assign next_bad    = count_next.start == '0 || count_next.stop == '0 || aux_diff[VrefW];
  assign v_ok = aux_diff == '0;
  assign pend_go = v_ok_q && !discard_now && gp_elig_q[ch_q] && vref_shadow_sel != '0;

  // Reciprocal operands. With the leading one of n at p, the first p quotient bits are zero
  // and leave 2^(p-1) as the partial remainder, so the division starts there.
  mon_t             recip_count;
  logic  [MsbW-1:0] recip_msb;
  vref_t            recip_rem;

  always_comb begin
    if (state_q == DrStartLoad) begin
      recip_count = count_sel.start;
    end else if (state_q == DrStartDiv) begin
      recip_count = count_sel.stop;
    end else begin
      recip_count = count_next.start;
    end
    recip_msb = '0;
    for (int unsigned i = 1; i < MonW; i++) begin
      if (recip_count[i]) begin
        recip_msb = MsbW'(i);
      end
    end
    recip_rem = (VrefW'(1'b1) << recip_msb) >> 1;
  end

  always_comb begin
    div_start = 1'b0;
    div_den   = VrefW'(recip_count);
    div_rem   = recip_rem;
    div_num   = {recip_msb == '0, (VrefW - 1)'(0)};
    div_iter  = IterW'(QuoW) - IterW'(recip_msb);
    case (state_q)
      DrStartLoad: div_start = 1'b1;
      DrStartDiv: div_start = div_done;
      DrPendDiv: div_start = launch;
      DrVHigh, DrGainDiv: begin
        div_start = (state_q == DrVHigh) || (div_done && pend_go) || launch;
        div_den   = (state_q == DrVHigh) ? vref_active_sel : vref_shadow_sel;
        div_rem   = v_q >> 2;
        div_num   = {v_q[1:0], (VrefW - 2)'(0)};
        div_iter  = IterW'(GainW);
        if (launch) begin
          div_den  = VrefW'(recip_count);
          div_rem  = recip_rem;
          div_num  = {recip_msb == '0, (VrefW - 1)'(0)};
          div_iter = IterW'(QuoW) - IterW'(recip_msb);
        end
      end
      default: ;
    endcase
  end

  ctdc_divider #(
      .DenW(VrefW),
      .QuoW(QuoW)
  ) u_divider (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(div_start),
      .den_i  (div_den),
      .rem_i  (div_rem),
      .num_i  (div_num),
      .iter_i (div_iter),
      .busy_o (div_busy),
      .done_o (div_done),
      .ovf_o  (div_ovf),
      .quo_o  (div_quo)
  );

  always_comb begin
    state_d = state_q;
    advance = 1'b0;
    unique case (state_q)
      DrIdle: begin
        if (capture) begin
          state_d = DrCheck;
        end
      end
      DrCheck: begin
        if (count_fault) begin
          advance = 1'b1;
        end else begin
          state_d = DrStartLoad;
        end
      end
      DrStartLoad: state_d = DrStartDiv;
      DrStartDiv: begin
        if (div_done) begin
          state_d = DrStopDiv;
        end
      end
      DrStopDiv: begin
        if (div_done) begin
          state_d = DrVHigh;
        end
      end
      // The gain division starts here before V is known to fit, and its result is
      // dropped if V does not.
      DrVHigh: state_d = DrGainDiv;
      DrGainDiv: begin
        if (div_done) begin
          if (pend_go) begin
            state_d = DrPendDiv;
          end else begin
            advance = 1'b1;
          end
        end
      end
      DrPendDiv: advance = div_done;
    endcase

    ch_d   = (state_q == DrIdle) ? '0 : ch_q;
    launch = 1'b0;
    if (advance) begin
      if (ch_q == ch_idx_t'(NumCh - 1)) begin
        state_d = DrIdle;
      end else begin
        launch  = state_q != DrCheck && !next_bad_q;
        state_d = launch ? DrStartDiv : DrCheck;
        ch_d    = ch_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= DrIdle;
      ch_q       <= '0;
      discard_q  <= 1'b0;
      v_ok_q     <= 1'b0;
      next_bad_q <= 1'b1;
    end else begin
      state_q <= state_d;
      ch_q    <= ch_d;
      if (state_q == DrStartDiv) begin
        next_bad_q <= next_bad;
      end
      if (advance || state_q == DrIdle) begin
        discard_q <= 1'b0;
      end else if (swap_i[ch_q]) begin
        discard_q <= 1'b1;
      end
      if (state_q == DrCheck) begin
        v_ok_q <= 1'b0;
      end else if (state_q == DrVHigh) begin
        v_ok_q <= v_ok;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == DrStartDiv && div_done) begin
      r_start_q <= div_quo;
    end
    if (state_q == DrStopDiv && div_done) begin
      v_q        <= aux_diff[VrefW-1:0];
      v_borrow_q <= aux_diff[VrefW];
    end
  end

  // Gain results of the current channel.
  logic  gain_commit;
  logic  gain_we;
  gain_t gain_new;
  logic  pend_commit;
  logic  pend_we;
  logic  div_fault;

  assign gain_commit = state_q == DrGainDiv && div_done && v_ok_q && !discard_now;
  assign gain_we = gain_commit && (vref_active_sel == '0 || !div_ovf);
  assign gain_new = (vref_active_sel == '0) ? GainOne : div_quo[GainW-1:0];
  assign pend_commit = state_q == DrPendDiv && div_done && !discard_now && gp_elig_q[ch_q];
  assign pend_we = pend_commit && !div_ovf;
  assign div_fault   = (state_q == DrCheck && count_fault) || (state_q == DrVHigh && !v_ok)
      || (gain_commit && vref_active_sel != '0 && div_ovf) || (pend_commit && div_ovf);

  // HIT-WEIGHTED REFERENCES
  // Each engine takes the V of its channel in the cycle after the sequence has it.
  logic               v_event_q;
  logic               v_event_ok_q;
  ch_t                v_event_ch_q;
  logic  [NumEng-1:0] acc_start;
  ch_t   [NumEng-1:0] acc_ch;
  logic  [NumEng-1:0] acc_final;
  vref_t [NumEng-1:0] acc_vref;
  logic  [NumEng-1:0] acc_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_event_q    <= 1'b0;
      v_event_ok_q <= 1'b0;
      v_event_ch_q <= '0;
    end else begin
      v_event_q    <= (state_q == DrCheck && count_fault) || state_q == DrVHigh;
      v_event_ok_q <= state_q == DrVHigh && v_ok;
      v_event_ch_q <= ch_t'(ch_q);
    end
  end

  for (genvar e = 0; e < NumEng; e++) begin : gen_acc
    ctdc_drift_acc u_acc (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .strobe_i (strobe_q),
        .eng_ch_i (eng_ch_i[e]),
        .collect_i(eng_collect_i[e]),
        .hit_i    (eng_hit_i[e]),
        .done_i   (eng_done_i[e]),
        .sat_i    (eng_sat_i[e]),
        .abort_i  (eng_abort_i[e]),
        .m_i      (eng_m_i[e]),
        .v_valid_i(v_event_q),
        .v_ch_i   (v_event_ch_q),
        .v_ok_i   (v_event_ok_q),
        .v_i      (v_q),
        .start_o  (acc_start[e]),
        .ch_o     (acc_ch[e]),
        .final_o  (acc_final[e]),
        .vref_o   (acc_vref[e]),
        .drop_o   (acc_drop[e])
    );
  end

  // REFERENCES AND GAINS
  logic  [NumCh-1:0] final_q;
  logic  [NumCh-1:0] final_d;
  logic  [NumCh-1:0] shadow_wr;
  logic  [NumCh-1:0] clear_ready;
  logic  [NumCh-1:0] gp_elig_d;
  logic  [NumCh-1:0] gp_done_q;
  logic  [NumCh-1:0] gp_done_d;
  logic  [NumCh-1:0] ready_q;
  logic  [NumCh-1:0] ready_d;
  logic  [NumCh-1:0] no_ref_q;
  logic  [NumCh-1:0] no_ref_d;
  logic  [NumCh-1:0] fault_q;
  logic  [NumCh-1:0] fault_d;
  gain_t [NumCh-1:0] gain_q;
  gain_t [NumCh-1:0] gain_d;
  gain_t [NumCh-1:0] gain_out_q;
  gain_t [NumCh-1:0] gp_q;
  gain_t [NumCh-1:0] gp_d;

  always_comb begin
    vref_d  = vref_q;
    final_d = final_q;
    for (int unsigned c = 0; c < NumCh; c++) begin
      shadow_wr[c] = 1'b0;

      // Collection outcomes
      for (int unsigned e = 0; e < NumEng; e++) begin
        if (acc_ch[e] == ch_t'(c)) begin
          if (acc_final[e]) begin
            vref_d[c][!active_bank_i[c]] = acc_vref[e];
            final_d[c] = 1'b1;
            shadow_wr[c] = 1'b1;
          end
          if (acc_drop[e]) begin
            final_d[c] = 1'b1;
          end
        end
      end

      // After a swap the shadow holds the reference of the table it was swapped out with.
      if (swap_i[c]) begin
        final_d[c] = 1'b1;
      end

      // Collection start
      for (int unsigned e = 0; e < NumEng; e++) begin
        if (acc_start[e] && eng_ch_i[e] == ch_t'(c)) begin
          vref_d[c][!active_bank_i[c]] = '0;
          final_d[c] = 1'b0;
          shadow_wr[c] = 1'b1;
        end
      end

      // Window write
      if (vref_wr_i.valid && vref_wr_i.ch == ch_t'(c)) begin
        vref_d[c][vref_wr_i.bank] = vref_wr_i.wdata;
        if (vref_wr_i.bank != active_bank_i[c]) begin
          final_d[c]   = 1'b1;
          shadow_wr[c] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumCh; c++) begin
      clear_ready[c] = swap_i[c] || !shadow_valid_i[c] || shadow_wr[c];
      gp_d[c] = gp_q[c];
      gp_done_d[c] = gp_done_q[c];
      gp_elig_d[c] = gp_elig_q[c];
      if (capture) begin
        gp_elig_d[c] = shadow_valid_i[c] && final_q[c] && vref_shadow[c] != '0;
      end
      if (pend_we && ch_q == ch_idx_t'(c)) begin
        gp_d[c] = div_quo[GainW-1:0];
        gp_done_d[c] = 1'b1;
      end
      if (clear_ready[c]) begin
        gp_elig_d[c] = 1'b0;
        gp_done_d[c] = 1'b0;
      end
      ready_d[c] = !clear_ready[c] && final_d[c]
          && (vref_d[c][!active_bank_i[c]] == '0 || gp_done_d[c]);

      gain_d[c] = gain_q[c];
      if (swap_i[c]) begin
        gain_d[c] = (vref_shadow[c] == '0) ? GainOne : gp_q[c];
      end else if (gain_we && ch_q == ch_idx_t'(c)) begin
        gain_d[c] = gain_new;
      end
      no_ref_d[c] = vref_d[c][active_bank_i[c]^swap_i[c]] == '0;
      fault_d[c]  = div_fault && ch_q == ch_idx_t'(c);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vref_q    <= '0;
      final_q   <= '1;
      gp_elig_q <= '0;
      gp_done_q <= '0;
      ready_q   <= '0;
      no_ref_q  <= '1;
      fault_q   <= '0;
      for (int unsigned c = 0; c < NumCh; c++) begin
        gp_q[c]       <= GainOne;
        gain_q[c]     <= GainOne;
        gain_out_q[c] <= GainOne;
      end
    end else begin
      vref_q    <= vref_d;
      final_q   <= final_d;
      gp_elig_q <= gp_elig_d;
      gp_done_q <= gp_done_d;
      gp_q      <= gp_d;
      ready_q   <= ready_d;
      no_ref_q  <= no_ref_d;
      fault_q   <= fault_d;
      gain_q    <= gain_d;
      for (int unsigned c = 0; c < NumCh; c++) begin
        gain_out_q[c] <= drift_en_i ? gain_d[c] : GainOne;
      end
    end
  end

  assign gain_o        = gain_out_q;
  assign gain_ready_o  = ready_q & shadow_valid_i;
  assign no_ref_o      = no_ref_q;
  assign drift_fault_o = fault_q;
  assign vref_o        = vref_q;

  // ASSERTIONS
  `CTDC_ASSERT(DriftStrobePeriod_A, strobe_q |-> ##WindowLen strobe_q)
  `CTDC_ASSERT(DriftStrobePulse_A, strobe_q |=> !strobe_q [* WindowLen - 1])
  `CTDC_ASSERT(DriftCaptureIdle_A, mon_valid_q && init_done_i |-> state_q == DrIdle)
  `CTDC_ASSERT(DriftDividerStart_A, div_start |-> !div_busy)
  `CTDC_ASSERT(DriftDividerDone_A,
               div_done |-> state_q inside {DrStartDiv, DrStopDiv, DrGainDiv, DrPendDiv})
  `CTDC_ASSERT(
      DriftDividerWait,
      state_q inside {DrStartDiv, DrStopDiv, DrGainDiv, DrPendDiv} |-> div_busy || div_done)
  `CTDC_ASSERT(DriftNoDiscardedGain_A, gain_we || pend_we |-> !discard_q && !swap_i[ch_q])
  `CTDC_ASSERT_KNOWN(DriftStrobeKnown_A, mon_strobe_o)
  `CTDC_ASSERT_KNOWN(DriftGainKnown_A, gain_o)
  `CTDC_ASSERT_KNOWN(DriftStatusKnown_A, {gain_ready_o, no_ref_o, drift_fault_o})

  for (genvar c = 0; c < NumCh; c++) begin : gen_ch_assert
    `CTDC_ASSERT(DriftReadyShadow_A, gain_ready_o[c] |-> shadow_valid_i[c])
    `CTDC_ASSERT(DriftReadyFinal_A, ready_q[c] |-> final_q[c])
    `CTDC_ASSERT(DriftReadyComputed_A, ready_q[c] && vref_shadow[c] != '0 |-> gp_done_q[c])
    `CTDC_ASSERT(DriftSwapReady_A, swap_i[c] |-> gain_ready_o[c])
    `CTDC_ASSERT(DriftVrefShadowOnly_A,
                 vref_wr_i.valid && vref_wr_i.ch == ch_t'(c) |-> vref_wr_i.bank != active_bank_i[c])
  end

  `CTDC_COVER(DriftSwapDuringDivision_C,
              state_q inside {DrStartDiv, DrStopDiv, DrGainDiv, DrPendDiv} && swap_i[ch_q])
  `CTDC_COVER(DriftZeroCountFault_C,
              state_q == DrCheck && (count_sel.start == '0 || count_sel.stop == '0))
  `CTDC_COVER(DriftGainTooLarge_C, gain_commit && vref_active_sel != '0 && div_ovf)
  `CTDC_COVER(DriftReferenceSet_C, |acc_final)

endmodule
