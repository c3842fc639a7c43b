/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Aligned base away from the wrap, so that w is the cycle shifted by k
function automatic longint unsigned aligned_base(int unsigned k);
  return ({17'd0, 15'($urandom), $urandom} >> 16 << 16) + 64'h10000;
endfunction

function automatic void expect_discards(longint unsigned earlier, longint unsigned built,
                                        string what);
  if (u_sb.model.discards - earlier != built) begin
    tb_error($sformatf("%s: %0d partial words discarded, %0d built", what,
                       u_sb.model.discards - earlier, built));
  end
endfunction

// GAPS
// At k = 3, with intervals numbered from the base: a gap on interval 1's first word orphans
// the rest of it, a gap in interval 3's middle and on interval 5's last word discard them, and
// a two-cycle gap over the end of 7 and the start of 8 discards 7 and orphans 8. Every other
// interval leaves. At k = 1 and 0 the same offsets are run for what the model makes of them.
task automatic gaps_test();
  longint unsigned base;
  longint unsigned w0;
  longint unsigned discards_before;
  int unsigned     k;
  base = aligned_base(3);
  start_run(0, 3, base);
  for (int round = 0; round < 5; round++) begin
    k = (round < 3) ? 3 : (round == 3) ? 1 : 0;
    if (round != 0) restart_at((round < 3) ? round : round - 2, k, base);
    fill = (round == 1) ? FillRamp : FillPattern;
    ramp_shift = 0;
    discards_before = u_sb.model.discards;
    adc_gap(base + 8, 1);
    adc_gap(base + 24 + 3, 1);
    adc_gap(base + 40 + 7, 1);
    adc_gap(base + 56 + 7, 2);
    random_triggers(cyc + 2, present_cycle(base + 80), 10);
    at_word(base + 88);
    wait_cycles(WordLag + 2);
    if (k == 3) begin
      w0 = base >> 3;
      expect_sent(w0, 1'b0, "interval before the gaps");
      expect_unsent(w0 + 1, "gap on the first word");
      expect_sent(w0 + 2, 1'b0, "interval after an orphaned one");
      expect_unsent(w0 + 3, "gap in the middle");
      expect_sent(w0 + 4, 1'b0, "interval after a discard");
      expect_unsent(w0 + 5, "gap on the last word");
      expect_unsent(w0 + 7, "gap over the last word");
      expect_unsent(w0 + 8, "gap over the first word");
      expect_sent(w0 + 9, 1'b0, "interval after the gaps");
      expect_discards(discards_before, 3, "gaps at k 3");
    end else if (k == 0) begin
      expect_discards(discards_before, 0, "gaps at k 0");
    end
    read_counters();
    read_status();
  end
  min_words = 40;
endtask

// JUMPS
// Forward and backward jumps at k = 3, mid-interval and onto the first word of an interval,
// with a partial word held and without one.
task automatic jumps_test();
  longint unsigned base;
  longint unsigned w0;
  longint unsigned earlier;
  longint          n;
  dump_start(test_name);
  base = aligned_base(3);
  start_run(0, 3, base);
  for (int round = 0; round < 3; round++) begin
    if (round != 0) restart_at(round, 3, base);
    w0 = base >> 3;
    earlier = u_sb.model.discards;
    random_triggers(cyc + 2, cyc + 200, 10);

    // forward mid-interval with a partial word: discarded, and the target is orphaned
    n = present_cycle(base + 8 + 3);
    adc_jump_at(n, base + 16 + 5);
    // forward onto the first word of an interval with a partial word: discarded, and the new
    // interval starts
    n = present_cycle(base + 24 + 4);
    adc_jump_at(n, base + 40);
    // backward onto the first word of the interval just sent, without a partial word
    n = present_cycle(base + 48);
    adc_jump_at(n, base + 40);
    // backward mid-interval with a partial word
    n = present_cycle(base + 48 + 2);
    adc_jump_at(n, base + 16 + 6);
    // forward by two words inside an interval
    n = present_cycle(base + 32 + 1);
    adc_jump_at(n, base + 32 + 3);
    // backward onto the first word of an earlier interval with a partial word
    n = present_cycle(base + 56 + 5);
    adc_jump_at(n, base + 24);
    at_word(base + 48);
    wait_cycles(WordLag + 2);

    expect_sent(w0, 1'b0, "interval before the jumps");
    expect_unsent(w0 + 2, "interval jumped into mid-way");
    expect_discards(earlier, 5, "jumps at k 3");
    read_counters();
  end
  min_words = 12;
  dump_check();
endtask

// ENABLE MID-INTERVAL
// ENABLE falls in the middle of an interval, which is abandoned without a count, and rises in
// the middle of another, whose words are orphaned. A word complete just before ENABLE falls
// still leaves, and so do the triggers taken before it fell.
task automatic enable_test();
  longint unsigned base;
  longint unsigned w0;
  longint unsigned discards_before;
  longint          p;
  base = aligned_base(3);
  start_run(2, 3, base);
  w0 = base >> 3;
  discards_before = u_sb.model.discards;

  // setup in the cycle of word 2 of interval 1, so words from 3 on are not taken
  p = present_cycle(base + 8 + 2);
  at_cycle(p);
  tdc_add(p, 0, ts_of((base + 8) << 5, 19'h1234));
  eng_add(p, ts_of((base + 8) << 5, 19'h4321));
  tdc_add(p + 1, 1, ts_of((base + 8) << 5, 19'h1234));
  eng_add(p + 1, ts_of((base + 8) << 5, 19'h4321));
  enable(1'b0);
  at_word(base + 32 + 4);
  enable(1'b1);
  at_word(base + 48 + 7);
  enable(1'b0);
  wait_cycles(WordLag + 4);
  expect_sent(w0, 1'b0, "interval before ENABLE fell");
  expect_unsent(w0 + 1, "interval ENABLE fell in");
  expect_unsent(w0 + 4, "interval ENABLE rose in");
  expect_sent(w0 + 5, 1'b0, "first interval after ENABLE rose");
  expect_sent(w0 + 6, 1'b0, "interval complete as ENABLE fell");
  expect_discards(discards_before, 0, "ENABLE mid-interval");
  if (u_sb.model.abandons == 0) tb_error("no partial word abandoned");

  // Invalid cycles between the last word sent and the next interval, which follows it in
  // number. With ENABLE set throughout the interval leaves. With ENABLE cleared and set again
  // inside those cycles the unsent flag is set, so the interval is dropped.
  enable(1'b1);
  for (int round = 0; round < 2; round++) begin
    base = next_interval(cyc + 20, 3);
    at_word(base - 8);
    adc_gap(base, 8);
    p = present_cycle(base);
    at_cycle(p);
    if (round == 1) begin
      enable(1'b0);
      enable(1'b1);
    end
    adc_jump_at(p + 8, base);
    wait_cycles(8 + WordLag + 4);
    expect_sent(base >> 3, round == 1, (round == 1) ? "interval after ENABLE low in a gap" :
                "interval after a gap");
  end
  read_counters();
  read_status();
  min_words = 4;
  min_lanes = 2;
endtask

// 48-BIT WRAP
// The stream crosses the wrap at k = 3 in every mode, steps back across it and crosses again.
// Triggers stamped before the wrap arrive after the wrap word and the reverse, and one arrives
// in the same cycle as the wrap word.
function automatic void expect_conv(longint p, int lane, logic [15:0] epoch, logic [71:0] ts,
                                    int unsigned m, int unsigned k, string what);
  logic [71:0] seen;
  logic [87:0] t;
  logic [87:0] u;
  logic [71:0] want;
  logic [71:0] a;
  a = ts - ((m == 2 && k != 0) ? (((72'd1 << k) - 1) << 18) : 72'd0);
  t = {epoch, a};
  if (m == 1) begin
    u = t >> (k + 1);
    want = 72'({u >> 19, 20'd0} | u[18:0]);
  end else begin
    want = 72'(t >> k);
  end
  if (!conv_of(p, lane, seen)) tb_error($sformatf("%s: no trigger converted in cycle %0d", what, p));
  else if (seen !== want) begin
    tb_error($sformatf("%s: model converts %018h to %018h, epoch %0d gives %018h", what, ts, seen,
                       epoch, want));
  end
endfunction

task automatic wrap_test();
  localparam longint unsigned Wrap = 64'd1 << 48;
  longint unsigned base;
  longint          p0;
  longint          pw;
  logic [71:0]     ts_late;
  logic [71:0]     ts_early;
  logic [71:0]     ts_wrap;
  int unsigned     k;
  dump_start(test_name);
  k = 3;
  base = Wrap - 8 * 12;
  start_run(0, k, base);
  for (int m = 0; m < 3; m++) begin
    if (m != 0) begin
      enable(1'b0);
      set_dec(mode_of(m), k);
      enable(1'b1);
      base = Wrap - 8 * 12;
      adc_jump_at(cyc + 4, base);
    end
    pw = present_cycle(0);
    p0 = pw - 20;

    // stamped after the wrap, presented before it: the next epoch
    ts_early = ts_of(5 << 5 | 7, 19'h5_5555);
    tdc_add(p0, 0, ts_early, 8'h11);
    // stamped before the wrap, presented after it: the previous epoch
    ts_late = ts_of((Wrap - 3) << 5 | 30, 19'h2_AAAA);
    tdc_add(pw + 5, 0, ts_late, 8'h22);
    eng_add(pw + 5, ts_late);
    // in the cycle of the wrap word, one on each side of it
    ts_wrap = ts_of((Wrap - 1) << 5 | 31, '1);
    tdc_add(pw, 0, ts_wrap);
    tdc_add(pw, 7, ts_of(0, 19'd1));
    eng_add(pw, ts_of(1 << 5, 19'd0));
    at_cycle(pw + 40);
    expect_conv(p0, 0, 16'd1, ts_early, m, k, "stamped after the wrap, presented before it");
    expect_conv(pw + 5, 0, 16'd0, ts_late, m, k, "stamped before the wrap, presented after it");
    expect_conv(pw, 0, 16'd0, ts_wrap, m, k, "wrap cycle, before the wrap");
    // The boxcar offset moves a trigger stamped on the wrap back across it.
    expect_conv(pw, 1, (m == 2) ? 16'd0 : 16'd1, ts_of(0, 19'd1), m, k,
                "wrap cycle, after the wrap");

    // back across the wrap and over it again
    adc_jump_at(cyc + 2, Wrap - 16);
    random_triggers(cyc + 2, cyc + 60, 20);
    at_cycle(cyc + 40);
    expect_sent(48'((Wrap - 16) >> k), 1'b0, "interval before the wrap after a step back");
    expect_sent(48'((Wrap >> k) + 1), 1'b0, "interval after the wrap crossed again");
    at_cycle(cyc + 20);
  end

  // Long intervals across the wrap
  enable(1'b0);
  set_dec(mode_of(2), 10);
  enable(1'b1);
  adc_jump_at(cyc + 4, Wrap - 2048);
  random_triggers(cyc + 2, cyc + 4000, 2);
  at_cycle(cyc + 4096 + 20);
  read_counters();
  min_words = 30;
  min_lanes = 30;
  dump_check();
endtask

// RESET MID-INTERVAL
// A reset in the middle of an interval loses the partial word, E and w_last. An APB transfer
// is set up in cycle 0 after the reset, and another is in its access phase when the reset
// falls. The stream crosses the wrap before the reset, so E restarting at count 0 shows in w.
task automatic reset_test();
  localparam longint unsigned Wrap = 64'd1 << 48;
  logic [31:0]     data;
  bit              err;
  longint unsigned c;
  start_run(0, 4, Wrap - 16 * 6);
  for (int round = 0; round < 4; round++) begin
    random_triggers(cyc + 2, cyc + 150, 10);
    wait_cycles(100 + $urandom % 16);
    if (round % 2 == 0) begin
      fork
        begin
          u_apb.setup_start(1'b0, AddrId, '0, '0);
          u_apb.access_hold(data, err);
        end
        tb_reset(2 + $urandom % 4);
      join
      if (data !== DecIdValue || err) begin
        tb_error($sformatf("ID 0x%08h, PSLVERR %0d across the reset", data, err));
      end
    end else if (round == 3) begin
      tb_reset(3);
    end else begin
      // setup phase sampled during the reset
      fork
        begin
          repeat (2) @(negedge clk);
          u_apb.setup_start(1'b1, AddrIrqEnable, 32'h1, '1);
          u_apb.access_hold(data, err);
        end
        tb_reset(5);
      join
      if (err) tb_error("PSLVERR on a write set up in reset");
      if (u_apb.last_ready_cycle != 2) begin
        tb_error($sformatf("write set up in reset answered in cycle %0d", u_apb.last_ready_cycle));
      end
      read_expect("IRQ_ENABLE written across the reset", AddrIrqEnable, 32'h1);
    end
    // setup phase in cycle 0 after the plain reset
    set_dec(mode_of(round % 3), 4 + round);
    enable(1'b1);
    read_expect("ENABLE after reset", AddrCtrl, 32'h1);
    random_triggers(cyc + 2, cyc + 200, 10);
    wait_cycles(200);
    read_counters();
  end

  // Triggers before the first valid word after a reset take epoch 0, and that first word, in
  // the upper half of the cycle range, does not step the count.
  c = Wrap / 2 + 64'h1000;
  adc_gap(c, 60);
  adc_jump_at(cyc + 2, c);
  tb_reset(4);
  set_dec(mode_of(0), 3);
  enable(1'b1);
  for (int i = 0; i < 10; i++) begin
    tdc_add(cyc + 2 + i, 0, ts_of(((Wrap - 1 - i) << 5) | i, 19'($urandom)));
    eng_add(cyc + 2 + i, ts_of(((64'd7 + i) << 5) | i, 19'($urandom)));
  end
  wait_cycles(120);
  min_words = 20;
  min_lanes = 20;
endtask

task automatic run_stream_test(input string name, inout bit found);
  case (name)
    "dec_gaps": gaps_test();
    "dec_jumps": jumps_test();
    "dec_enable": enable_test();
    "dec_wrap": wrap_test();
    "dec_reset": reset_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
