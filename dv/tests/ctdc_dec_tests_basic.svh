/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Every output word, held cycle, converted lane, record, APB answer and irq_o cycle is checked
// by the scoreboard against the model. The checks below compare the model's account with what
// each test built.

// RUN SET-UP
// Start cycles are random, and one run in four starts a few thousand cycles before the
// 48-bit wrap.
function automatic longint unsigned random_base();
  if ($urandom % 4 == 0) return (CycMask - 300 - $urandom % 3000) & CycMask;
  return {16'd0, 16'($urandom), $urandom};
endfunction

function automatic ctdc_dec_pkg::dec_mode_e mode_of(int unsigned m);
  return ctdc_dec_pkg::dec_mode_e'(m);
endfunction

function automatic string mode_name(int unsigned m);
  case (m)
    0: return "sample";
    1: return "peak";
    2: return "boxcar";
    default: return "reserved";
  endcase
endfunction

// Resets, sets the decimation and starts the stream. With on set, ENABLE is set before the
// first word, so building starts at once when the base is the first word of an interval.
task automatic start_run(int unsigned m, int unsigned k, longint unsigned base, bit on = 1'b1);
  tb_reset();
  reg_write(AddrIrqEnable, 32'h3);
  set_dec(mode_of(m), k);
  if (on) enable(1'b1);
  adc_start(base);
endtask

// First word of the interval two intervals after the word presented in cycle n
function automatic longint unsigned next_interval(longint n, int unsigned k);
  return (((word_at(n) >> k) + 2) << k) & CycMask;
endfunction

// New setting with the stream moved on to base, the first word of an interval well ahead. The
// jump lands two intervals of k = 3 before base while ENABLE is clear, so no partial word is
// broken by it and base starts an interval with ENABLE set.
task automatic restart_at(int unsigned m, int unsigned k, output longint unsigned base);
  longint n;
  enable(1'b0);
  set_dec(mode_of(m), k);
  n = cyc + 2;
  base = next_interval(n, 3) + 64'd16;
  adc_jump_at(n, base - 64'd16);
  enable(1'b1);
endtask

// TRIGGERS
// A TDC lane or engine record in each cycle of from..to with the given percentage, stamped on
// a sample of a word up to 150 cycles before its presentation or a few after it. Cycles that
// already hold an event are left as they are.
function automatic void random_triggers(longint from, longint to, int unsigned pct,
                                        bit with_engine = 1'b1);
  longint unsigned c;
  int unsigned     lanes;
  for (longint n = from; n <= to; n++) begin
    if ($urandom % 100 >= pct) continue;
    if (u_tdc.count_at(n) != 0 || u_trig.busy_at(n)) continue;
    lanes = 1 + $urandom % NumTdc;
    for (int i = 0; i < int'(lanes); i++) begin
      c = word_at(n - 150 + $urandom % 160);
      tdc_add(n, $urandom % 8, ts_of((c << 5) + $urandom % 32, 19'($urandom)), 8'($urandom),
              $urandom % 8 == 0);
    end
    if (with_engine && $urandom % 2 == 0) begin
      c = word_at(n - 150 + $urandom % 160);
      eng_add(n, ts_of((c << 5) + $urandom % 32, 19'($urandom)), 2'($urandom), 1'($urandom),
              1'($urandom), 24'($urandom));
    end
  end
endfunction

// ONE SETTING
// ENABLE is cleared, the setting written and ENABLE set again, and the stream jumps to the first
// word of an interval, so that exactly `intervals` intervals are built and leave.
task automatic run_setting(int unsigned m, int unsigned k, int unsigned intervals,
                           int unsigned trig_pct = 10);
  longint          n;
  longint unsigned c0;
  int unsigned     earlier;
  int unsigned     built;
  longint          span;
  longint unsigned sent_before;
  enable(1'b0);
  set_dec(mode_of(m), k);
  enable(1'b1);
  n = cyc + 2;
  c0 = next_interval(n, k);
  adc_jump_at(n, c0);
  earlier = u_sb.model.sent_log.size();
  sent_before = u_sb.model.words_sent;
  // Dense triggers over the first few thousand cycles and a few over the rest, since every
  // trigger waiting in the models costs time in every cycle.
  span = longint'(intervals) * (1 << k);
  random_triggers(n + 2, n + ((span < 3000) ? span : 3000), trig_pct);
  for (int i = 0; i < 16 && span > 3000; i++) begin
    random_triggers(n + 3000 + (span - 3000) * i / 16, n + 3000 + (span - 3000) * i / 16, 100);
  end
  at_cycle(n + longint'(intervals) * (1 << k) + WordLag + 2);
  built = 0;
  for (int i = int'(earlier); i < u_sb.model.sent_log.size(); i++) begin
    if (u_sb.model.sent_log[i].q >= n && u_sb.model.sent_log[i].q < n + intervals * (1 << k)) begin
      built++;
    end
  end
  if (built != intervals) begin
    tb_error($sformatf("%s k %0d: %0d intervals completed from the jump on, %0d built",
                       mode_name(m), k, built, intervals));
  end
  if (u_sb.model.words_sent == sent_before) begin
    tb_error($sformatf("%s k %0d: no word sent", mode_name(m), k));
  end
endtask

// SMOKE
task automatic smoke_test();
  start_run(2, 2, 64'h1000);
  random_triggers(cyc + 2, cyc + 300, 20);
  wait_cycles(320);
  read_status();
  read_counters();
  min_words = 60;
  min_lanes = 20;
endtask

// EVERY SETTING
// Every k in every mode, peak detect from k = 1. +KFROM, +KTO and +MODE narrow the sweep, so
// that the long intervals of the high settings run one mode at a time.
task automatic modes_test();
  int unsigned k_from;
  int unsigned k_to;
  int          only_mode;
  int unsigned intervals;
  longint unsigned expected;
  if (!$value$plusargs("KFROM=%d", k_from)) k_from = 0;
  if (!$value$plusargs("KTO=%d", k_to)) k_to = 11;
  if (!$value$plusargs("MODE=%d", only_mode)) only_mode = -1;
  // The long intervals of the high settings would make a dump of tens of megabytes.
  if (k_to <= 11) dump_start(test_name);
  start_run(0, 0, random_base(), 1'b0);
  expected = 0;
  for (int m = 0; m < 3; m++) begin
    if (only_mode >= 0 && m != only_mode) continue;
    for (int unsigned k = k_from; k <= k_to; k++) begin
      if (m == 1 && k == 0) continue;
      intervals = (k <= 9) ? 6 : (k <= 11) ? 3 : (k <= 15) ? 1 : 2;
      fill = fill_e'($urandom % 5);
      ramp_shift = $urandom % (k + 1);
      fill_low = 8'($urandom);
      fill_at = ({16'd0, word_at(cyc + 10)} << 5) + $urandom % (32 << k);
      run_setting(m, k, intervals, 10);
      expected += intervals;
    end
  end
  enable(1'b0);
  read_status();
  read_counters();
  min_words = expected / 2;
  min_lanes = 1;
  if (k_to <= 11) dump_check();
endtask

// HAND-OVER FROM THE WORD TO THE ACROSS-CYCLE REDUCTION
// k = 4, 5 and 6 in every mode, with many intervals and dense triggers.
task automatic handover_test();
  longint unsigned c;
  start_run(0, 4, random_base(), 1'b0);
  for (int m = 0; m < 3; m++) begin
    for (int unsigned k = 4; k <= 6; k++) begin
      fill = (k == 5) ? FillPattern : fill_e'($urandom % 5);
      ramp_shift = k - 1;
      run_setting(m, k, 12, 30);
    end
  end

  // BUILDING in the middle of an interval at k = 6, with the stream steady
  c = next_interval(cyc + 2, 6);
  at_word(c + 30);
  read_expect("STATUS mid-interval", AddrStatus, 32'h3);
  enable(1'b0);
  wait_cycles(10);
  read_expect("STATUS with ENABLE clear", AddrStatus, 32'h0);
  read_counters();
  min_words = 9 * 12;
  min_lanes = 100;
endtask

// BOXCAR ROUNDING AND LIMITS
// A ramp rising by one every sample puts the mean of every even group of samples exactly half
// way between two codes, and so does one rising every 2^(k - 1) samples. All-zero and all-255
// input must come out unchanged, at k = 16 too.
task automatic boxcar_limits_test();
  start_run(2, 1, random_base(), 1'b0);
  for (int unsigned k = 1; k <= 8; k++) begin
    fill = FillRamp;
    ramp_shift = 0;
    run_setting(2, k, 3, 0);
    ramp_shift = k - 1;
    run_setting(2, k, 3, 0);
  end
  fill = FillConst;
  for (int unsigned k = 0; k <= 12; k += 3) begin
    fill_low = 8'd0;
    run_setting(2, k, 2, 0);
    check_held_constant(8'd0, "all-zero boxcar");
    fill_low = 8'd255;
    run_setting(2, k, 2, 0);
    check_held_constant(8'd255, "all-255 boxcar");
  end
  fill_low = 8'd255;
  run_setting(2, 16, 1, 0);
  check_held_constant(8'd255, "all-255 boxcar at k 16");
  min_words = 60;
endtask

// The last word sent, every lane of every channel
function automatic void check_held_constant(logic [7:0] value, string what);
  foreach (u_sb.model.held.data[ch]) begin
    foreach (u_sb.model.held.data[ch][j]) begin
      if (u_sb.model.held.data[ch][j] !== value) begin
        tb_error($sformatf("%s: model word channel %0d lane %0d is %0d", what, ch, j,
                           u_sb.model.held.data[ch][j]));
        return;
      end
    end
  end
endfunction

// PEAK DETECT ON CONSTANT INPUT
// Minimum and maximum of a flat span are the same code.
task automatic peak_constant_test();
  start_run(1, 1, random_base(), 1'b0);
  fill = FillConst;
  for (int unsigned k = 1; k <= 10; k++) begin
    fill_low = (k % 3 == 0) ? 8'd0 : (k % 3 == 1) ? 8'd255 : 8'($urandom);
    run_setting(1, k, 2, 5);
    check_held_constant(fill_low, "peak detect of a constant");
  end
  min_words = 20;
endtask

// EVERY TDC LANE IN ONE CYCLE
// Every lane valid in the same cycles, overflow-flagged ones among them, in every mode. Lanes
// without an event carry random contents that must leave as 0.
task automatic tdc_lanes_test();
  longint          n;
  longint unsigned c;
  start_run(0, 3, random_base(), 1'b0);
  for (int m = 0; m < 3; m++) begin
    enable(1'b0);
    set_dec(mode_of(m), 3 + m);
    enable(1'b1);
    n = cyc + 4;
    for (int round = 0; round < 20; round++) begin
      for (int lane = 0; lane < int'(NumTdc); lane++) begin
        c = word_at(n - 40 + $urandom % 50);
        tdc_add(n, lane, ts_of((c << 5) + $urandom % 32, 19'($urandom)), 8'($urandom),
                lane % 2 == 1 || $urandom % 4 == 0);
      end
      if (round % 3 == 0) begin
        c = word_at(n - 20);
        eng_add(n, ts_of(c << 5, 19'($urandom)), 2'($urandom), 1'b1, 1'b0, 24'($urandom));
      end
      n += 1 + $urandom % 3;
    end
    at_cycle(n + 20);
  end
  // Lanes while ENABLE is clear leave as 0 and are not counted.
  enable(1'b0);
  n = cyc + 4;
  for (int lane = 0; lane < int'(NumTdc); lane++) tdc_add(n, lane, ts_of(word_at(n) << 5, '1));
  eng_add(n, ts_of(word_at(n) << 5, '1));
  at_cycle(n + 20);
  read_counters();
  if (u_sb.model.counter[CntTrig] < 60 * NumTdc) begin
    tb_error($sformatf("TRIG_COUNT %0d in the model after %0d lanes", u_sb.model.counter[CntTrig],
                       60 * NumTdc));
  end
  min_words = 10;
  min_lanes = 60 * NumTdc;
endtask

// ENGINE RECORD WITH EVERY FIELD SET
task automatic engine_record_test();
  longint n;
  start_run(2, 4, random_base());
  u_trig.junk = 1'b1;
  n = cyc + 40;
  for (int m = 0; m < 3; m++) begin
    u_trig.seq = 16'hFFFF;
    eng_add(n, ts_of(word_at(n - 30) << 5 | 31, '1), 2'b11, 1'b1, 1'b1, 24'hFF_FFFF);
    eng_add(n + 1, '1, 2'b11, 1'b1, 1'b1, 24'hFF_FFFF);
    eng_add(n + 2, ts_of(word_at(n - 10) << 5, '0), 2'b10, 1'b1, 1'b1, 24'h80_0001);
    at_cycle(n + 20);
    enable(1'b0);
    set_dec(mode_of(m == 0 ? 1 : 0), 1 + m);
    enable(1'b1);
    n = cyc + 10;
  end
  wait_cycles(20);
  min_words = 5;
  min_lanes = 9;
endtask

task automatic run_basic_test(input string name, inout bit found);
  case (name)
    "dec_smoke": smoke_test();
    "dec_modes": modes_test();
    "dec_handover": handover_test();
    "dec_boxcar_limits": boxcar_limits_test();
    "dec_peak_constant": peak_constant_test();
    "dec_tdc_lanes": tdc_lanes_test();
    "dec_engine_record": engine_record_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
