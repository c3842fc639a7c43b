// Unit testbench of the serial pattern qualifier against a sample-by-sample shift register.
module tb_ctdc_trig_serial;
  import ctdc_trig_pkg::*;

  // Loop indices and random draws are wider than the fields they fill.
  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned Latency = StQual - StFront;
  localparam int unsigned NumWords = 48000;
  localparam int unsigned ResetWord = NumWords / 2;
  localparam int unsigned MaxCycles = NumWords + 200;

  // CLOCK AND DUT
  logic   clk;
  logic   rst_n;
  front_t front;
  cfg_t   cfg;
  lanes_t serial;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ctdc_trig_serial u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .front_i (front),
      .cfg_i   (cfg),
      .serial_o(serial)
  );

  `include "ctdc_tb_rng.svh"

  function automatic logic [63:0] rnd64();
    return {rnd(), rnd()};
  endfunction

  // COUNTS
  int          match_count;
  int          spanning_count;  // matches that need bits of an earlier word
  int          suppressed_count;  // pattern equal but too few bits
  int          full_words;
  int          words_checked;
  int          errors;
  int          cycle;

  // REFERENCE MODEL
  // Settings as the unit should see them, loaded at the marked word.
  logic [63:0] model_pattern;
  logic [63:0] model_mask;
  logic        model_clock_fall;
  int          model_need;
  logic [63:0] model_history;
  int          model_bits;

  function automatic int highest_bit_plus_one(logic [63:0] mask);
    for (int b = 63; b >= 0; b--) begin
      if (mask[b]) begin
        return b + 1;
      end
    end
    return 0;
  endfunction

  // Shifts in one bit per clock crossing, lane by lane, and flags every crossing that matches.
  function automatic lanes_t model_word(front_t word);
    lanes_t expect_lanes;
    logic   clock_bit;
    int     taken;
    expect_lanes = '0;
    taken        = 0;
    if (word.restart) begin
      model_history = '0;
      model_bits    = 0;
    end
    if (!word.valid) begin
      return expect_lanes;
    end
    for (int l = 0; l < int'(Lanes); l++) begin
      clock_bit = model_clock_fall ? word.c.fall[l] : word.c.rise[l];
      if (clock_bit) begin
        model_history = {model_history[62:0], word.a.state[l]};
        taken++;
        if (model_bits < 64) begin
          model_bits++;
        end
        if (((model_history ^ model_pattern) & model_mask) == '0 && model_bits >= model_need) begin
          expect_lanes[l] = 1'b1;
          match_count++;
          if (model_need > taken) begin
            spanning_count++;
          end
        end else if (((model_history ^ model_pattern) & model_mask) == '0) begin
          suppressed_count++;
        end
      end
    end
    return expect_lanes;
  endfunction

  // STIMULUS STATE

  logic   clock_state;  // level C state after the last sample
  logic   prev_valid;
  int     density;  // percent chance that level C changes on a sample
  bit     replay;  // data bits follow the pattern, from its oldest masked bit down
  int     replay_bit;
  int     flip_percent;
  int     invalid_percent;
  int     restart_percent;
  int     mark_wait;  // words until the mark, -1 when none is pending
  int     cool;  // words before the next settings change
  cfg_t   pending_cfg;
  lanes_t expect_q                                                                 [$];

  function automatic cfg_t random_cfg();
    cfg_t        next;
    int unsigned kind;
    int unsigned top;
    next = '0;
    for (int b = 0; b < $bits(cfg_t); b += 32) begin
      next = next ^ (cfg_t'(rnd()) << b);
    end
    next.pattern = rnd64();
    kind         = rnd_range(0, 6);
    case (kind)
      0: next.mask = '0;
      1: next.mask = '1;
      2: next.mask = rnd64() | 64'h8000_0000_0000_0000;
      3: begin
        top       = rnd_range(0, 7);
        next.mask = (rnd64() & ((64'd1 << top) - 1)) | (64'd1 << top);
      end
      4: begin
        top       = rnd_range(8, 62);
        next.mask = (rnd64() & ((64'd1 << top) - 1)) | (64'd1 << top);
      end
      5: next.mask = 64'd1 << rnd_range(0, 63);
      default: begin
        top       = rnd_range(16, 63);
        next.mask = (64'd1 << top) | ((64'd1 << top) - 1);
      end
    endcase
    return next;
  endfunction

  // A new settings epoch also draws the shape of the signal.
  task automatic draw_shape();
    case (rnd_range(
        0, 4
    ))
      0: density = 100;
      1: density = rnd_range(70, 100);
      2: density = rnd_range(20, 70);
      3: density = rnd_range(1, 20);
      default: density = rnd_range(0, 100);
    endcase
    replay          = chance(70);
    flip_percent    = chance(50) ? 0 : rnd_range(1, 3);
    invalid_percent = chance(70) ? 0 : rnd_range(1, 20);
    restart_percent = chance(70) ? 0 : rnd_range(1, 5);
  endtask

  function automatic front_t make_word(int unsigned index);
    front_t word;
    logic   state;
    logic   prev;
    lanes_t clock_lanes;
    int     crossings;

    word             = '0;
    word.cycle       = '0;
    word.cycle       = {rnd(), rnd()};
    word.b           = {rnd(), rnd(), rnd()};
    word.source      = {rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()};
    word.source_prev = sample_t'(rnd());
    word.valid       = !chance(invalid_percent);
    word.restart     = word.valid && (!prev_valid || chance(restart_percent));

    // Mark and settings change
    if (mark_wait == 0) begin
      word.mark        = 1'b1;
      word.restart     = 1'b1;
      mark_wait        = -1;
      model_pattern    = cfg.pattern;
      model_mask       = cfg.mask;
      model_clock_fall = cfg.clock_fall;
      model_need       = highest_bit_plus_one(cfg.mask);
      replay_bit       = model_need - 1;
      cool             = rnd_range(Latency + 1, 400);
    end
    prev_valid = word.valid;

    // Level C, either slope at most every second sample
    prev = clock_state;
    for (int l = 0; l < int'(Lanes); l++) begin
      if (l == 0 && word.restart) begin
        state = rnd() [0];
      end else begin
        state = chance(density) ? !prev : prev;
      end
      word.c.state[l] = state;
      if (!(l == 0 && word.restart)) begin
        word.c.rise[l] = state && !prev;
        word.c.fall[l] = !state && prev;
      end
      prev = state;
    end
    clock_state = prev;

    // Level A data, replaying the pattern where asked
    word.a = {rnd(), rnd(), rnd()};
    clock_lanes = model_clock_fall ? word.c.fall : word.c.rise;
    crossings = $countones(clock_lanes);
    if (word.valid && crossings == int'(MaxBits)) begin
      full_words++;
    end
    if (word.restart) begin
      replay_bit = model_need - 1;
    end
    for (int l = 0; l < int'(Lanes); l++) begin
      if (replay && clock_lanes[l] && word.valid && model_need > 0) begin
        word.a.state[l] = model_pattern[replay_bit] ^ chance(flip_percent);
        replay_bit = (replay_bit == 0) ? model_need - 1 : replay_bit - 1;
      end
    end
    return word;
  endfunction

  // RUN
  task automatic reset_model(int unsigned idle_words);
    model_pattern    = '0;
    model_mask       = '0;
    model_clock_fall = 1'b0;
    model_need       = 0;
    model_history    = '0;
    model_bits       = 0;
    prev_valid       = 1'b0;
    mark_wait        = -1;
    cool             = rnd_range(1, 50);
    expect_q.delete();
    for (int unsigned s = 0; s < idle_words; s++) begin
      expect_q.push_back('0);
    end
  endtask

  task automatic check_output();
    lanes_t expected;
    expected = expect_q.pop_front();
    words_checked++;
    if (serial !== expected) begin
      errors++;
      if (errors <= 20) begin
        $display("cycle %0d: serial_o %08h, expected %08h", cycle, serial, expected);
      end
    end
  endtask

  initial begin
    int unsigned seed;
    front_t      word;

    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    rng_seed(32'h9E37_79B9, seed);

    match_count      = 0;
    spanning_count   = 0;
    suppressed_count = 0;
    full_words       = 0;
    words_checked    = 0;
    errors           = 0;
    clock_state      = 1'b0;
    front            = '0;
    cfg              = '0;
    rst_n            = 1'b0;
    reset_model(Latency);
    draw_shape();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned index = 0; index < NumWords; index++) begin
      @(negedge clk);
      check_output();

      // A reset in the middle returns the unit to the reset settings.
      if (index == ResetWord) begin
        rst_n = 1'b0;
        front = '0;
        cfg   = '0;
        reset_model(Latency - 1);
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end

      // Settings change a few words ahead of their mark
      if (mark_wait > 0) begin
        mark_wait--;
      end else if (mark_wait < 0) begin
        if (cool > 0) begin
          cool--;
        end else begin
          pending_cfg = random_cfg();
          cfg         = pending_cfg;
          mark_wait   = rnd_range(0, 3);
          draw_shape();
        end
      end

      word  = make_word(index);
      front = word;
      expect_q.push_back(model_word(word));
    end
    repeat (Latency) begin
      @(negedge clk);
      check_output();
    end

    $display("words checked %0d, matches %0d, across words %0d", words_checked, match_count,
             spanning_count);
    $display("held back by the bit count %0d, words with 16 clock crossings %0d", suppressed_count,
             full_words);
    if (match_count == 0 || spanning_count == 0 || suppressed_count == 0 || full_words == 0) begin
      $display("stimulus missed a corner case");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d", errors);
    end
    $finish;
  end

  // WATCHDOG
  ctdc_tb_watchdog #(
      .MaxCycles(MaxCycles)
  ) u_watchdog (
      .clk_i  (clk),
      .cycle_o(cycle)
  );

endmodule
