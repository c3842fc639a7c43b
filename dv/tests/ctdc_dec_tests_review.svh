/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Each test below checks one rule of the interface that a design can easily get wrong. Beside
// the scoreboard's cycle-by-cycle comparison, the numbers the rule gives are worked out here
// from the interface formulas and compared with the model.

function automatic void expect_ts(longint p, int lane, longint unsigned sample,
                                  logic [18:0] phase, string what);
  logic [71:0] seen;
  if (!conv_of(p, lane, seen)) begin
    tb_error($sformatf("%s: no trigger converted in cycle %0d", what, p));
  end else if (ts_sample(seen) != sample || seen[18:0] !== phase) begin
    tb_error($sformatf("%s: converted to sample %0d phase 0x%05h, expected sample %0d phase 0x%05h",
                       what, ts_sample(seen), seen[18:0], sample, phase));
  end
endfunction

// E FOLLOWS THE NEWEST WORD, NOT THE CYCLES
// Words up to c0 + 99, a three-cycle gap and words from c0 + 103 on. At k = 3 the interval
// from c0 + 104 leaves as w = (c0 + 104) / 8, and a trigger on its first word converts to
// decimated sample (c0 + 104) x 32 / 8. At k = 0 every word and trigger after the gap is
// unchanged. The third round crosses the wrap at c0 + 104.
task automatic gap_keeps_extended_time_test();
  localparam longint unsigned Wrap = 64'd1 << 48;
  longint unsigned c0;
  longint unsigned first;
  longint          p;
  int unsigned     k;
  logic [71:0]     ts;
  logic [71:0]     seen;
  for (int round = 0; round < 3; round++) begin
    k = (round == 1) ? 0 : 3;
    c0 = (round == 0) ? 0 : (round == 1) ? 200 : Wrap - 104;
    if (round == 0) begin
      start_run(0, k, c0);
    end else begin
      // The last round starts from a reset with no valid word until the jump, so that E
      // counts 0 up to the wrap.
      if (round == 2) begin
        adc_gap(word_at(cyc + 2), 400);
        tb_reset();
      end
      enable(1'b0);
      set_dec(mode_of(0), k);
      enable(1'b1);
      adc_jump_at(cyc + 2, c0 - 40);
    end
    adc_gap(c0 + 100, 3);
    first = (c0 + 104) & CycMask;
    p = present_cycle(first);
    ts = ts_of(first << 5, 19'd0);
    tdc_add(p, 0, ts, 8'h5A);
    tdc_add(p + 3, 1, ts, 8'hA5, 1'b1);
    eng_add(p + 3, ts_of((first << 5) + 7, 19'h4_0000), 2'd1, 1'b0, 1'b1, 24'd99);
    tdc_add(p - 3, 0, ts_of(((c0 + 99) << 5) + 31, 19'h7_FFFF));
    at_cycle(present_cycle(first + 16) + WordLag + 2);
    if (k == 3) begin
      expect_sent(48'(({16'(round == 2), 48'(first)}) >> 3), 1'b0, "interval after the gap");
      expect_ts(p, 0, ({16'(round == 2), 48'(first)} << 5) >> 3, 19'd0, "trigger on the first word");
      expect_ts(p + 3, 0, ({16'(round == 2), 48'(first)} << 5) >> 3, 19'd0,
                "trigger on the first word, later");
      if (round == 0 && u_sb.model.sent_log.size() != 0 && sent_index(48'd13) < 0) begin
        tb_error("no interval w 13 from the words 104 to 111");
      end
    end else begin
      expect_sent(48'(c0 + 103), 1'b0, "word after the gap at k 0");
      expect_sent(48'(first), 1'b0, "second word after the gap at k 0");
      if (!conv_of(p, 0, seen) || seen !== ts) tb_error("trigger after the gap at k 0 was offset");
    end
    read_counters();
  end
  min_words = 10;
  min_lanes = 12;
endtask

// AN INTERVAL FOLLOWING THE LAST SENT ONE AFTER A STEP BACK IS DROPPED
// Words b .. b + 11 at k = 3, then the time base steps back to b + 4: the partial word from
// b + 8 is discarded, b + 4 .. b + 7 are orphaned, and the interval from b + 8, number w_last
// + 1 with the unsent flag set, is dropped and counted. The one from b + 16 leaves. At k = 0
// nothing is dropped.
task automatic step_back_drops_follower_test();
  longint unsigned base;
  longint unsigned w0;
  longint unsigned drops_before;
  longint unsigned discards_before;
  int unsigned     k;
  base = 0;
  for (int round = 0; round < 4; round++) begin
    k = (round == 3) ? 0 : 3;
    if (round == 0) begin
      start_run(0, k, base);
    end else if (round == 2) begin
      // The dropped interval is word 2^24, whose number carries into the upper half of a cycle.
      enable(1'b0);
      set_dec(mode_of(2), k);
      base = (64'd1 << 27) - 64'd8;
      adc_jump_at(cyc + 2, base - 64'd16);
      enable(1'b1);
    end else begin
      restart_at(round % 3, k, base);
    end
    drops_before = u_sb.model.drops;
    discards_before = u_sb.model.discards;
    adc_jump_at(present_cycle(base + 12), base + 4);
    at_word(base + 24);
    wait_cycles(WordLag + 2);
    w0 = base >> k;
    if (k == 3) begin
      expect_sent(w0, 1'b0, "interval before the step back");
      expect_sent(w0 + 1, 1'b1, "interval after the step back");
      expect_sent(w0 + 2, 1'b0, "interval after the dropped one");
      if (u_sb.model.drops - drops_before != 1) tb_error("the step back dropped no interval");
      if (u_sb.model.discards - discards_before != 1) tb_error("the step back discarded nothing");
      if (round == 0) begin
        read_expect("DROP_COUNT", AddrCounters + 12'h8, 32'd1);
        read_expect("DISCARD_COUNT", AddrCounters + 12'h4, 32'd1);
        read_expect("IRQ_STATUS.DISCARD", AddrIrqStatus, 32'h1, 32'h1);
      end
    end else if (u_sb.model.drops != drops_before) begin
      tb_error("an interval was dropped at k 0");
    end
    read_counters();
    read_status();
  end
  min_words = 12;
endtask

// A PEAK-DETECT TRIGGER MAPS TO THE FIRST SAMPLE OF ITS PAIR
// At k = 5 one word is one decimated sample and a pair spans two words. A trigger on lane l of
// word c with c odd converts to t' = c - 1 with phase ((32 + l) << 13) | (phase >> 6), its
// place within the pair's 64 input samples; with c even, to t' = c and (l << 13) | (phase >> 6).
task automatic peak_trigger_on_pair_start_test();
  longint unsigned base;
  longint unsigned c;
  longint          p;
  int unsigned     lane;
  logic [18:0]     below;
  logic [18:0]     phase;
  base = aligned_base(5);
  start_run(1, 5, base);
  for (int i = 0; i < 16; i++) begin
    c = base + 64 + 2 * i + ((i % 2 == 0) ? 1 : 0);
    lane = (i * 7) % 32;
    below = 19'($urandom);
    p = present_cycle(c) + 2;
    tdc_add(p, i % NumTdc, ts_of((c << 5) + lane, below), 8'(i));
    if (i % 4 == 0) eng_add(p, ts_of((c << 5) + lane, below), 2'd0, 1'b1, 1'b0, 24'(i));
  end
  at_cycle(present_cycle(base + 64 + 40) + WordLag);
  for (int i = 0; i < 16; i++) begin
    c = base + 64 + 2 * i + ((i % 2 == 0) ? 1 : 0);
    lane = (i * 7) % 32;
    p = present_cycle(c) + 2;
    foreach (u_sb.model.conv_log[j]) begin
      if (u_sb.model.conv_log[j].p == p && u_sb.model.conv_log[j].lane == 0) begin
        below = u_sb.model.conv_log[j].ts[18:0];
      end
    end
    phase = ((c % 2 == 1) ? (19'(32 + lane) << 13) : (19'(lane) << 13)) | 19'(below >> 6);
    expect_ts(p, 0, (c % 2 == 1) ? c - 1 : c, phase,
              (c % 2 == 1) ? "trigger at an odd decimated sample" :
              "trigger at an even decimated sample");
    if (i % 4 == 0) expect_ts(p, -1, (c % 2 == 1) ? c - 1 : c, phase, "engine record");
  end
  min_words = 3;
  min_lanes = 20;
endtask

// A BOXCAR TRIGGER IS PLACED AGAINST THE MIDDLES OF THE DECIMATED SAMPLES
// At k = 10 the input steps from 0 to 255 at sample 1024 x 100 + 512, so decimated samples 99,
// 100 and 101 are 0, 128 and 255. A trigger on the step is moved back by (D - 1) / 2 input
// samples to 102400.5, which is decimated sample 100 with phase 0.5 / 1024 x 2^19 = 256, on
// the sample that holds the crossing's middle level.
task automatic boxcar_trigger_at_sample_middle_test();
  localparam longint unsigned Step = 64'd1024 * 100 + 512;
  longint          p;
  start_run(2, 10, 3072);
  fill = FillStep;
  fill_low = 8'd0;
  fill_high = 8'd255;
  fill_at = Step;
  p = present_cycle(Step >> 5) + 6;
  tdc_add(p, 0, ts_of(Step, 19'd0), 8'd1);
  eng_add(p + 1, ts_of(Step, 19'd0), 2'd0, 1'b0, 1'b0, 24'd0);
  // a quarter sample later, still in decimated sample 100
  tdc_add(p + 2, 5, ts_of(Step, 19'h2_0000), 8'd2);
  at_cycle(present_cycle(4095) + WordLag + 3);
  expect_ts(p, 0, 100, 19'd256, "trigger on the step");
  expect_ts(p + 1, -1, 100, 19'd256, "engine record on the step");
  expect_ts(p + 2, 0, 100, 19'd256 + 19'd128, "trigger a quarter sample after the step");
  expect_sent(3, 1'b0, "word holding the step");
  for (int ch = 0; ch < int'(NumCh); ch++) begin
    if (u_sb.model.held.data[ch][3] !== 8'd0 || u_sb.model.held.data[ch][4] !== 8'd128 ||
        u_sb.model.held.data[ch][5] !== 8'd255) begin
      tb_error($sformatf("channel %0d: decimated samples 99 to 101 are %0d %0d %0d, expected 0 128 255",
                         ch, u_sb.model.held.data[ch][3], u_sb.model.held.data[ch][4],
                         u_sb.model.held.data[ch][5]));
    end
  end
  at_cycle(present_cycle(4096 + 1024) + WordLag + 1);
  min_words = 2;
  min_lanes = 3;
endtask

task automatic run_review_test(input string name, inout bit found);
  case (name)
    "dec_gap_keeps_extended_time": gap_keeps_extended_time_test();
    "dec_step_back_drops_follower": step_back_drops_follower_test();
    "dec_peak_trigger_on_pair_start": peak_trigger_on_pair_start_test();
    "dec_boxcar_trigger_at_sample_middle": boxcar_trigger_at_sample_middle_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
