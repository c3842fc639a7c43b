// Input register to trigger record: one record per accepted trigger, L_TRIG cycles after its word.
module ctdc_trig_latency_formal
  import ctdc_pkg::CycW;
  import ctdc_pkg::FracW;
  import ctdc_pkg::cyc_t;
  import ctdc_trig_pkg::*;
#(
    parameter int unsigned NumCh = 2
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              adc_valid_i,
    input cyc_t              adc_cycle_i,
    input word_t [NumCh-1:0] adc_word_i,
    input cfg_t              cfg_i,
    input logic              apply_i,
    input width_out_t        width_i,
    input lanes_t            serial_i,
    input logic              enable_i,
    input logic              arm_i,
    input logic              force_i
);
  localparam int unsigned WinnerDelay = StAccept - StInput;
  localparam int unsigned SpaceW = 4;

  // UNITS
  // The qualifier outputs are free, so the timing holds whatever flags they raise.
  front_t         front;
  logic           gap;
  winner_t        winner;
  accept_status_t status;
  trig_rec_t      trig;

  ctdc_trig_front #(
      .NumCh(NumCh)
  ) u_front (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .adc_valid_i(adc_valid_i),
      .adc_cycle_i(adc_cycle_i),
      .adc_word_i (adc_word_i),
      .cfg_i      (cfg_i),
      .apply_i    (apply_i),
      .front_o    (front),
      .gap_o      (gap)
  );

  ctdc_trig_accept u_accept (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .front_i (front),
      .width_i (width_i),
      .serial_i(serial_i),
      .cfg_i   (cfg_i),
      .enable_i(enable_i),
      .arm_i   (arm_i),
      .force_i (force_i),
      .winner_o(winner),
      .status_o(status)
  );

  ctdc_trig_interp u_interp (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .winner_i(winner),
      .trig_o  (trig)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // REGISTER FILE CONTRACT
  // The active set changes only with the APPLY pulse, at most once in ApplyReadyCycle cycles.
  cfg_t              cfg_q;
  logic [SpaceW-1:0] since_apply_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q         <= CfgReset;
      since_apply_q <= SpaceW'(ApplyReadyCycle);
    end else begin
      cfg_q <= cfg_i;
      if (apply_i) begin
        since_apply_q <= '0;
      end else if (since_apply_q != SpaceW'(ApplyReadyCycle)) begin
        since_apply_q <= since_apply_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (apply_i || cfg_i == cfg_q);
      assume (!apply_i || since_apply_q == SpaceW'(ApplyReadyCycle));
      assume (cfg_i.holdoff >= holdoff_t'(HoldoffMin));
    end
  end

  // WORDS AND WINNERS IN FLIGHT
  // Row k holds the input register of k cycles ago, and the winner of k cycles ago.
  logic    [LTrig:0]          word_valid_q;
  cyc_t    [LTrig:0]          word_cycle_q;
  logic    [InterpStages:1]   win_valid_q;
  logic    [InterpStages:1]   win_forced_q;
  seq_t    [InterpStages:1]   win_seq_q;
  mode_e   [InterpStages:1]   win_mode_q;
  cyc_t    [InterpStages:1]   win_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= '0;
      word_cycle_q <= '0;
      win_valid_q  <= '0;
      win_forced_q <= '0;
      win_seq_q    <= '0;
      win_mode_q   <= {InterpStages{ModeEdge}};
      win_cycle_q  <= '0;
    end else begin
      word_valid_q[0] <= adc_valid_i;
      word_cycle_q[0] <= adc_cycle_i;
      for (int unsigned k = 1; k <= LTrig; k++) begin
        word_valid_q[k] <= word_valid_q[k-1];
        word_cycle_q[k] <= word_cycle_q[k-1];
      end
      win_valid_q[1]  <= winner.valid;
      win_forced_q[1] <= winner.valid && winner.forced;
      win_seq_q[1]    <= winner.seq;
      win_mode_q[1]   <= winner.mode;
      win_cycle_q[1]  <= winner.cycle;
      for (int unsigned k = 2; k <= InterpStages; k++) begin
        win_valid_q[k]  <= win_valid_q[k-1];
        win_forced_q[k] <= win_forced_q[k-1];
        win_seq_q[k]    <= win_seq_q[k-1];
        win_mode_q[k]   <= win_mode_q[k-1];
        win_cycle_q[k]  <= win_cycle_q[k-1];
      end
    end
  end

  // PROPERTIES
  cyc_t record_cycle;

  assign record_cycle = trig.ts[FracW+:CycW];

  always_comb begin
    if (rst_ni) begin
      WinnerOfWord_A: assert (!winner.valid || word_valid_q[WinnerDelay]);
      WinnerCycle_A: assert (!winner.valid || winner.cycle == word_cycle_q[WinnerDelay]);
      RecordPerWinner_A: assert (trig.valid == win_valid_q[InterpStages]);
      RecordOfWord_A: assert (!trig.valid || word_valid_q[LTrig]);
      if (trig.valid) begin
        RecordFields_A: assert (trig.seq == win_seq_q[InterpStages]
                                && trig.mode == win_mode_q[InterpStages]
                                && trig.forced == win_forced_q[InterpStages]);
        if (trig.forced) begin
          ForcedTs_A: assert (trig.ts == {word_cycle_q[LTrig], FracW'(0)});
        end else begin
          RealTsCycle_A: assert (record_cycle == word_cycle_q[LTrig]
                                 || record_cycle == word_cycle_q[LTrig] - 1'b1);
        end
      end
    end
  end

  // INDUCTION SUPPORT
  // Every stage holds the valid and cycle of the word or winner of the matching row.
  always_comb begin
    if (rst_ni) begin
      assert (u_front.valid_q == word_valid_q[0]);
      assert (u_front.cycle_q == word_cycle_q[0]);
      assert (u_front.dec_valid_q == word_valid_q[1]);
      assert (u_front.dec_cycle_q == word_cycle_q[1]);
      assert (front.valid == word_valid_q[StFront]);
      assert (front.cycle == word_cycle_q[StFront]);
      for (int unsigned k = 0; k < StQual - StFront; k++) begin
        assert (u_accept.delay_valid_q[k] == word_valid_q[StFront+k+1]);
        if (u_accept.delay_valid_q[k]) begin
          assert (u_accept.delay_q[k].cycle == word_cycle_q[StFront+k+1]);
        end
      end
      for (int unsigned k = 0; k < InterpStages - 1; k++) begin
        assert (u_interp.valid_q[k] == win_valid_q[k+1]);
      end
      if (win_valid_q[1]) begin
        assert (u_interp.diff_q.cycle == win_cycle_q[1]);
        assert (u_interp.diff_q.info.forced == win_forced_q[1]);
        assert (u_interp.diff_q.info.seq == win_seq_q[1]);
        assert (u_interp.diff_q.info.mode == win_mode_q[1]);
      end
      if (win_valid_q[2]) begin
        assert (u_interp.recip_q.cycle == win_cycle_q[2]);
        assert (u_interp.recip_q.info.forced == win_forced_q[2]);
        assert (u_interp.recip_q.info.seq == win_seq_q[2]);
        assert (u_interp.recip_q.info.mode == win_mode_q[2]);
      end
      if (win_valid_q[3]) begin
        assert (u_interp.part_q.cycle == win_cycle_q[3]);
        assert (u_interp.part_q.info.forced == win_forced_q[3]);
        assert (u_interp.part_q.info.seq == win_seq_q[3]);
        assert (u_interp.part_q.info.mode == win_mode_q[3]);
      end
      if (win_valid_q[4]) begin
        assert (u_interp.phase_q.cycle == win_cycle_q[4]);
        assert (u_interp.phase_q.info.forced == win_forced_q[4]);
        assert (u_interp.phase_q.info.seq == win_seq_q[4]);
        assert (u_interp.phase_q.info.mode == win_mode_q[4]);
      end
      if (win_valid_q[5]) begin
        assert (u_interp.frac_q.cycle == win_cycle_q[5]);
        assert (u_interp.frac_q.info.forced == win_forced_q[5]);
        assert (u_interp.frac_q.info.seq == win_seq_q[5]);
        assert (u_interp.frac_q.info.mode == win_mode_q[5]);
        assert (!u_interp.frac_q.borrow || !win_forced_q[5]);
        assert (!win_forced_q[5] || u_interp.frac_q.frac == '0);
      end
      if (win_valid_q[6]) begin
        assert (u_interp.low_q.cycle_hi == win_cycle_q[6][CycW-1:CycW/2]);
        assert ({u_interp.low_q.borrow, u_interp.low_q.cycle_lo}
                == {1'b0, win_cycle_q[6][CycW/2-1:0]}
                || {u_interp.low_q.borrow, u_interp.low_q.cycle_lo}
                == {1'b0, win_cycle_q[6][CycW/2-1:0]} - 1'b1);
        assert (u_interp.low_q.info.forced == win_forced_q[6]);
        assert (u_interp.low_q.info.seq == win_seq_q[6]);
        assert (u_interp.low_q.info.mode == win_mode_q[6]);
        if (win_forced_q[6]) begin
          assert ({u_interp.low_q.cycle_hi, u_interp.low_q.cycle_lo} == win_cycle_q[6]);
          assert (!u_interp.low_q.borrow && u_interp.low_q.frac == '0);
        end
      end
      if (win_valid_q[7]) begin
        assert (u_interp.ts_q.cycle == win_cycle_q[7] || u_interp.ts_q.cycle == win_cycle_q[7] - 1'b1);
        assert (u_interp.ts_q.info.forced == win_forced_q[7]);
        assert (u_interp.ts_q.info.seq == win_seq_q[7]);
        assert (u_interp.ts_q.info.mode == win_mode_q[7]);
        if (win_forced_q[7]) begin
          assert (u_interp.ts_q.cycle == win_cycle_q[7] && u_interp.ts_q.frac == '0);
        end
      end
      for (int unsigned k = 1; k <= InterpStages; k++) begin
        assert (!win_valid_q[k] || word_valid_q[WinnerDelay+k]);
        assert (!win_valid_q[k] || win_cycle_q[k] == word_cycle_q[WinnerDelay+k]);
      end
    end
  end

endmodule
