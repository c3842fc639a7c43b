// Record timestamps rise from one record to the next between APPLY commands.
module ctdc_trig_ts_formal
  import ctdc_pkg::CycW;
  import ctdc_pkg::FracW;
  import ctdc_pkg::TsW;
  import ctdc_pkg::cyc_t;
  import ctdc_pkg::ts_t;
  import ctdc_trig_pkg::*;
  import ctdc_trig_recip_pkg::recip;
(
    input logic       clk_i,
    input logic       rst_ni,
    input front_t     front_i,
    input width_out_t width_i,
    input lanes_t     serial_i,
    input cfg_t       cfg_i,
    input logic       enable_i,
    input logic       arm_i,
    input logic       force_i
);
  localparam int unsigned JudgeDelay = StQual - StFront;
  localparam int unsigned WinnerAge = JudgeDelay + 1;  // cycles from the front register to the winner
  localparam int unsigned SpaceW = 4;
  localparam int unsigned AgeW = 5;
  localparam int unsigned MinCycle = 16;

  winner_t        winner;
  accept_status_t status;
  trig_rec_t      trig;

  ctdc_trig_accept u_accept (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .front_i (front_i),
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

  // TIME BASE AND FRONT CONTRACT
  // The cycle steps by one every cycle and stays clear of 0 and of the 48-bit wrap. Marks are
  // restarts at least ApplyReadyCycle words apart.
  cyc_t              cycle_q;
  logic [AgeW-1:0]   age_q;  // cycles since reset, saturating
  logic [SpaceW-1:0] since_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q      <= '0;
      age_q        <= '0;
      since_mark_q <= SpaceW'(ApplyReadyCycle);
    end else begin
      cycle_q <= front_i.cycle;
      age_q   <= (age_q == '1) ? age_q : age_q + 1'b1;
      if (front_i.mark) begin
        since_mark_q <= '0;
      end else if (since_mark_q != SpaceW'(ApplyReadyCycle)) begin
        since_mark_q <= since_mark_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (front_i.cycle >= cyc_t'(MinCycle) && front_i.cycle != '1);
      assume (age_q == '0 || front_i.cycle == cycle_q + 1'b1);
      assume (!front_i.mark || front_i.restart);
      assume (!front_i.mark || since_mark_q == SpaceW'(ApplyReadyCycle));
    end
  end

  // CROSSING OF THE WINNER
  // The front puts a real winner's samples on either side of its level, which is the input range
  // of the interpolation.
  sample_t x_cur;
  sample_t x_prev;

  assign x_cur  = winner.source[winner.lane];
  assign x_prev = (winner.lane == '0) ? winner.source_prev : winner.source[winner.lane-1'b1];

  always_comb begin
    if (rst_ni && winner.valid && !winner.forced) begin
      if (winner.fall) begin
        assume (x_cur < winner.level && winner.level <= x_prev);
      end else begin
        assume (x_prev < winner.level && winner.level <= x_cur);
      end
    end
  end

  // SAMPLE INTERVAL OF A WINNER
  // A real winner's timestamp lies between sample i - 1 and sample i, a forced one on lane 0.
  ts_t winner_hi;
  ts_t winner_lo;

  assign winner_hi = {winner.cycle, FracW'(0)} + (ts_t'(winner.lane) << PhaseFracW);
  assign winner_lo = winner.forced ? winner_hi : winner_hi - (ts_t'(1) << PhaseFracW);

  // CROSSING NUMBERS
  // n and d of the timestamp formula, for the stages that still carry them.
  localparam int unsigned NumStages = 2;

  sample_t cross_num;
  sample_t cross_den;

  assign cross_num = winner.fall ? x_prev - winner.level : winner.level - x_prev;
  assign cross_den = winner.fall ? x_prev - x_cur : x_cur - x_prev;

  // APPLY BETWEEN WINNERS
  // A winner is new when a marked word was judged since the winner before it.
  logic [JudgeDelay-1:0] mark_q;
  logic                  judged_mark;
  logic                  new_q;

  assign judged_mark = mark_q[JudgeDelay-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
      new_q  <= 1'b1;
    end else begin
      mark_q <= {mark_q[JudgeDelay-2:0], front_i.mark};
      new_q  <= (new_q && !winner.valid) || judged_mark;
    end
  end

  // WINNERS IN FLIGHT
  logic    [InterpStages:1]        stage_valid_q;
  logic    [InterpStages:1]        stage_real_q;
  lane_t   [InterpStages:1]        stage_lane_q;
  sample_t [NumStages:1]           stage_num_q;
  sample_t [NumStages:1]           stage_den_q;
  logic [InterpStages:1]        stage_new_q;
  ts_t  [InterpStages:1]        stage_lo_q;
  ts_t  [InterpStages:1]        stage_hi_q;
  cyc_t [InterpStages:1]        stage_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_real_q  <= '0;
      stage_lane_q  <= '0;
      stage_num_q   <= '0;
      stage_den_q   <= '0;
      stage_new_q   <= '0;
      stage_lo_q    <= '0;
      stage_hi_q    <= '0;
      stage_cycle_q <= '0;
    end else begin
      stage_valid_q[1] <= winner.valid;
      stage_real_q[1]  <= winner.valid && !winner.forced;
      stage_lane_q[1]  <= winner.lane;
      stage_num_q[1]   <= cross_num;
      stage_den_q[1]   <= cross_den;
      stage_new_q[1]   <= new_q;
      stage_lo_q[1]    <= winner_lo;
      stage_hi_q[1]    <= winner_hi;
      stage_cycle_q[1] <= winner.cycle;
      for (int unsigned k = 2; k <= NumStages; k++) begin
        stage_num_q[k] <= stage_num_q[k-1];
        stage_den_q[k] <= stage_den_q[k-1];
      end
      for (int unsigned k = 2; k <= InterpStages; k++) begin
        stage_valid_q[k] <= stage_valid_q[k-1];
        stage_real_q[k]  <= stage_real_q[k-1];
        stage_lane_q[k]  <= stage_lane_q[k-1];
        stage_new_q[k]   <= stage_new_q[k-1];
        stage_lo_q[k]    <= stage_lo_q[k-1];
        stage_hi_q[k]    <= stage_hi_q[k-1];
        stage_cycle_q[k] <= stage_cycle_q[k-1];
      end
    end
  end

  // LAST RECORD
  ts_t last_ts_q;
  ts_t last_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ts_q <= '0;
      last_hi_q <= '0;
    end else if (trig.valid) begin
      last_ts_q <= trig.ts;
      last_hi_q <= stage_hi_q[InterpStages];
    end
  end

  // Upper end of the winner before each stage: the nearest older stage in flight, else the last
  // record. Entry 0 is the one before the winner on the accept output.
  ts_t [InterpStages:0] before_hi;

  always_comb begin
    before_hi[InterpStages] = last_hi_q;
    for (int k = InterpStages - 1; k >= 0; k--) begin
      before_hi[k] = stage_valid_q[k+1] ? stage_hi_q[k+1] : before_hi[k+1];
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      if (winner.valid && !new_q) begin
        WinnerSpacing_A: assert (winner_lo > before_hi[0]);
      end
      if (trig.valid) begin
        TsInSample_A: assert (trig.ts >= stage_lo_q[InterpStages]
                              && trig.ts <= stage_hi_q[InterpStages]);
        if (!stage_new_q[InterpStages]) begin
          TsIncrease_A: assert (trig.ts > last_ts_q);
        end
      end
    end
  end

  // INDUCTION SUPPORT
  // Stages 5 to 7 hold the timestamp in parts, put together here.
  localparam int unsigned HalfW = CycW / 2;

  localparam int unsigned ProductW = SampleW + RecipW;

  ts_t [7:5] stage_ts;
  logic [ProductW-1:0] part_product;

  // Stage 3 holds the product in two halves, so the phase bound is stated on their sum.
  assign part_product = (ProductW'(u_interp.part_q.part_hi) << (RecipW / 2))
      + ProductW'(u_interp.part_q.part_lo);

  assign stage_ts[5] = {u_interp.frac_q.cycle, u_interp.frac_q.frac}
      - (ts_t'(u_interp.frac_q.borrow) << FracW);
  assign stage_ts[6] = {u_interp.low_q.cycle_hi, u_interp.low_q.cycle_lo, u_interp.low_q.frac}
      - (ts_t'(u_interp.low_q.borrow) << (FracW + HalfW));
  assign stage_ts[7] = {u_interp.ts_q.cycle, u_interp.ts_q.frac};

  always_comb begin
    if (rst_ni) begin
      assert (last_ts_q <= last_hi_q);
      assert (u_accept.delay_mark_q == mark_q);
      assert (u_accept.hold_first_q == winner.valid);
      for (int unsigned k = 0; k < JudgeDelay; k++) begin
        assert (!u_accept.delay_valid_q[k] || age_q > AgeW'(k));
        if (age_q > AgeW'(k)) begin
          assert (u_accept.delay_q[k].cycle == front_i.cycle - cyc_t'(k + 1));
        end
      end
      if (winner.valid) begin
        assert (age_q > AgeW'(JudgeDelay));
        assert (winner.cycle == front_i.cycle - cyc_t'(WinnerAge));
      end
      assert (last_hi_q < {front_i.cycle - cyc_t'(WinnerAge + InterpStages), FracW'(0)});
      assert (trig.valid == stage_valid_q[InterpStages]);
      for (int unsigned k = 1; k < InterpStages; k++) begin
        assert (u_interp.valid_q[k-1] == stage_valid_q[k]);
      end
      if (stage_valid_q[1]) begin
        assert (u_interp.diff_q.info.forced == !stage_real_q[1]);
        assert (u_interp.diff_q.lane == stage_lane_q[1]);
        assert (u_interp.diff_q.cycle == stage_cycle_q[1]);
        if (stage_real_q[1]) begin
          assert (u_interp.diff_q.num == stage_num_q[1]);
          assert (u_interp.diff_q.den == stage_den_q[1]);
          assert (stage_num_q[1] <= stage_den_q[1] && stage_den_q[1] != '0);
        end
      end
      if (stage_valid_q[2]) begin
        assert (u_interp.recip_q.info.forced == !stage_real_q[2]);
        assert (u_interp.recip_q.lane == stage_lane_q[2]);
        assert (u_interp.recip_q.cycle == stage_cycle_q[2]);
        if (stage_real_q[2]) begin
          assert (u_interp.recip_q.num == stage_num_q[2]);
          assert (u_interp.recip_q.recip == recip(stage_den_q[2]));
          assert (stage_num_q[2] <= stage_den_q[2] && stage_den_q[2] != '0);
        end
      end
      if (stage_valid_q[3]) begin
        assert (u_interp.part_q.info.forced == !stage_real_q[3]);
        assert (u_interp.part_q.lane == stage_lane_q[3]);
        assert (u_interp.part_q.cycle == stage_cycle_q[3]);
        if (stage_real_q[3]) begin
          assert (part_product[ProductW-1:RecipShift] <= (ProductW-RecipShift)'(1 << PhaseFracW));
        end
      end
      if (stage_valid_q[4]) begin
        assert (u_interp.phase_q.info.forced == !stage_real_q[4]);
        assert (u_interp.phase_q.lane == stage_lane_q[4]);
        assert (u_interp.phase_q.cycle == stage_cycle_q[4]);
        if (stage_real_q[4]) begin
          assert (u_interp.phase_q.phase <= phase_t'(1 << PhaseFracW));
        end
      end
      if (stage_valid_q[5]) begin
        assert (u_interp.frac_q.info.forced == !stage_real_q[5]);
        assert (stage_ts[5] >= stage_lo_q[5] && stage_ts[5] <= stage_hi_q[5]);
      end
      if (stage_valid_q[6]) begin
        assert (u_interp.low_q.info.forced == !stage_real_q[6]);
        assert (stage_ts[6] >= stage_lo_q[6] && stage_ts[6] <= stage_hi_q[6]);
      end
      if (stage_valid_q[7]) begin
        assert (u_interp.ts_q.info.forced == !stage_real_q[7]);
        assert (stage_ts[7] >= stage_lo_q[7] && stage_ts[7] <= stage_hi_q[7]);
      end
      for (int unsigned k = 1; k <= InterpStages; k++) begin
        if (stage_valid_q[k]) begin
          assert (stage_cycle_q[k] == front_i.cycle - cyc_t'(WinnerAge + k));
          assert (stage_hi_q[k] == {stage_cycle_q[k], FracW'(0)}
                  + (ts_t'(stage_lane_q[k]) << PhaseFracW));
          assert (stage_lo_q[k] == stage_hi_q[k]
                  - (stage_real_q[k] ? ts_t'(1) << PhaseFracW : '0));
          assert (stage_real_q[k] || stage_lane_q[k] == '0);
          assert (stage_lo_q[k] <= stage_hi_q[k]);
          assert (stage_hi_q[k] < {stage_cycle_q[k] + 1'b1, FracW'(0)});
          assert (stage_lo_q[k] >= {stage_cycle_q[k], FracW'(0)} - (ts_t'(1) << PhaseFracW));
          if (!stage_new_q[k]) begin
            assert (stage_lo_q[k] > before_hi[k]);
          end
        end
      end
    end
  end

endmodule
