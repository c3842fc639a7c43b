/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// EXPECTED VALUES
// Timestamp of a crossing as the Timestamps section gives it, computed here on its own.
function automatic logic [71:0] spec_ts(longint unsigned c, int lane, int n, int d);
  longint unsigned r;
  longint unsigned phase;
  logic [71:0]     ts;
  r = ((64'd1 << 27) + longint'(d) - 1) / longint'(d);
  phase = (longint'(n) * r) >> 8;
  ts = {c[47:0], 24'd0};
  ts = ts + (72'(lane) << 19);
  return ts - 72'(524288 - phase);
endfunction

// Latest record seen in a cycle. Cycle numbers start again after every reset.
function automatic int find_record(longint cycle);
  for (int i = u_sb.seen_log.size() - 1; i >= 0; i--) if (u_sb.seen_log[i].cycle == cycle) return i;
  return -1;
endfunction

// Checks the record of the word with the given adc cycle against a timestamp.
task automatic expect_record_ts(string what, longint unsigned adc_c, logic [71:0] ts,
                                bit forced = 1'b0);
  int index;
  index = find_record(present_cycle(adc_c) + 1 + LTrig);
  if (index < 0) begin
    tb_error($sformatf("%s: no record from the word of cycle %012h", what, adc_c));
  end else if (u_sb.seen_log[index].rec.ts !== ts || u_sb.seen_log[index].rec.forced !== forced) begin
    tb_error($sformatf("%s: ts %018h forced %0d, expected %018h forced %0d", what,
                       u_sb.seen_log[index].rec.ts, u_sb.seen_log[index].rec.forced, ts, forced));
  end
endtask

// Code of the sample at time t, rounded as the ADC model rounds it.
function automatic int code_at(int ch, longint t);
  real v;
  v = $floor(u_adc.value_at(ch, t) + 0.5);
  if (v < 0.0) v = 0.0;
  if (v > 255.0) v = 255.0;
  return int'(v);
endfunction

// LANE 0, THRESHOLD AND HYSTERESIS BOUNDARIES
// Edge mode, either slope, T = 100 and H = 10, on exact sample values.
task automatic lane0_test();
  tb_set_t         s;
  longint unsigned c;
  int              lane;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.edge_slope = SlopeEither;
  s.ta = 100;
  s.ha = 10;
  start_engine(s);

  // Borrow: x[-1] = 90 in the band, x[0] = 120
  c = next_adc_cycle() + 6;
  step_at(s.primary, u_adc.sample_time(c - 1, 20), 90.0);
  step_at(s.primary, u_adc.sample_time(c, 0), 120.0);
  step_at(s.primary, u_adc.sample_time(c + 3, 0), 10.0);
  run_until(u_adc.sample_time(c + 8, 0));
  drain();
  expect_record_ts("lane 0 with a borrow", c, spec_ts(c, 0, 10, 30));
  expect_record_ts("falling edge of the borrow pulse", c + 3, spec_ts(c + 3, 0, 30, 110));

  // n = d at lane 0: x[0] lies on the threshold
  c = next_adc_cycle() + 6;
  step_at(s.primary, u_adc.sample_time(c - 1, 31), 90.0);
  step_at(s.primary, u_adc.sample_time(c, 0), 100.0);
  step_at(s.primary, u_adc.sample_time(c + 3, 0), 10.0);
  run_until(u_adc.sample_time(c + 8, 0));
  drain();
  expect_record_ts("n = d at lane 0", c, {c[47:0], 24'd0});

  // A sample on the threshold inside a word
  lane = 1 + $urandom % 31;
  c = next_adc_cycle() + 6;
  step_at(s.primary, u_adc.sample_time(c, lane - 1), 50.0);
  step_at(s.primary, u_adc.sample_time(c, lane), 100.0);
  run_until(u_adc.sample_time(c + 4, 0));
  drain();
  expect_record_ts("sample on the threshold", c, spec_ts(c, lane, 50, 50));

  // A fall to T - H holds the state, one code below it falls with n = 0
  lane = 1 + $urandom % 30;
  c = next_adc_cycle() + 6;
  step_at(s.primary, u_adc.sample_time(c, lane - 1), 90.0);
  step_at(s.primary, u_adc.sample_time(c, lane + 1), 89.0);
  step_at(s.primary, u_adc.sample_time(c + 4, 3), 10.0);
  run_until(u_adc.sample_time(c + 8, 0));
  drain();
  expect_record_ts("fall one code below T - H", c, spec_ts(c, lane + 1, 0, 1));
  min_records = 5;
endtask

// 48-BIT CYCLE WRAP
// The stream starts 100 words before the wrap of adc_cycle.
task automatic cycle_wrap_test();
  tb_set_t         s;
  longint unsigned c;
  longint unsigned zero;
  int              lane;
  int              pre_lane;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.ta = 100;
  s.ha = 10;
  start_engine(s, "", CycleMask - 100, 1'b0);
  zero = 0;
  if (next_adc_cycle() > CycleMask - 30) tb_error("stream past the wrap before the first edge");

  // Just before the wrap
  c = CycleMask - 8;
  pre_lane = 3 + $urandom % 28;
  step_at(s.primary, u_adc.sample_time(c, pre_lane - 1), 95.0);
  step_at(s.primary, u_adc.sample_time(c, pre_lane), 140.0);
  step_at(s.primary, u_adc.sample_time(c + 3, 0), 10.0);

  // A FORCE pending over the last two words before the wrap, which are a gap, is taken on the
  // word of cycle 0 with the timestamp 0
  u_adc.gap(CycleMask - 1, 2);
  at_cycle(present_cycle(CycleMask) + 4);
  command(1'b0, 1'b1);

  // After the wrap
  lane = 1 + $urandom % 31;
  step_at(s.primary, u_adc.sample_time(9, lane - 1), 60.0);
  step_at(s.primary, u_adc.sample_time(9, lane), 200.0);
  step_at(s.primary, u_adc.sample_time(12, 0), 10.0);
  run_until(u_adc.sample_time(16, 0));
  drain();
  expect_record_ts("before the wrap", c, spec_ts(c, pre_lane, 5, 45));
  expect_record_ts("FORCE on the word of cycle 0", zero, '0, 1'b1);
  expect_record_ts("after the wrap", 9, spec_ts(9, lane, 40, 140));
  min_records = 3;
endtask

// WIDTHS AT LO AND HI
// Positive pulses of exact widths around LO and HI under every condition.
task automatic width_limits_test();
  tb_set_t         s;
  longint unsigned widths[$];
  longint unsigned expected[$];
  longint unsigned c;
  int              start_lane;
  int              first;
  int              index;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.mode = ModeWidth;
  s.polarity = SlopeRise;
  s.lo = 20 + $urandom % 40;
  s.hi = s.lo + 10 + $urandom % 40;
  start_engine(s);
  widths = '{s.lo - 1, s.lo, s.lo + 1, s.hi - 1, s.hi, s.hi + 1, 1, 2 * s.hi};
  for (int cond = 0; cond < 4; cond++) begin
    s.cond = cond;
    write_set(s);
    apply();
    expected.delete();
    first = u_sb.seen_log.size();
    foreach (widths[k]) begin
      if (cond_met(cond, widths[k], s.lo, s.hi)) expected.push_back(widths[k]);
      c = next_adc_cycle() + 4;
      start_lane = $urandom % 32;
      step_at(s.primary, u_adc.sample_time(c, start_lane), 240.0);
      step_at(s.primary, u_adc.sample_time(c + (start_lane + widths[k]) / 32,
                                           (start_lane + widths[k]) % 32), 10.0);
      run_until(u_adc.sample_time(c + (start_lane + widths[k]) / 32 + 3, 0));
    end
    drain();
    if (u_sb.seen_log.size() - first != expected.size()) begin
      tb_error($sformatf("COND %0d, LO %0d, HI %0d: %0d records, expected %0d", cond, s.lo, s.hi,
                         u_sb.seen_log.size() - first, expected.size()));
    end else begin
      foreach (expected[k]) begin
        index = first + k;
        if (u_sb.seen_log[index].rec.width != expected[k]) begin
          tb_error($sformatf("COND %0d: width %0d, expected %0d", cond,
                             u_sb.seen_log[index].rec.width, expected[k]));
        end
      end
    end
  end
  min_records = 8;
endtask

// SATURATED WIDTH
// One pulse of 2^24 + 100 samples, about 524,300 cycles, with HI one below the saturated width.
task automatic width_saturate_test();
  tb_set_t         s;
  longint unsigned c;
  longint unsigned length;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.mode = ModeWidth;
  s.polarity = SlopeEither;
  s.cond = CondAbove;
  s.lo = 0;
  s.hi = WidthMax - 1;
  start_engine(s);
  length = WidthMax + 101;
  c = next_adc_cycle() + 4;
  step_at(s.primary, u_adc.sample_time(c, 5), 240.0);
  step_at(s.primary, u_adc.sample_time(c + (5 + length) / 32, (5 + length) % 32), 10.0);
  run_until(u_adc.sample_time(c + (5 + length) / 32 + 3, 0));
  drain();
  if (u_sb.seen_log.size() != 1 || u_sb.seen_log[0].rec.width != WidthMax) begin
    tb_error($sformatf("%0d records, expected one with the saturated width",
                       u_sb.seen_log.size()));
  end
  min_records = 1;
endtask

// SQUARE WAVE WITH A CROSSING ON EVERY SAMPLE
// Width mode counts the one-sample pulses, edge mode the edges, each limited by the holdoff.
task automatic fast_square_test();
  tb_set_t s;
  longint  t;
  s = default_set();
  s.primary = $urandom % NumCh;
  for (int phase = 0; phase < 2; phase++) begin
    s.mode = (phase == 0) ? ModeWidth : ModeEdge;
    s.polarity = SlopeEither;
    s.edge_slope = SlopeEither;
    s.cond = CondBelow;
    s.lo = 2;
    s.hi = 100;
    s.holdoff = 64 + $urandom % 40;
    start_engine(s);
    t = u_adc.sample_time(next_adc_cycle() + 4, 0);
    for (int k = 0; k < 32 * 24; k++) begin
      u_adc.point(s.primary, u_adc.sample_time(next_adc_cycle() + 4 + k / 32, k % 32),
                  (k % 2 == 0) ? 245.0 : 10.0);
    end
    run_until(u_adc.sample_time(next_adc_cycle() + 30, 0));
    drain();
  end
  min_records = 8;
endtask

// SERIAL CLOCK ON EVERY SECOND SAMPLE, AND A PATTERN OVER MANY WORDS
task automatic serial_fast_test();
  tb_set_t     s;
  longint      t;
  longint      bit_fs;
  logic [63:0] bits;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.clock = (s.primary + 1) % NumCh;
  s.mode = ModePattern;
  s.pattern = {$urandom, $urandom};
  s.mask = '1;
  for (int phase = 0; phase < 2; phase++) begin
    start_engine(s);
    bit_fs = (phase == 0) ? 2 * TRefFs / Lanes : 40 * TRefFs / Lanes;
    t = u_adc.sample_time(next_adc_cycle() + 4, 0) - SampleFs / 4;
    for (int frame = 0; frame < 3; frame++) begin
      for (int b = 0; b < 64; b++) bits[63-b] = s.pattern[b];
      if (frame == 1) bits[$urandom % 64] ^= 1'b1;
      u_adc.serial(s.clock, s.primary, t, bit_fs, bits, 64, 10.0, 245.0, 0);
      t = t + 65 * bit_fs;
    end
    run_until(t + 4 * TRefFs);
    drain();
  end
  min_records = 3;
endtask

// HOLDOFF ENDING INSIDE A WORD
// Crossings every three samples, so the first eligible lane follows the holdoff end closely.
task automatic holdoff_midword_test();
  tb_set_t s;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.edge_slope = SlopeEither;
  for (int phase = 0; phase < 3; phase++) begin
    s.holdoff = (phase == 0) ? 10 : 65 + $urandom % 300;
    start_engine(s);
    for (int k = 0; k < 32 * 40; k++) begin
      u_adc.point(s.primary, u_adc.sample_time(next_adc_cycle() + 4 + k / 32, k % 32),
                  ((k / 3) % 2 == 0) ? 245.0 : 10.0);
    end
    run_until(u_adc.sample_time(next_adc_cycle() + 46, 0));
    drain();
  end
  min_records = 12;
endtask

// APPLY AT EVERY OFFSET FROM A TRIGGER
// The setup phase of APPLY lies k cycles after the input cycle of a trigger's word, for k from
// -6 to 15, and switches T_A between 100 and 140. A mark at or before the trigger's word gives it
// the new threshold, a later one leaves it the old.
task automatic apply_stages_test();
  tb_set_t         s;
  longint unsigned c;
  int              old_t;
  int              new_t;
  int              expected_t;
  int              expected_lane;
  int              index;
  longint          input_cycle;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.ta = 100;
  s.ha = 10;
  start_engine(s);
  for (int k = -6; k <= 15; k++) begin
    old_t = s.ta;
    new_t = (s.ta == 100) ? 140 : 100;
    c = next_adc_cycle() + 24;
    u_adc.ramp(s.primary, u_adc.sample_time(c, 8) - SampleFs / 3, 240.0, 12 * SampleFs);
    u_adc.ramp(s.primary, u_adc.sample_time(c + 4, 0), 20.0, 4 * SampleFs);
    s.ta = new_t;
    set_level(0, s.ta, s.ha);
    expected_t = (k + 3 <= 0) ? new_t : old_t;
    expected_lane = -1;
    for (int lane = 0; lane < 32 && expected_lane < 0; lane++) begin
      if (code_at(s.primary, u_adc.sample_time(c, lane)) >= expected_t) expected_lane = lane;
    end
    input_cycle = present_cycle(c) + 1;
    at_cycle(input_cycle + k);
    apply();
    drain(30);
    index = find_record(input_cycle + LTrig);
    if (index < 0) begin
      tb_error($sformatf("APPLY at offset %0d: no record", k));
    end else if (((u_sb.seen_log[index].rec.ts[23:0] + 24'h7_FFFF) >> 19) != expected_lane) begin
      tb_error($sformatf("APPLY at offset %0d: fraction 0x%06h, expected lane %0d for T = %0d", k,
                         u_sb.seen_log[index].rec.ts[23:0], expected_lane, expected_t));
    end
  end
  min_records = 22;
endtask

// APPLY AND A GAP IN THE MIDDLE OF A PATTERN
// A 12-bit pattern with both end bits set is sent once in a frame of zeros. In every second frame
// a one-word gap or an APPLY mark falls inside the pattern's bits, and no match may follow.
task automatic serial_restart_test();
  tb_set_t         s;
  logic [63:0]     bits;
  longint          t;
  longint          bit_fs;
  longint          restart_fs;
  longint unsigned restart_word;
  int unsigned     place;
  int              first;
  int              expected_matches;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.clock = (s.primary + 1) % NumCh;
  s.mode = ModePattern;
  s.pattern = 64'({$urandom} & 32'h0000_07FE) | 64'h801;
  s.mask = 64'hFFF;
  start_engine(s);
  first = u_sb.seen_log.size();
  expected_matches = 0;
  bit_fs = 8 * TRefFs / Lanes + 7;
  for (int frame = 0; frame < 8; frame++) begin
    place = 20 + $urandom % 20;
    bits = '0;
    for (int b = 0; b < 12; b++) bits[place+11-b] = s.pattern[b];
    t = now_fs() + 6 * TRefFs;
    u_adc.serial(s.clock, s.primary, t, bit_fs, bits, 64, 10.0, 245.0, SampleFs);
    if (frame % 2 == 0) begin
      expected_matches++;
    end else begin
      restart_fs = t + longint'(place + 3 + $urandom % 7) * bit_fs;
      restart_word = (align_base + longint'(restart_fs / TRefFs)) & CycleMask;
      if (frame % 4 == 1) begin
        u_adc.gap(restart_word, 1);
      end else begin
        at_cycle(present_cycle(restart_word) - MarkCycles);
        apply();
      end
    end
    run_until(t + 64 * bit_fs + 2 * TRefFs);
  end
  drain();
  if (u_sb.seen_log.size() - first != expected_matches) begin
    tb_error($sformatf("%0d matches, expected %0d", u_sb.seen_log.size() - first,
                       expected_matches));
  end
  min_records = 4;
endtask

// DISPATCH
task automatic run_corner_test(input string name, inout bit found);
  case (name)
    "trig_lane0": lane0_test();
    "trig_cycle_wrap": cycle_wrap_test();
    "trig_width_limits": width_limits_test();
    "trig_width_saturate": width_saturate_test();
    "trig_fast_square": fast_square_test();
    "trig_serial_fast": serial_fast_test();
    "trig_holdoff_midword": holdoff_midword_test();
    "trig_apply_stages": apply_stages_test();
    "trig_serial_restart": serial_restart_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
