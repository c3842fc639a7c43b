// Front states and crossings against the hysteresis comparator run one sample at a time.
module ctdc_trig_front_formal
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
    input logic              apply_i
);
  localparam int unsigned NumLevels = 3;

  front_t front;
  logic   gap;

  ctdc_trig_front #(
      .NumCh(NumCh)
  ) u_dut (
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

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // INPUT REGISTER
  word_t [NumCh-1:0] in_word_q;
  logic              in_valid_q;
  logic              in_mark_q;
  logic              prev_valid_q;  // valid of the word prior the one held
  logic              restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_word_q    <= '0;
      in_valid_q   <= 1'b0;
      in_mark_q    <= 1'b0;
      prev_valid_q <= 1'b0;
    end else begin
      in_word_q    <= adc_word_i;
      in_valid_q   <= adc_valid_i;
      in_mark_q    <= apply_i;
      prev_valid_q <= in_valid_q;
    end
  end

  assign restart = in_mark_q || (in_valid_q && !prev_valid_q);

  // SETTINGS
  // The marked word uses the active set, and every later word the copy taken with it.
  cfg_t copy_q;
  cfg_t cfg;

  assign cfg = in_mark_q ? cfg_i : copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= CfgReset;
    end else if (in_mark_q) begin
      copy_q <= cfg_i;
    end
  end

  // A marked set passed the APPLY check.
  always_comb begin
    if (rst_ni && in_mark_q) begin
      assume (cfg_i.level_a.hyst <= cfg_i.level_a.thresh);
      assume (cfg_i.level_b.hyst <= cfg_i.level_b.thresh);
      assume (cfg_i.level_c.hyst <= cfg_i.level_c.thresh);
      assume (32'(cfg_i.primary) < NumCh);
      assume (32'(cfg_i.clock_src) < NumCh);
    end
  end

  // SOURCES AND LEVELS
  // The decisions below read the unit's own selected words and levels, which are checked against
  // the selection made here, so that both compare the same signals.
  level_t [NumLevels-1:0] level;
  word_t  [NumLevels-1:0] sample;
  word_t                  source;

  assign level[0]  = cfg.level_a;
  assign level[1]  = cfg.level_b;
  assign level[2]  = cfg.level_c;
  assign sample[0] = in_word_q[cfg.primary[0+:$clog2(NumCh)]];
  assign sample[1] = sample[0];
  assign sample[2] = in_word_q[cfg.clock_src[0+:$clog2(NumCh)]];
  assign source    = (cfg.mode == ModePattern) ? sample[2] : sample[0];

  always_comb begin
    if (rst_ni) begin
      LevelSelect_A: assert (u_dut.level == level);
      WordSelect_A: assert (u_dut.level_word == sample);
    end
  end

  // DECISIONS
  // High at or above T, low below T - H, where H <= T holds for every set that passed APPLY. The
  // first sample of a restart word always decides, from the sample alone.
  lanes_t [NumLevels-1:0] high;
  lanes_t [NumLevels-1:0] low;

  always_comb begin
    for (int unsigned lv = 0; lv < NumLevels; lv++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        high[lv][lane] = u_dut.level_word[lv][lane] >= u_dut.level[lv].thresh;
        low[lv][lane]  = u_dut.level_word[lv][lane] < u_dut.level[lv].thresh - u_dut.level[lv].hyst;
      end
      if (restart) low[lv][0] = !high[lv][0];
    end
  end

  lanes_t [NumLevels-1:0] high_q;
  lanes_t [NumLevels-1:0] low_q;
  logic                   dec_valid_q;
  logic                   dec_restart_q;
  word_t                  dec_source_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q        <= '0;
      low_q         <= '0;
      dec_valid_q   <= 1'b0;
      dec_restart_q <= 1'b0;
      dec_source_q  <= '0;
    end else begin
      high_q        <= high;
      low_q         <= low;
      dec_valid_q   <= in_valid_q;
      dec_restart_q <= restart;
      dec_source_q  <= source;
    end
  end

  // SEQUENTIAL COMPARATOR
  // The state before lane 0 is the model's own state after the previous word.
  level_cross_t [NumLevels-1:0] model;
  level_cross_t [NumLevels-1:0] expect_q;
  word_t                        source_q;

  always_comb begin
    for (int unsigned lv = 0; lv < NumLevels; lv++) begin
      logic held;
      logic prior;
      held = expect_q[lv].state[Lanes-1];
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        prior = held;
        if (high_q[lv][lane]) begin
          held = 1'b1;
        end else if (low_q[lv][lane]) begin
          held = 1'b0;
        end
        model[lv].state[lane] = held;
        model[lv].rise[lane]  = dec_valid_q && !(dec_restart_q && lane == 0) && held && !prior;
        model[lv].fall[lane]  = dec_valid_q && !(dec_restart_q && lane == 0) && !held && prior;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
      source_q <= '0;
    end else begin
      expect_q <= model;
      source_q <= dec_source_q;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      StateA_A: assert (front.a.state == expect_q[0].state);
      RiseA_A: assert (front.a.rise == expect_q[0].rise);
      FallA_A: assert (front.a.fall == expect_q[0].fall);
      StateB_A: assert (front.b.state == expect_q[1].state);
      RiseB_A: assert (front.b.rise == expect_q[1].rise);
      FallB_A: assert (front.b.fall == expect_q[1].fall);
      StateC_A: assert (front.c.state == expect_q[2].state);
      RiseC_A: assert (front.c.rise == expect_q[2].rise);
      FallC_A: assert (front.c.fall == expect_q[2].fall);
      Source_A: assert (front.source == source_q);
    end
  end

  // INDUCTION SUPPORT
  always_comb begin
    if (rst_ni) begin
      assert (u_dut.set_q == high_q);
      assert (u_dut.clear_q == low_q);
      assert (u_dut.dec_valid_q == dec_valid_q);
      assert (u_dut.dec_restart_q == dec_restart_q);
      assert (u_dut.source_q == dec_source_q);
      assert (u_dut.word_q == in_word_q);
      assert (u_dut.valid_q == in_valid_q);
      assert (u_dut.mark_q == in_mark_q);
      assert (u_dut.restart_q == restart);
      assert (u_dut.copy_q.mode == copy_q.mode);
      assert (u_dut.copy_q.primary == copy_q.primary);
      assert (u_dut.copy_q.clock_src == copy_q.clock_src);
      assert (u_dut.copy_q.level_a == copy_q.level_a);
      assert (u_dut.copy_q.level_b == copy_q.level_b);
      assert (u_dut.copy_q.level_c == copy_q.level_c);
      assert (32'(copy_q.primary) < NumCh);
      assert (32'(copy_q.clock_src) < NumCh);
      assert (copy_q.level_a.hyst <= copy_q.level_a.thresh);
      assert (copy_q.level_b.hyst <= copy_q.level_b.thresh);
      assert (copy_q.level_c.hyst <= copy_q.level_c.thresh);
    end
  end

endmodule
