// Unit testbench of the trigger conversion against the decimated time base formulas.
module tb_ctdc_dec_ts #(
    parameter int unsigned NumTdc = 8
);
  import ctdc_pkg::ts_t;
  import ctdc_pkg::cyc_t;
  import ctdc_pkg::tp_lane_t;
  import ctdc_trig_pkg::trig_rec_t;
  import ctdc_dec_pkg::*;

  // Random draws are wider than the fields they fill.
  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned NumCycles = 60_000;
  localparam int unsigned HistDepth = 16;
  localparam int unsigned MaxCycles = NumCycles + 2000;
  localparam int unsigned TrigsW = $clog2(MaxTdc + 2);
  localparam int unsigned NumCombos = 3 * (KMax + 1);

  typedef logic [87:0] wide_t;

  // CLOCK AND DUT
  logic                   clk;
  logic                   rst_n;
  tp_lane_t  [NumTdc-1:0] tp;
  trig_rec_t              trig;
  logic                   enable;
  dec_t                   dec;
  ext_t                   ext;
  tp_lane_t  [NumTdc-1:0] tp_out;
  trig_rec_t              trig_out;
  logic      [TrigsW-1:0] trigs;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ctdc_dec_ts #(
      .NumTdc(NumTdc)
  ) u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tp_i    (tp),
      .trig_i  (trig),
      .enable_i(enable),
      .dec_i   (dec),
      .ext_i   (ext),
      .tp_o    (tp_out),
      .trig_o  (trig_out),
      .trigs_o (trigs)
  );

  `include "ctdc_tb_rng.svh"

  // HISTORY
  // Inputs by cycle number since reset. ext_plan holds E four cycles ahead of the cycle driven.
  tp_lane_t [NumTdc-1:0] hist_tp[HistDepth];
  trig_rec_t hist_trig[HistDepth];
  logic hist_enable[HistDepth];
  dec_t hist_dec[HistDepth];
  ext_t hist_ext[HistDepth];
  ext_t ext_plan[HistDepth];
  dec_t dec_next;
  logic enable_next;
  int now;

  // COUNTS
  int errors;
  int converted;
  int idle_lanes;
  int refused;
  int epoch_up;
  int epoch_down;
  int epoch_same;
  int unseen;
  int half_exact;  // x - c_last exactly 2^47 modulo 2^48
  int box_borrow;  // boxcar offset reaches into the cycle
  int ts_wrap;  // boxcar offset wraps the 72-bit timestamp
  int combos[NumCombos];
  int resets;
  int cycle;

  // REFERENCE MODEL
  // Timestamp conversion written from the interface formulas with wide arithmetic.
  function automatic ts_t convert(ts_t ts, dec_t set, ext_t e, bit count);
    wide_t d;
    wide_t b;
    wide_t a;
    wide_t x;
    wide_t c;
    wide_t delta;
    wide_t epoch;
    wide_t t;
    wide_t u;
    wide_t result;
    wide_t half;
    wide_t cycle_range;
    wide_t ts_range;

    half        = wide_t'(1) << 47;
    cycle_range = wide_t'(1) << 48;
    ts_range    = wide_t'(1) << 72;
    d           = wide_t'(1) << set.k;
    b           = set.mode == DecBoxcar ? (d - 1) * (wide_t'(1) << 18) : '0;
    a           = (wide_t'(ts) + ts_range - b) % ts_range;
    x           = a / (wide_t'(1) << 24);
    c           = wide_t'(e.cycle);
    delta       = (x + cycle_range - c) % cycle_range;
    epoch       = wide_t'(e.epoch);
    if (!e.seen) begin
      epoch = 0;
      if (count) unseen++;
    end else if (delta < half && x < c) begin
      epoch = (epoch + 1) % (wide_t'(1) << 16);
      if (count) epoch_up++;
    end else if (delta >= half && x > c) begin
      epoch = (epoch + (wide_t'(1) << 16) - 1) % (wide_t'(1) << 16);
      if (count) epoch_down++;
    end else if (count) begin
      epoch_same++;
    end
    if (count && e.seen && delta == half) half_exact++;
    if (count && b != 0 && (wide_t'(ts) % (wide_t'(1) << 24)) < b) box_borrow++;
    if (count && b > wide_t'(ts)) ts_wrap++;
    t = (epoch * cycle_range + x) * (wide_t'(1) << 24) + a % (wide_t'(1) << 24);
    if (set.mode == DecPeak) begin
      u = t / (wide_t'(1) << (set.k + 1));
      result = (u / (wide_t'(1) << 19)) * (wide_t'(1) << 20) + u % (wide_t'(1) << 19);
    end else begin
      result = t / d;
    end
    return ts_t'(result % ts_range);
  endfunction

  function automatic int combo(dec_t set);
    case (set.mode)
      DecSample: return int'(set.k);
      DecPeak:   return int'(KMax) + 1 + int'(set.k);
      default:   return 2 * (int'(KMax) + 1) + int'(set.k);
    endcase
  endfunction

  task automatic check_outputs();
    int                     p;
    bit                     taken;
    dec_t                   set;
    ext_t                   e;
    tp_lane_t  [NumTdc-1:0] exp_tp;
    trig_rec_t              exp_trig;
    int                     exp_trigs;

    p         = now - int'(TrigLatency);
    exp_tp    = '0;
    exp_trig  = '0;
    exp_trigs = 0;
    if (p >= 0) begin
      taken = hist_enable[(p+1)%HistDepth];
      set   = hist_dec[(p+1)%HistDepth];
      e     = hist_ext[(p+int'(ExtLag))%HistDepth];
      for (int l = 0; l < int'(NumTdc); l++) begin
        if (hist_tp[p%HistDepth][l].valid) begin
          if (taken) begin
            exp_tp[l]    = hist_tp[p%HistDepth][l];
            exp_tp[l].ts = convert(exp_tp[l].ts, set, e, 1'b1);
            exp_trigs++;
            converted++;
            combos[combo(set)]++;
          end else begin
            refused++;
          end
        end else begin
          idle_lanes++;
        end
      end
      if (hist_trig[p%HistDepth].valid && taken) begin
        exp_trig    = hist_trig[p%HistDepth];
        exp_trig.ts = convert(exp_trig.ts, set, e, 1'b1);
        exp_trigs++;
        converted++;
      end
    end
    if (tp_out !== exp_tp || trig_out !== exp_trig || trigs !== TrigsW'(exp_trigs)) begin
      errors++;
      if (errors <= 20) begin
        $display("cycle %0d: presented in %0d with mode %0d k %0d, E %h", now, p, set.mode, set.k,
                 e);
        for (int l = 0; l < int'(NumTdc); l++) begin
          if (tp_out[l] !== exp_tp[l]) begin
            $display("  lane %0d: %h, expected %h (input %h)", l, tp_out[l], exp_tp[l],
                     hist_tp[p%HistDepth][l]);
          end
        end
        if (trig_out !== exp_trig) begin
          $display("  record: %h, expected %h", trig_out, exp_trig);
        end
        if (trigs !== TrigsW'(exp_trigs)) begin
          $display("  trigs %0d, expected %0d", trigs, exp_trigs);
        end
      end
    end
  endtask

  // STIMULUS
  int trig_percent;
  int near_percent;
  int enable_percent;

  task automatic draw_pattern();
    trig_percent   = chance(20) ? 100 : rnd_range(5, 90);
    near_percent   = rnd_range(30, 95);
    enable_percent = chance(20) ? 50 : 98;
  endtask

  function automatic dec_t rnd_dec();
    dec_t set;
    set.mode = dec_mode_e'(rnd_range(0, 2));
    case (rnd_range(
        0, 4
    ))
      0: set.k = '0;
      1: set.k = k_t'(KMax);
      default: set.k = k_t'(rnd_range(0, int'(KMax)));
    endcase
    if (set.mode == DecPeak && set.k == '0) begin
      set.k = k_t'(rnd_range(1, int'(KMax)));
    end
    return set;
  endfunction

  // E of a later cycle, mostly a small step from the last one
  function automatic ext_t next_ext(ext_t e);
    ext_t n;
    n = e;
    if (!e.seen) begin
      // The unit ignores E until seen is set, so the rest is noise here.
      n.seen  = chance(30);
      n.epoch = n.seen ? '0 : epoch_t'(rnd());
      n.cycle = chance(50) ? cyc_t'({rnd(), rnd()}) : cyc_t'('1) - cyc_t'(rnd_range(0, 20));
      return n;
    end
    case (rnd_range(
        0, 19
    ))
      0: begin
        n.epoch = chance(50) ? epoch_t'(rnd()) : (chance(50) ? '0 : '1);
        n.cycle = cyc_t'({rnd(), rnd()});
      end
      1: n.cycle = cyc_t'('1) - cyc_t'(rnd_range(0, 20));
      2: n.cycle = cyc_t'(rnd_range(0, 20));
      3: n.cycle = (cyc_t'(1) << 47) + cyc_t'(rnd_range(-10, 10));
      4, 5, 6, 7: ;
      default: begin
        n.cycle = e.cycle + cyc_t'(rnd_range(1, 3));
        if (n.cycle < e.cycle) begin
          n.epoch = e.epoch + 1'b1;
        end
      end
    endcase
    return n;
  endfunction

  // A timestamp whose boxcar-shifted value lies near E
  function automatic ts_t rnd_ts(ext_t e, dec_t set);
    ts_t  ts;
    ts_t  offset;
    cyc_t x;
    ts = {rnd(), rnd(), rnd()};
    offset = set.mode == DecBoxcar ? ((ts_t'(1) << set.k) - 1) << 18 : '0;
    if (chance(near_percent)) begin
      case (rnd_range(
          0, 5
      ))
        0: x = e.cycle + cyc_t'(rnd_range(-1000, 1000));
        1: x = e.cycle + (cyc_t'(1) << 47) + cyc_t'(rnd_range(-2, 2));
        2: x = cyc_t'(rnd_range(0, 40)) - cyc_t'(20);
        3: x = e.cycle + cyc_t'(rnd_range(-3, 3));
        4: x = e.cycle + cyc_t'({rnd(), rnd()}) % (cyc_t'(1) << 46) - (cyc_t'(1) << 45);
        default: x = cyc_t'({rnd(), rnd()});
      endcase
      ts[71:24] = x;
      ts = ts + offset;
      if (chance(20)) begin
        ts[23:0] = 24'(rnd_range(0, 3)) << 18;
      end
    end
    if (chance(2)) begin
      ts = ts_t'(rnd_range(0, 3)) << 18;
    end
    return ts;
  endfunction

  task automatic present();
    ext_t e;
    e = ext_plan[(now+int'(ExtLag))%HistDepth];
    for (int l = 0; l < int'(NumTdc); l++) begin
      tp[l]       = {rnd(), rnd(), rnd()};
      tp[l].valid = chance(trig_percent);
      tp[l].ts    = rnd_ts(e, dec_next);
    end
    trig       = {rnd(), rnd(), rnd(), rnd(), rnd()};
    trig.valid = chance(trig_percent);
    trig.ts    = rnd_ts(e, dec_next);
  endtask

  task automatic advance();
    // Settings of the next cycle, E four cycles ahead
    dec    = dec_next;
    enable = enable_next;
    ext    = ext_plan[now%HistDepth];
    ext_plan[(now+int'(ExtLag))%HistDepth] = next_ext(ext_plan[(now+int'(ExtLag)-1)%HistDepth]);
    if (chance(3)) begin
      dec_next = rnd_dec();
    end
    if (chance(5)) begin
      enable_next = chance(enable_percent);
    end
    if (chance(1)) begin
      draw_pattern();
    end
  endtask

  task automatic record_inputs();
    hist_tp[now%HistDepth]     = tp;
    hist_trig[now%HistDepth]   = trig;
    hist_enable[now%HistDepth] = enable;
    hist_dec[now%HistDepth]    = dec;
    hist_ext[now%HistDepth]    = ext;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (rnd_range(
        2, 5
    )) begin
      tp     = {NumTdc{{rnd(), rnd(), rnd()}}};
      trig   = {rnd(), rnd(), rnd(), rnd(), rnd()};
      enable = 1'b0;
      @(negedge clk);
      if (tp_out !== '0 || trig_out !== '0 || trigs !== '0) begin
        errors++;
        $display("output in reset");
      end
    end
    rst_n = 1'b1;
    now   = 0;
    for (int i = 0; i < int'(HistDepth); i++) begin
      ext_plan[i] = '0;
    end
    resets++;
  endtask

  initial begin
    int unsigned seed;
    int          missing;

    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    rng_seed(32'h3D1E_C0A7, seed);

    errors     = 0;
    converted  = 0;
    idle_lanes = 0;
    refused    = 0;
    epoch_up   = 0;
    epoch_down = 0;
    epoch_same = 0;
    unseen     = 0;
    half_exact = 0;
    box_borrow = 0;
    ts_wrap    = 0;
    resets     = 0;
    for (int i = 0; i < int'(NumCombos); i++) begin
      combos[i] = 0;
    end

    dec_next    = '0;
    enable_next = 1'b1;
    dec         = '0;
    ext         = '0;
    draw_pattern();
    reset_dut();

    for (int n = 0; n < int'(NumCycles); n++) begin
      if (n == NumCycles / 3 || n == 2 * NumCycles / 3) begin
        reset_dut();
      end
      advance();
      present();
      record_inputs();
      #1;
      check_outputs();
      @(negedge clk);
      now++;
    end

    missing = 0;
    for (int i = 0; i < int'(NumCombos); i++) begin
      // Peak detect has no k = 0.
      if (combos[i] == 0 && i != int'(KMax) + 1) begin
        missing++;
      end
    end
    $display("converted %0d, refused %0d, idle lanes %0d", converted, refused, idle_lanes);
    $display("epoch up %0d, down %0d, same %0d, before the first word %0d, at 2^47 %0d", epoch_up,
             epoch_down, epoch_same, unseen, half_exact);
    $display("boxcar borrow into the cycle %0d, below zero %0d, settings missed %0d", box_borrow,
             ts_wrap, missing);
    if (converted == 0 || refused == 0 || epoch_up == 0 || epoch_down == 0 || unseen == 0
        || half_exact == 0 || box_borrow == 0 || ts_wrap == 0 || missing != 0 || resets < 3) begin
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
