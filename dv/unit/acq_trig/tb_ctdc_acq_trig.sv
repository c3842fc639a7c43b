// Unit testbench of the trigger select and window stages against the record window formulas.
module tb_ctdc_acq_trig;
  import ctdc_pkg::cyc_t;
  import ctdc_pkg::ts_t;
  import ctdc_pkg::tp_lane_t;
  import ctdc_trig_pkg::trig_rec_t;
  import ctdc_trig_pkg::mode_e;
  import ctdc_acq_pkg::*;

  // Random draws are wider than the fields they fill.
  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned WideTdc = 8;
  localparam int unsigned NarrowTdc = 2;
  localparam int unsigned NumCycles = 60_000;
  localparam int unsigned HistDepth = 16;
  localparam int unsigned MaxCycles = NumCycles + 1000;
  localparam longint unsigned SampleMask = (64'd1 << SampleW) - 1;

  // CLOCK AND DUTS
  logic                    clk;
  logic                    rst_n;
  tp_lane_t  [WideTdc-1:0] tp;
  trig_rec_t               trig;
  layout_t                 layout;
  logic                    enable;
  window_t                 wide_window;
  window_t                 narrow_window;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ctdc_acq_trig #(
      .NumTdc(WideTdc)
  ) u_wide (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tp_i    (tp),
      .trig_i  (trig),
      .layout_i(layout),
      .enable_i(enable),
      .window_o(wide_window)
  );

  ctdc_acq_trig #(
      .NumTdc(NarrowTdc)
  ) u_narrow (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tp_i    (tp[NarrowTdc-1:0]),
      .trig_i  (trig),
      .layout_i(layout),
      .enable_i(enable),
      .window_o(narrow_window)
  );

  `include "ctdc_tb_rng.svh"

  // HISTORY
  // Inputs of the last cycles, by cycle number since reset.
  tp_lane_t [WideTdc-1:0] hist_tp[HistDepth];
  trig_rec_t hist_trig[HistDepth];
  layout_t hist_layout[HistDepth];
  logic hist_enable[HistDepth];
  int now;

  // COUNTS
  int errors;
  int checked_valid;
  int checked_idle;
  int engine_count;
  int tdc_count;
  int ovf_count;
  int several_count;  // several lanes matched, the lowest was taken
  int unarmed_count;
  int borrow_count;  // low 32 bits of t below PRE
  int wrap_count;  // t below PRE
  int extra_word_count;
  int aligned_count;
  int resets;
  int cycle;

  // REFERENCE MODEL
  // The window of the trigger presented in cycle p, with TRIG_SRC of p + 1, ENABLE and PRE of
  // p + 2 and REC of p + 3 as the stages take them.
  function automatic window_t model(int p, int unsigned lanes, bit count);
    window_t         expected;
    tp_lane_t        lane;
    trig_rec_t       engine;
    layout_t         select_layout;
    int              winner;
    int              match_count;
    longint unsigned t;
    longint unsigned s0;
    longint unsigned pre;
    longint unsigned rec;

    expected = '0;
    if (p < 0) begin
      return expected;
    end
    select_layout = hist_layout[(p+1)%HistDepth];
    pre           = longint'(hist_layout[(p+2)%HistDepth].pre);
    rec           = longint'(hist_layout[(p+3)%HistDepth].rec);

    if (select_layout.src_tdc) begin
      winner = -1;
      match_count = 0;
      for (int l = 0; l < int'(lanes); l++) begin
        lane = hist_tp[p%HistDepth][l];
        if (lane.valid && lane.ch == select_layout.src_ch) begin
          match_count++;
          if (winner < 0) begin
            winner = l;
          end
        end
      end
      if (winner < 0) begin
        return expected;
      end
      lane             = hist_tp[p%HistDepth][winner];
      expected.valid   = 1'b1;
      expected.ovf     = lane.ovf;
      expected.ts      = lane.ts;
      expected.src_tdc = 1'b1;
      expected.ch      = lane.ch;
      expected.ver     = lane.ver;
      if (count) begin
        tdc_count++;
        if (match_count > 1) several_count++;
        if (lane.ovf) ovf_count++;
      end
    end else begin
      engine = hist_trig[p%HistDepth];
      if (!engine.valid) begin
        return expected;
      end
      expected.valid    = 1'b1;
      expected.ts       = engine.ts;
      expected.forced   = engine.forced;
      expected.mode     = engine.mode;
      expected.negative = engine.negative;
      if (count) engine_count++;
    end

    // t = cycle x 32 + frac[23:19], s0 = t - PRE modulo 2^53
    t = longint'(expected.ts[71:24]) * 64'd32 + longint'(expected.ts[23:19]);
    s0 = (t - pre) & SampleMask;
    expected.armed = hist_enable[(p+2)%HistDepth];
    expected.r0 = cyc_t'(s0 / 64'd32);
    expected.off = lane_t'(s0 % 64'd32);
    expected.words = rec_words_t'(rec / 64'd32 + ((s0 % 64'd32) != 0 ? 64'd1 : 64'd0));
    if (count) begin
      if (!expected.armed) unarmed_count++;
      if ((t & 64'hFFFF_FFFF) < pre) borrow_count++;
      if (t < pre) wrap_count++;
      if (expected.off != '0) extra_word_count++;
      else aligned_count++;
    end
    return expected;
  endfunction

  task automatic compare(string unit, window_t actual, window_t expected);
    if (actual !== expected) begin
      errors++;
      if (errors <= 20) begin
        $display("cycle %0d %s: window %h", now, unit, actual);
        $display("cycle %0d %s: expected %h", now, unit, expected);
      end
    end
  endtask

  task automatic check_outputs();
    window_t expected;
    expected = model(now - int'(TrigWindow), WideTdc, 1'b1);
    compare("wide", wide_window, expected);
    if (expected.valid) begin
      checked_valid++;
    end else begin
      checked_idle++;
    end
    expected = model(now - int'(TrigWindow), NarrowTdc, 1'b0);
    compare("narrow", narrow_window, expected);
  endtask

  // STIMULUS
  int trig_percent;
  int match_percent;
  int several_percent;
  int ovf_percent;
  int small_percent;  // timestamps near zero or near a 32-bit boundary of t

  task automatic draw_pattern();
    trig_percent    = chance(20) ? 100 : rnd_range(5, 80);
    match_percent   = rnd_range(10, 100);
    several_percent = rnd_range(0, 40);
    ovf_percent     = chance(50) ? 0 : rnd_range(1, 30);
    small_percent   = rnd_range(0, 40);
  endtask

  function automatic ts_t rnd_ts();
    ts_t ts;
    ts = {rnd(), rnd(), rnd()};
    if (chance(small_percent)) begin
      case (rnd_range(
          0, 2
      ))
        0: ts[71:24] = cyc_t'(rnd_range(0, 600));
        1: ts[71:24] = {ts[71:51], 27'(rnd_range(0, 600))};
        default: ts[71:24] = {ts[71:51], 27'h7FF_FFFF - 27'(rnd_range(0, 600))};
      endcase
    end
    return ts;
  endfunction

  task automatic change_layout();
    int words;
    if (chance(50)) begin
      layout.src_tdc = chance(50);
      layout.src_ch  = ctdc_pkg::ch_t'(rnd_range(0, 7));
    end
    if (chance(50)) begin
      words = chance(20) ? (chance(50) ? 1 : 511) : rnd_range(1, 511);
      layout.rec = len_t'(words * 32);
      if (chance(5)) begin
        layout.rec = len_t'(rnd());
      end
    end
    if (chance(50)) begin
      case (rnd_range(
          0, 3
      ))
        0: layout.pre = '0;
        1: layout.pre = layout.rec;
        2: layout.pre = len_t'('1);
        default: layout.pre = len_t'(rnd_range(0, int'(layout.rec)));
      endcase
    end
    if (chance(10)) begin
      layout.seg_log2  = 4'(rnd());
      layout.rec_count = rnd();
      layout.delay     = delay_t'(rnd());
    end
  endtask

  task automatic present();
    int            want;
    tp_lane_t      lane;
    ctdc_pkg::ch_t target;
    ctdc_pkg::ch_t other;

    // Trigger-position bus, with the chosen channel on none, one or several lanes
    target = layout.src_ch;
    for (int l = 0; l < int'(WideTdc); l++) begin
      lane       = {rnd(), rnd(), rnd()};
      lane.valid = chance(trig_percent);
      lane.ovf   = chance(ovf_percent);
      lane.ts    = rnd_ts();
      other      = ctdc_pkg::ch_t'(rnd_range(0, 7));
      lane.ch    = (other == target) ? target + 1'b1 : other;
      tp[l]      = lane;
    end
    if (chance(match_percent)) begin
      want = chance(several_percent) ? rnd_range(2, 3) : 1;
      for (int k = 0; k < want; k++) begin
        tp[chance(50)?rnd_range(0, NarrowTdc-1) : rnd_range(0, WideTdc-1)].ch = target;
      end
    end

    // Engine record
    trig       = {rnd(), rnd(), rnd(), rnd(), rnd(), rnd()};
    trig.valid = chance(trig_percent);
    trig.ts    = rnd_ts();

    if (chance(3)) begin
      enable = !enable;
    end
    if (chance(2)) begin
      change_layout();
    end
    if (chance(1)) begin
      draw_pattern();
    end
  endtask

  task automatic record_inputs();
    hist_tp[now%HistDepth]     = tp;
    hist_trig[now%HistDepth]   = trig;
    hist_layout[now%HistDepth] = layout;
    hist_enable[now%HistDepth] = enable;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (rnd_range(
        2, 5
    )) begin
      present();
      @(negedge clk);
      if (wide_window !== '0 || narrow_window !== '0) begin
        errors++;
        $display("window in reset");
      end
    end
    rst_n = 1'b1;
    now   = 0;
    resets++;
  endtask

  initial begin
    int unsigned seed;

    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    rng_seed(32'h6C07_8965, seed);

    errors           = 0;
    checked_valid    = 0;
    checked_idle     = 0;
    engine_count     = 0;
    tdc_count        = 0;
    ovf_count        = 0;
    several_count    = 0;
    unarmed_count    = 0;
    borrow_count     = 0;
    wrap_count       = 0;
    extra_word_count = 0;
    aligned_count    = 0;
    resets           = 0;

    layout           = '0;
    layout.rec       = RecReset;
    layout.pre       = PreReset;
    enable           = 1'b0;
    tp               = '0;
    trig             = '0;
    draw_pattern();
    reset_dut();

    for (int n = 0; n < int'(NumCycles); n++) begin
      if (n == NumCycles / 3 || n == 2 * NumCycles / 3) begin
        reset_dut();
      end
      present();
      record_inputs();
      #1;
      check_outputs();
      @(negedge clk);
      now++;
    end

    $display("windows checked %0d, idle cycles %0d", checked_valid, checked_idle);
    $display("engine %0d, TDC %0d (overflow %0d, several lanes %0d), not armed %0d", engine_count,
             tdc_count, ovf_count, several_count, unarmed_count);
    $display("borrow from the upper half %0d, below sample 0 %0d, off > 0 %0d, off = 0 %0d",
             borrow_count, wrap_count, extra_word_count, aligned_count);
    if (engine_count == 0 || tdc_count == 0 || ovf_count == 0 || several_count == 0
        || unarmed_count == 0 || borrow_count == 0 || wrap_count == 0 || extra_word_count == 0
        || aligned_count == 0 || resets < 3) begin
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
