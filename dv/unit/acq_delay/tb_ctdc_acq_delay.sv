// Unit testbench of the acquisition delay line against a history of the presented words.
module tb_ctdc_acq_delay;
  import ctdc_pkg::cyc_t;
  import ctdc_trig_pkg::word_t;
  import ctdc_acq_pkg::*;

  // Random draws are wider than the fields they fill.
  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned WideCh = 4;
  localparam int unsigned NarrowCh = 2;
  localparam int unsigned NumEpochs = 48;
  localparam int unsigned HistDepth = 256;
  localparam int unsigned MaxCycles = 200_000;
  localparam int unsigned NumClasses = 8;

  // CLOCK AND DUTS
  logic                        clk;
  logic                        rst_n;
  logic                        adc_valid;
  cyc_t                        adc_cycle;
  word_t        [  WideCh-1:0] adc_word;
  delay_t                      delay;
  logic                        delay_load;
  logic                        paused;
  stream_info_t                wide_info;
  word_t        [  WideCh-1:0] wide_word;
  stream_info_t                narrow_info;
  word_t        [NarrowCh-1:0] narrow_word;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ctdc_acq_delay #(
      .NumCh(WideCh)
  ) u_wide (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .adc_valid_i (adc_valid),
      .adc_cycle_i (adc_cycle),
      .adc_word_i  (adc_word),
      .delay_i     (delay),
      .delay_load_i(delay_load),
      .paused_i    (paused),
      .info_o      (wide_info),
      .word_o      (wide_word)
  );

  ctdc_acq_delay #(
      .NumCh(NarrowCh)
  ) u_narrow (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .adc_valid_i (adc_valid),
      .adc_cycle_i (adc_cycle),
      .adc_word_i  (adc_word[NarrowCh-1:0]),
      .delay_i     (delay),
      .delay_load_i(delay_load),
      .paused_i    (paused),
      .info_o      (narrow_info),
      .word_o      (narrow_word)
  );

  `include "ctdc_tb_rng.svh"

  function automatic cyc_t rnd_cycle();
    return {rnd(), rnd()};
  endfunction

  function automatic word_t rnd_word();
    word_t word;
    for (int unsigned k = 0; k < $bits(word_t) / 32; k++) begin
      word[k*4+:4] = rnd();
    end
    return word;
  endfunction

  // REFERENCE MODEL
  // Every presented word by its cycle number since reset, and the first cycle whose words pass.
  // A word's contiguity is decided as it is presented: its predecessor is the word of the cycle
  // before, or with paused input the newest valid word since the run start.
  logic               hist_valid                                          [ HistDepth];
  logic               hist_cont                                           [ HistDepth];
  cyc_t               hist_cycle                                          [ HistDepth];
  word_t [WideCh-1:0] hist_word                                           [ HistDepth];
  int                 now;
  int                 start;
  bit                 held_valid;  // newest valid word since the run start, before this cycle
  cyc_t               held_cycle;

  // COUNTS
  int                 errors;
  int                 checked_valid;
  int                 checked_cont;
  int                 checked_gap;
  int                 primed_out;  // valid words held back by the priming
  int                 class_valid                                         [NumClasses];
  int                 wrap_cont;
  int                 pause_cont;  // contiguous after a pause
  int                 pause_jump;  // not contiguous after a pause
  int                 pause_lengths                                       [     8];
  int                 mode_changes;  // paused input switched with words in the line
  int                 loads_running;
  int                 resets;
  int                 cycle;

  function automatic int class_of(delay_t value);
    case (value)
      7'd0: return 0;
      7'd1: return 1;
      7'd2: return 2;
      7'd3: return 3;
      7'd126: return 6;
      7'd127: return 7;
      default: return value[0] ? 4 : 5;
    endcase
  endfunction

  function automatic delay_t delay_of_class(int klass);
    case (klass)
      0: return 7'd0;
      1: return 7'd1;
      2: return 7'd2;
      3: return 7'd3;
      4: return delay_t'(2 * rnd_range(2, 62) + 1);
      5: return delay_t'(2 * rnd_range(2, 62));
      6: return 7'd126;
      default: return 7'd127;
    endcase
  endfunction

  task automatic report(string what, int expected_value, int actual);
    errors++;
    if (errors <= 20) begin
      $display("cycle %0d (DELAY %0d, start %0d): %s %0h, expected %0h", now, delay, start, what,
               actual, expected_value);
    end
  endtask

  // Checks both lines against the word presented DELAY + 2 cycles ago.
  task automatic check_outputs();
    int           q;
    int           slot;
    int           prev_slot;
    bit           pass;
    stream_info_t expected;

    q        = now - int'(DelayBase) - int'(delay);
    pass     = q >= start;
    expected = '0;
    if (pass) begin
      slot = q % HistDepth;
      prev_slot = (q + HistDepth - 1) % HistDepth;
      expected.valid = hist_valid[slot];
      expected.cycle = hist_cycle[slot];
      expected.cont  = hist_cont[slot];
      if (paused && hist_valid[slot] && q - 1 >= start && !hist_valid[prev_slot]) begin
        if (hist_cont[slot]) begin
          pause_cont++;
        end else begin
          pause_jump++;
        end
      end
    end else if (q >= 0 && hist_valid[q%HistDepth]) begin
      primed_out++;
    end

    if (wide_info.valid !== expected.valid) report("wide valid", expected.valid, wide_info.valid);
    if (narrow_info.valid !== expected.valid) begin
      report("narrow valid", expected.valid, narrow_info.valid);
    end
    if (wide_info.cont !== expected.cont) report("wide cont", expected.cont, wide_info.cont);
    if (narrow_info.cont !== expected.cont) begin
      report("narrow cont", expected.cont, narrow_info.cont);
    end
    if (!expected.valid) begin
      checked_gap++;
      return;
    end

    checked_valid++;
    class_valid[class_of(delay)]++;
    if (expected.cont) begin
      checked_cont++;
      if (expected.cycle == '0) begin
        wrap_cont++;
      end
    end
    if (wide_info.cycle !== expected.cycle) begin
      report("wide cycle", int'(expected.cycle[31:0]), int'(wide_info.cycle[31:0]));
    end
    if (narrow_info.cycle !== expected.cycle) begin
      report("narrow cycle", int'(expected.cycle[31:0]), int'(narrow_info.cycle[31:0]));
    end
    for (int unsigned c = 0; c < WideCh; c++) begin
      if (wide_word[c] !== hist_word[slot][c]) begin
        report($sformatf("wide word %0d", c), int'(hist_word[slot][c][3:0]),
               int'(wide_word[c][3:0]));
      end
    end
    for (int unsigned c = 0; c < NarrowCh; c++) begin
      if (narrow_word[c] !== hist_word[slot][c]) begin
        report($sformatf("narrow word %0d", c), int'(hist_word[slot][c][3:0]),
               int'(narrow_word[c][3:0]));
      end
    end
  endtask

  // STIMULUS
  // Paced patterns send one word every D cycles, as the decimator does, with longer pauses,
  // shorter ones and jumps mixed in.
  bit paced;
  int pace;
  int pace_left;
  int pause_left;
  int pause_run;  // cycles since the last valid word
  int valid_percent;
  int jump_percent;
  int wild_percent;  // jumps to any cycle
  int load_wait;  // cycles to the next load, -1 when none is pending
  bit load_same;  // the next load keeps DELAY
  delay_t pending_delay;
  bit apply_delay;
  cyc_t next_cycle;

  task automatic draw_pattern();
    case (rnd_range(
        0, 4
    ))
      0: valid_percent = 100;
      1: valid_percent = rnd_range(90, 99);
      2: valid_percent = rnd_range(40, 90);
      3: valid_percent = rnd_range(5, 40);
      default: valid_percent = rnd_range(0, 100);
    endcase
    jump_percent = chance(50) ? 0 : rnd_range(1, 10);
    wild_percent = rnd_range(0, 50);
    paced        = paused && chance(80);
    pace         = 1 << rnd_range(1, 6);
    pace_left    = 0;
    pause_left   = 0;
    if (chance(30)) begin
      next_cycle = cyc_t'(0) - cyc_t'(rnd_range(1, 100));
    end
  endtask

  // Presents one word, with gaps and jumps drawn from the pattern.
  task automatic present_word();
    if (paced) begin
      if (pause_left > 0) begin
        pause_left--;
        adc_valid = 1'b0;
      end else if (pace_left > 0) begin
        pace_left--;
        adc_valid = 1'b0;
      end else begin
        adc_valid = 1'b1;
        pace_left = pace - 1;
        if (chance(10)) begin
          // Every length from 1 to D - 1 and beyond
          pace_left  = rnd_range(0, pace - 1);
          pause_left = chance(50) ? 0 : rnd_range(1, 3 * pace);
        end
      end
    end else begin
      adc_valid = chance(valid_percent);
    end
    if (adc_valid && chance(jump_percent)) begin
      if (chance(wild_percent)) begin
        next_cycle = rnd_cycle();
      end else if (chance(30)) begin
        // Jumps in the upper half only, which a short compare would miss
        next_cycle = next_cycle + (cyc_t'(rnd_range(1, 65535)) << 32);
      end else if (chance(50)) begin
        next_cycle = next_cycle + cyc_t'(rnd_range(1, 9));
      end else begin
        next_cycle = next_cycle - cyc_t'(rnd_range(1, 9));
      end
    end
    // With paused input the word numbers step by one per valid word.
    adc_cycle = adc_valid || !paced ? next_cycle : rnd_cycle();
    if (adc_valid || !paced) begin
      next_cycle = next_cycle + cyc_t'(1);
    end
    adc_word = {rnd_word(), rnd_word(), rnd_word(), rnd_word()};
  endtask

  task automatic record_word();
    int   slot;
    int   prev_slot;
    bit   pred_valid;
    cyc_t pred_cycle;
    slot       = now % HistDepth;
    prev_slot  = (now + HistDepth - 1) % HistDepth;
    pred_valid = held_valid && paused;
    pred_cycle = held_cycle;
    if (now - 1 >= start && hist_valid[prev_slot]) begin
      pred_valid = 1'b1;
      pred_cycle = hist_cycle[prev_slot];
    end
    hist_valid[slot] = adc_valid;
    hist_cycle[slot] = adc_cycle;
    hist_word[slot]  = adc_word;
    hist_cont[slot]  = adc_valid && pred_valid && !delay_load && adc_cycle == pred_cycle + cyc_t'(1);
    held_valid       = pred_valid && !delay_load;
    held_cycle       = pred_cycle;
    if (paused && adc_valid && pred_valid) begin
      pause_lengths[pause_run > 7 ? 7 : pause_run]++;
    end
    pause_run = adc_valid ? 0 : pause_run + 1;
  endtask

  task automatic reset_duts(bit keep_delay);
    rst_n      = 1'b0;
    delay_load = 1'b0;
    if (!keep_delay) begin
      delay = '0;
    end
    repeat (rnd_range(
        2, 6
    )) begin
      present_word();
      @(negedge clk);
      if (wide_info.valid !== 1'b0 || narrow_info.valid !== 1'b0) begin
        report("valid in reset", 0, 1);
      end
    end

    // The cycle in which the reset is released is cycle 0.
    rst_n      = 1'b1;
    now        = 0;
    start      = 0;
    held_valid = 1'b0;
    pause_run  = 0;
    resets++;
  endtask

  // One cycle: drive, check, then note what was presented.
  task automatic step();
    if (apply_delay) begin
      delay       = pending_delay;
      apply_delay = 1'b0;
    end
    delay_load = 1'b0;
    if (load_wait == 0) begin
      delay_load  = 1'b1;
      apply_delay = 1'b1;
      load_wait   = -1;
    end else if (load_wait > 0) begin
      load_wait--;
    end
    present_word();
    #1;
    check_outputs();
    record_word();
    if (delay_load) begin
      start = now;
      if (adc_valid) begin
        loads_running++;
      end
    end
    @(negedge clk);
    now++;
  endtask

  int order[NumClasses];

  initial begin
    int unsigned seed;
    int          length;
    int          klass;

    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    rng_seed(32'h2545_F491, seed);

    errors        = 0;
    checked_valid = 0;
    checked_cont  = 0;
    checked_gap   = 0;
    primed_out    = 0;
    wrap_cont     = 0;
    pause_cont    = 0;
    pause_jump    = 0;
    mode_changes  = 0;
    paused        = 1'b0;
    held_valid    = 1'b0;
    pause_run     = 0;
    foreach (pause_lengths[k]) pause_lengths[k] = 0;
    loads_running = 0;
    resets        = 0;
    apply_delay   = 1'b0;
    load_wait     = -1;
    next_cycle    = rnd_cycle();
    foreach (class_valid[k]) class_valid[k] = 0;
    foreach (hist_valid[k]) hist_valid[k] = 1'b0;

    rst_n      = 1'b0;
    delay      = '0;
    delay_load = 1'b0;
    draw_pattern();
    reset_duts(1'b0);

    for (int unsigned epoch = 0; epoch < NumEpochs; epoch++) begin
      // Every class once in each group of eight epochs, in a random order
      if (epoch % NumClasses == 0) begin
        foreach (order[k]) order[k] = k;
        for (int k = NumClasses - 1; k > 0; k--) begin
          int j;
          int t;
          j        = rnd_range(0, k);
          t        = order[k];
          order[k] = order[j];
          order[j] = t;
        end
      end
      klass = order[epoch%NumClasses];
      // Paused input in two epochs of three, switched without a load in some
      if (paused != (epoch % 3 != 0)) begin
        mode_changes++;
      end
      paused = epoch % 3 != 0;
      draw_pattern();

      // A reset keeps DELAY in some epochs, so the priming runs with every class.
      if (epoch % 7 == 3) begin
        reset_duts(1'b1);
      end

      pending_delay = delay_of_class(klass);
      load_wait     = rnd_range(0, 20);
      length        = rnd_range(300, 2500);
      for (int n = 0; n < length; n++) begin
        // Extra loads, some keeping DELAY and some close behind the last
        if (load_wait < 0 && !apply_delay && n > 150 && chance(1)) begin
          pending_delay = chance(50) ? delay : delay_of_class(rnd_range(0, NumClasses - 1));
          load_wait     = chance(50) ? 0 : rnd_range(0, 3);
        end
        step();
      end
    end

    $display("outputs checked: %0d valid (%0d contiguous, %0d across the 48-bit wrap), %0d gaps",
             checked_valid, checked_cont, wrap_cont, checked_gap);
    $display(
        "valid words per class 0, 1, 2, 3, odd, even, 126, 127: %0d %0d %0d %0d %0d %0d %0d %0d",
        class_valid[0], class_valid[1], class_valid[2], class_valid[3], class_valid[4],
        class_valid[5], class_valid[6], class_valid[7]);
    $display("held back by priming %0d, loads with words running %0d, resets %0d", primed_out,
             loads_running, resets);
    $display("paused input: %0d contiguous and %0d jumps after a pause, %0d switches", pause_cont,
             pause_jump, mode_changes);
    $display("words after 0 .. 7 or more cycles without one, paused: %0d %0d %0d %0d %0d %0d %0d %0d",
             pause_lengths[0], pause_lengths[1], pause_lengths[2], pause_lengths[3],
             pause_lengths[4], pause_lengths[5], pause_lengths[6], pause_lengths[7]);
    foreach (pause_lengths[k]) begin
      if (pause_lengths[k] == 0) begin
        $display("no paused word after %0d cycles without one", k);
        errors++;
      end
    end
    foreach (class_valid[k]) begin
      if (class_valid[k] == 0) begin
        $display("no valid word checked for delay class %0d", k);
        errors++;
      end
    end
    if (checked_cont == 0 || wrap_cont == 0 || primed_out == 0 || loads_running == 0
        || resets < 2 || pause_cont == 0 || pause_jump == 0 || mode_changes < 4) begin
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
