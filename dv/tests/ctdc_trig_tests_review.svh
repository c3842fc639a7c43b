/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// THRESHOLD CHANGED WITH A TRIGGER IN FLIGHT
// Edge mode with T_A = 100 and a crossing from 90 to 120. APPLY with T_A = 60 is set up 0 to 8
// cycles after the trigger's input cycle, and every second one also switches to width mode.
// The record keeps the old threshold and mode.
task automatic review_t1_test();
  tb_set_t         s;
  longint unsigned c;
  int              lane;
  int              index;
  for (int k = 0; k <= 8; k++) begin
    s = default_set();
    s.primary = $urandom % NumCh;
    s.ta = 100;
    s.ha = 10;
    start_engine(s);
    lane = 1 + $urandom % 31;
    c = next_adc_cycle() + 12;
    step_at(s.primary, u_adc.sample_time(c, lane - 1), 90.0);
    step_at(s.primary, u_adc.sample_time(c, lane), 120.0);
    step_at(s.primary, u_adc.sample_time(c + 3, 0), 10.0);
    s.ta = 60;
    set_level(0, s.ta, s.ha);
    if (k % 2 == 1) set_mode(ModeWidth, SlopeRise, SlopeEither, CondBelow);
    at_cycle(present_cycle(c) + 1 + k);
    apply();
    drain(30);
    expect_record_ts($sformatf("APPLY %0d cycles after the input cycle", k), c,
                     spec_ts(c, lane, 10, 30));
    index = find_record(present_cycle(c) + 1 + LTrig);
    if (index >= 0 && u_sb.seen_log[index].rec.mode != ModeEdge) begin
      tb_error($sformatf("APPLY offset %0d: mode %0d, the trigger was taken in edge mode", k,
                         u_sb.seen_log[index].rec.mode));
    end
  end
  min_records = 9;
endtask

// APPLY OR A GAP WHILE THE SIGNAL IS HIGH
// Positive runt mode on a full-swing square wave, and glitch mode (width < 20) on 7,200-sample
// pulses that fall 10 samples after the restart. Only the real runts and glitches between them
// may trigger.
task automatic review_t2_test();
  tb_set_t         s;
  longint unsigned c;
  longint unsigned restart;
  int              real_events;
  int              first;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.ta = 192;
  s.ha = 16;
  s.tb = 64;
  s.hb = 8;
  for (int phase = 0; phase < 2; phase++) begin
    s.mode = (phase == 0) ? ModeRunt : ModeWidth;
    s.polarity = SlopeRise;
    s.cond = CondBelow;
    s.lo = 20;
    s.hi = 100;
    start_engine(s, "", 0, 1'b1, 0.0);
    first = u_sb.seen_log.size();
    real_events = 0;
    for (int k = 0; k < 6; k++) begin
      // High pulse with a restart inside it
      c = next_adc_cycle() + 14;
      restart = c + ((phase == 0) ? 4 : 200);
      u_adc.ramp(s.primary, u_adc.sample_time(c, 3), 255.0, 3 * SampleFs);
      step_at(s.primary, u_adc.sample_time(restart, 10), 0.0);
      if (k % 2 == 0) begin
        u_adc.gap(restart - 1, 1);
      end else begin
        s.ta = (s.ta == 192) ? 190 : 192;
        set_level(0, s.ta, s.ha);
        at_cycle(present_cycle(restart) - MarkCycles);
        apply();
      end
      run_until(u_adc.sample_time(restart + 3, 0));

      // A real runt or glitch
      c = next_adc_cycle() + 4;
      step_at(s.primary, u_adc.sample_time(c, 5), (phase == 0) ? 120.0 : 255.0);
      step_at(s.primary, u_adc.sample_time(c, 5 + 8 + k), 0.0);
      real_events++;
      run_until(u_adc.sample_time(c + 4, 0));
    end
    drain();
    if (u_sb.seen_log.size() - first != real_events) begin
      tb_error($sformatf("%s mode: %0d records, expected %0d", (phase == 0) ? "runt" : "glitch",
                         u_sb.seen_log.size() - first, real_events));
    end
  end
  min_records = 12;
endtask

// AUTO TIMEOUT AND PENDING FORCE
task automatic review_t3_test();
  tb_set_t         s;
  longint          t;
  longint unsigned target;
  timed_rec_t      last;
  int              seen;

  // HOLDOFF 100,000 samples and AUTO_TIMEOUT 500 words, an edge every 3,200 words
  s = default_set();
  s.primary = $urandom % NumCh;
  s.arming = ArmAuto;
  s.holdoff = 100_000;
  s.auto_timeout = 500;
  start_engine(s);
  t = now_fs() + 100 * TRefFs;
  for (int k = 0; k < 5; k++) begin
    edge_pulse(s.primary, t, 300);
    t = t + 3200 * TRefFs;
  end
  run_until(t - 3190 * TRefFs);
  drain();
  if (u_sb.seen_log.size() != 5 || count_forced(0) != 0) begin
    tb_error($sformatf("auto with a long holdoff: %0d records, %0d forced, expected 5 real ones",
                       u_sb.seen_log.size(), count_forced(0)));
  end

  // The timeout and a real edge in one word: the edge wins
  s.holdoff = 64;
  s.auto_timeout = 30;
  write_set(s);
  apply();
  seen = u_sb.seen_log.size();
  wait_records(seen + 1, 200);
  if (u_sb.seen_log.size() == 0) return;
  last = u_sb.seen_log[u_sb.seen_log.size()-1];
  target = last.rec.ts[71:24] + s.auto_timeout + 2;
  lane_pulse(s.primary, target, 21);
  wait_records(seen + 2, 200);
  last = u_sb.seen_log[u_sb.seen_log.size()-1];
  if (last.rec.forced) tb_error("the timeout took the word of a real edge");

  // FORCE beside a real trigger in single mode, then ARM: nothing more
  s.arming = ArmSingle;
  write_set(s);
  apply();
  command(1'b1, 1'b0);
  drain(40);
  seen = u_sb.seen_log.size();
  target = next_adc_cycle() + 12;
  lane_pulse(s.primary, target, 4);
  at_cycle(present_cycle(target) + 4);
  command(1'b0, 1'b1);
  drain(40);
  command(1'b1, 1'b0);
  drain(100);
  if (u_sb.seen_log.size() != seen + 1 || u_sb.seen_log[seen].rec.forced) begin
    tb_error("the FORCE beside the single trigger fired after ARM");
  end
  min_records = 8;
endtask

// B AND A CROSSED ON ONE SAMPLE
// Runt mode, either polarity. Steps between 10 and 240 at lane 0 and lane 31 in both directions
// are no runts. Real runts of both polarities are placed between them and must all trigger.
task automatic review_t4_test();
  tb_set_t         s;
  longint unsigned c;
  int              first;
  int              runts;
  int              negatives;
  int              negative_seen;
  int              lane_up;
  int              lane_down;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.mode = ModeRunt;
  s.polarity = SlopeEither;
  s.ta = 192;
  s.ha = 16;
  s.tb = 64;
  s.hb = 8;
  start_engine(s);
  first = u_sb.seen_log.size();
  runts = 0;
  negatives = 0;
  for (int k = 0; k < 8; k++) begin
    lane_up = (k % 2 == 0) ? 0 : 31;
    lane_down = (k / 2 % 2 == 0) ? 31 : 0;
    c = next_adc_cycle() + 4;
    step_at(s.primary, u_adc.sample_time(c, lane_up), 240.0);

    // A negative runt from the high level
    step_at(s.primary, u_adc.sample_time(c + 3, 9), 120.0);
    step_at(s.primary, u_adc.sample_time(c + 3, 20), 240.0);
    runts++;
    negatives++;

    step_at(s.primary, u_adc.sample_time(c + 6, lane_down), 10.0);

    // A positive runt from the low level
    step_at(s.primary, u_adc.sample_time(c + 9, 2), 120.0);
    step_at(s.primary, u_adc.sample_time(c + 9, 30), 10.0);
    runts++;
    run_until(u_adc.sample_time(c + 12, 0));
  end
  drain();
  negative_seen = 0;
  for (int i = first; i < u_sb.seen_log.size(); i++) begin
    if (u_sb.seen_log[i].rec.negative) negative_seen++;
  end
  if (u_sb.seen_log.size() - first != runts || negative_seen != negatives) begin
    tb_error($sformatf("%0d records (%0d negative), expected %0d runts (%0d negative)",
                       u_sb.seen_log.size() - first, negative_seen, runts, negatives));
  end
  min_records = 16;
endtask

// FORCE RIGHT AFTER A GAP AND THE LANE 0 BORROW
task automatic review_t5_test();
  tb_set_t         s;
  longint unsigned c;
  longint unsigned zero;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.edge_slope = SlopeRise;
  s.ta = 100;
  s.ha = 10;

  // The stream starts 400 words before the 48-bit wrap
  start_engine(s, "", CycleMask - 400, 1'b0);

  // FORCE pending over a gap is taken at lane 0 of the first valid word, exactly
  for (int k = 0; k < 3; k++) begin
    c = next_adc_cycle() + 10;
    u_adc.gap(c, 1 + k);
    at_cycle(present_cycle(c + k) + 4);
    command(1'b0, 1'b1);
    drain(30);
    expect_record_ts("FORCE after a gap", c + k + 1, {c[47:0] + 48'(k + 1), 24'd0}, 1'b1);
  end

  // Lane 0 with a borrow, and n = d at lane 0
  c = next_adc_cycle() + 6;
  step_at(s.primary, u_adc.sample_time(c - 1, 31), 90.0);
  step_at(s.primary, u_adc.sample_time(c, 0), 120.0);
  step_at(s.primary, u_adc.sample_time(c + 3, 0), 10.0);
  step_at(s.primary, u_adc.sample_time(c + 6, 31), 80.0);
  step_at(s.primary, u_adc.sample_time(c + 7, 0), 100.0);
  step_at(s.primary, u_adc.sample_time(c + 10, 0), 10.0);
  run_until(u_adc.sample_time(c + 14, 0));
  drain();
  expect_record_ts("lane 0 with a borrow", c, spec_ts(c, 0, 10, 30));
  expect_record_ts("n = d at lane 0", c + 7, {c[47:0] + 48'd7, 24'd0});

  // Lane 0 at adc_cycle 0
  zero = 0;
  if (next_adc_cycle() > CycleMask - 20) tb_error("stream past the wrap before the lane 0 case");
  step_at(s.primary, u_adc.sample_time(CycleMask, 31), 90.0);
  step_at(s.primary, u_adc.sample_time(zero, 0), 120.0);
  step_at(s.primary, u_adc.sample_time(3, 0), 10.0);
  run_until(u_adc.sample_time(6, 0));
  drain();
  expect_record_ts("lane 0 at cycle 0", zero, spec_ts(zero, 0, 10, 30));
  if (find_record(present_cycle(zero) + 1 + LTrig) >= 0 &&
      u_sb.seen_log[find_record(present_cycle(zero) + 1 + LTrig)].rec.ts[71:48] != 24'hFF_FFFF) begin
    tb_error("lane 0 at cycle 0 did not wrap to the top of the range");
  end
  min_records = 6;
endtask

// DISPATCH
task automatic run_review_test(input string name, inout bit found);
  case (name)
    "trig_review_t1": review_t1_test();
    "trig_review_t2": review_t2_test();
    "trig_review_t3": review_t3_test();
    "trig_review_t4": review_t4_test();
    "trig_review_t5": review_t5_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
