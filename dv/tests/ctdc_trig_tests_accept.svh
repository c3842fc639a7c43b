/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// HELPERS
task automatic expect_status(string what, int unsigned bit_index, bit value);
  logic [31:0] data;
  reg_read(AddrStatus, data);
  if (data[bit_index] !== value) begin
    tb_error($sformatf("%s: STATUS 0x%08h, bit %0d should be %0d", what, data, bit_index, value));
  end
endtask

// A rising edge through the thresholds with its top held for the given samples.
function automatic void edge_pulse(int ch, longint t, int unsigned top_samples);
  u_adc.pulse(ch, t, samples_fs(top_samples), 240.0, samples_fs($urandom % 3));
endfunction

// Step up at lane k of the word with the given adc cycle, back down a few words later.
function automatic void lane_pulse(int ch, longint unsigned adc_c, int lane, real low = 10.0,
                                   real high = 240.0);
  step_at(ch, u_adc.sample_time(adc_c, lane), high);
  step_at(ch, u_adc.sample_time(adc_c + 3, 7), low);
endfunction

function automatic int unsigned count_forced(int from);
  int unsigned count;
  count = 0;
  for (int i = from; i < u_sb.seen_log.size(); i++) if (u_sb.seen_log[i].rec.forced) count++;
  return count;
endfunction

// SINGLE MODE, RE-ARMED
task automatic single_test();
  tb_set_t s;
  longint  t;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.arming = ArmSingle;
  start_engine(s);
  for (int round = 0; round < 4; round++) begin
    t = now_fs() + 3 * TRefFs;
    for (int k = 0; k < 5; k++) begin
      edge_pulse(s.primary, t, 40);
      t = t + 4 * TRefFs;
    end
    run_until(t);
    drain();
    if (u_sb.seen_log.size() != round + 1) begin
      tb_error($sformatf("round %0d: %0d records, single mode allows %0d", round,
                         u_sb.seen_log.size(), round + 1));
    end
    expect_status("after the single trigger", BitSingleDone, 1'b1);
    expect_status("after the single trigger", BitArmed, 1'b0);
    command(1'b1, 1'b0);
    expect_status("after ARM", BitSingleDone, 1'b0);
    expect_status("after ARM", BitArmed, 1'b1);
    // ARM while armed changes nothing
    command(1'b1, 1'b0);
  end
  min_records = 4;
endtask

// AUTO TIMEOUT WITH NO SIGNAL
// With HOLDOFF at 64 the word after a forced trigger is blocked and is not counted, so
// successive forced records are AUTO_TIMEOUT + 2 cycles apart.
task automatic auto_timeout_test();
  tb_set_t     s;
  int unsigned first;
  longint      spacing;
  for (int phase = 0; phase < 3; phase++) begin
    s = default_set();
    s.primary = $urandom % NumCh;
    s.arming = ArmAuto;
    s.auto_timeout = (phase == 0) ? 0 : (phase == 1) ? 1 : 20 + $urandom % 40;
    start_engine(s);
    first = u_sb.seen_log.size();
    wait_records(first + 6, 2000);
    for (int i = first + 1; i < u_sb.seen_log.size(); i++) begin
      spacing = u_sb.seen_log[i].cycle - u_sb.seen_log[i-1].cycle;
      if (!u_sb.seen_log[i].rec.forced || spacing != longint'(s.auto_timeout) + 2) begin
        tb_error($sformatf("AUTO_TIMEOUT %0d: record %0d forced %0d, %0d cycles after the last",
                           s.auto_timeout, i, u_sb.seen_log[i].rec.forced, spacing));
      end
      if (u_sb.seen_log[i].rec.ts[23:0] != 0) tb_error("forced timestamp with a fraction");
    end
  end
  min_records = 18;
endtask

// AUTO TIMEOUT MEETING A REAL TRIGGER
// The real edge is placed in the word in which the timer would force a trigger.
task automatic auto_meet_test();
  tb_set_t         s;
  longint unsigned forced_cycle;
  longint unsigned target;
  int              lanes[4] = '{17, 0, 31, 5};
  timed_rec_t      last;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.edge_slope = SlopeRise;
  s.arming = ArmAuto;
  s.auto_timeout = 40;
  start_engine(s);
  wait_records(1, 2000);
  for (int round = 0; round < 4; round++) begin
    if (u_sb.seen_log.size() == 0) return;
    last = u_sb.seen_log[u_sb.seen_log.size()-1];
    if (!last.rec.forced) tb_error("auto_meet: expected a forced record before the edge");
    forced_cycle = last.rec.ts[71:24];
    target = forced_cycle + s.auto_timeout + 2;
    lane_pulse(s.primary, target, lanes[round]);
    wait_records(u_sb.seen_log.size() + 1, 200);
    last = u_sb.seen_log[u_sb.seen_log.size()-1];
    if (last.rec.forced || last.cycle != present_cycle(target) + 1 + LTrig) begin
      tb_error($sformatf("auto_meet lane %0d: record forced %0d in cycle %0d, real edge wanted",
                         lanes[round], last.rec.forced, last.cycle));
    end
    // The next forced record follows the holdoff of the real one
    wait_records(u_sb.seen_log.size() + 1, 200);
  end
  min_records = 9;
endtask

// AUTO WITH HOLDOFF FAR ABOVE THE TIMEOUT
// Edges come every 700 words, after each 625-word holdoff has ended, so no trigger is forced.
task automatic auto_holdoff_test();
  tb_set_t s;
  longint  t;
  int      edges;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.arming = ArmAuto;
  s.holdoff = 20_000;
  s.auto_timeout = 200;
  start_engine(s);
  edges = 10;
  t = now_fs() + 100 * TRefFs;
  for (int k = 0; k < edges; k++) begin
    edge_pulse(s.primary, t, 200);
    t = t + 700 * TRefFs;
  end
  run_until(t - 690 * TRefFs);
  drain();
  if (u_sb.seen_log.size() != edges || count_forced(0) != 0) begin
    tb_error($sformatf("%0d records, %0d forced, expected %0d real ones", u_sb.seen_log.size(),
                       count_forced(0), edges));
  end

  // With the edges gone the timer runs out after the holdoff
  wait_records(edges + 1, 1200);
  if (count_forced(0) != 1) tb_error("no forced record after the last edge");
  min_records = 11;
endtask

// FORCE
task automatic force_test();
  tb_set_t         s;
  int              seen;
  longint unsigned target;
  longint          t;
  s = default_set();
  s.primary = $urandom % NumCh;
  start_engine(s);

  // Alone
  for (int k = 0; k < 3; k++) begin
    seen = u_sb.seen_log.size();
    command(1'b0, 1'b1);
    wait_records(seen + 1, 40);
    if (!u_sb.seen_log[seen].rec.forced || u_sb.seen_log[seen].rec.ts[23:0] != 0) begin
      tb_error("FORCE alone: no forced record with a whole-cycle timestamp");
    end
    expect_status("after the forced trigger", BitForcePending, 1'b0);
    wait_cycles($urandom % 7);
  end

  // Meeting a real trigger in one word, at lanes 0, 13 and 31
  for (int k = 0; k < 3; k++) begin
    seen = u_sb.seen_log.size();
    target = next_adc_cycle() + 12;
    lane_pulse(s.primary, target, (k == 0) ? 0 : (k == 1) ? 13 : 31);
    at_cycle(present_cycle(target) + 4);
    command(1'b0, 1'b1);
    drain(60);
    if (u_sb.seen_log.size() != seen + 1 || u_sb.seen_log[seen].rec.forced) begin
      tb_error($sformatf("FORCE with a real trigger: %0d records, first forced %0d",
                         u_sb.seen_log.size() - seen, u_sb.seen_log[seen].rec.forced));
    end
  end

  // While disabled
  enable(1'b0);
  seen = u_sb.seen_log.size();
  command(1'b0, 1'b1);
  expect_status("FORCE while disabled", BitForcePending, 1'b0);
  drain(40);
  enable(1'b1);
  drain(40);
  if (u_sb.seen_log.size() != seen) tb_error("FORCE while disabled made a record");

  // During a holdoff the force waits for the first eligible word
  s.holdoff = 3200;
  write_set(s);
  apply();
  seen = u_sb.seen_log.size();
  t = now_fs() + 4 * TRefFs;
  edge_pulse(s.primary, t, 100);
  run_until(t + TRefFs);
  wait_records(seen + 1, 40);
  command(1'b0, 1'b1);
  expect_status("FORCE in a holdoff", BitForcePending, 1'b1);
  expect_status("FORCE in a holdoff", BitHoldoff, 1'b1);
  wait_records(seen + 2, 200);
  if (!u_sb.seen_log[seen+1].rec.forced) tb_error("FORCE in a holdoff: no forced record after it");
  min_records = 8;
endtask

// FORCE IN SINGLE MODE
task automatic force_single_test();
  tb_set_t         s;
  int              seen;
  longint unsigned target;
  longint          t;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.arming = ArmSingle;
  start_engine(s);

  // Before the single trigger: the forced trigger is the single trigger
  command(1'b0, 1'b1);
  wait_records(1, 40);
  expect_status("forced single trigger", BitSingleDone, 1'b1);
  t = now_fs() + 3 * TRefFs;
  edge_pulse(s.primary, t, 40);
  run_until(t + 2 * TRefFs);
  drain();
  if (u_sb.seen_log.size() != 1) tb_error("a trigger after the forced single trigger");

  // ARM and FORCE in one write both act
  command(1'b1, 1'b0);
  seen = u_sb.seen_log.size();
  t = now_fs() + 3 * TRefFs;
  edge_pulse(s.primary, t, 40);
  run_until(t + 2 * TRefFs);
  drain();
  if (u_sb.seen_log.size() != seen + 1) tb_error("no single trigger after ARM");
  seen = u_sb.seen_log.size();
  command(1'b1, 1'b1);
  wait_records(seen + 1, 40);
  if (!u_sb.seen_log[seen].rec.forced) tb_error("ARM with FORCE: no forced record");

  // FORCE beside a real trigger: the real one wins and the force does not fire at the next ARM
  command(1'b1, 1'b0);
  seen = u_sb.seen_log.size();
  target = next_adc_cycle() + 12;
  lane_pulse(s.primary, target, 9);
  at_cycle(present_cycle(target) + 4);
  command(1'b0, 1'b1);
  drain(40);
  command(1'b1, 1'b0);
  drain(80);
  if (u_sb.seen_log.size() != seen + 1 || u_sb.seen_log[seen].rec.forced) begin
    tb_error("FORCE beside a real single trigger made another record");
  end
  min_records = 4;
endtask

// FORCE WRITTEN WHILE SINGLE_DONE IS SET
// The FORCE is ignored, so FORCE_PENDING stays clear and the next ARM fires nothing.
task automatic force_after_done_test();
  tb_set_t s;
  longint  t;
  int      seen;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.arming = ArmSingle;
  start_engine(s);
  for (int round = 0; round < 3; round++) begin
    seen = u_sb.seen_log.size();
    t = now_fs() + 3 * TRefFs;
    edge_pulse(s.primary, t, 40);
    run_until(t + 2 * TRefFs);
    drain();
    expect_status("single trigger", BitSingleDone, 1'b1);
    command(1'b0, 1'b1);
    expect_status("FORCE after single done", BitForcePending, 1'b0);
    command(1'b1, 1'b0);
    drain(60);
    if (u_sb.seen_log.size() != seen + 1) begin
      tb_error("a FORCE written after single done fired at ARM");
    end
  end
  min_records = 3;
endtask

// ENABLE IN MID-TRAFFIC
task automatic enable_test();
  tb_set_t s;
  longint  t;
  longint  stop;
  s = default_set();
  random_levels(s);
  s.mode = ModeEdge;
  s.edge_slope = SlopeEither;
  s.arming = ($urandom % 2 == 0) ? ArmNormal : ArmAuto;
  s.auto_timeout = 30;
  start_engine(s);
  t = now_fs() + 4 * TRefFs;
  stop = level_walk(s.primary, t, 300, 12.0, real'(s.ta) - 4.0, 243.0, 10, 120, 3);
  for (int k = 0; k < 24; k++) begin
    wait_cycles(5 + $urandom % 60);
    enable(k % 2 == 1);
  end
  run_until(stop);
  min_records = 20;
endtask

// SINGLE TRIGGER IN THE WORD OF ITS ARM
// The ARM clears STATUS.SINGLE_DONE and the trigger sets it again in one judgement, so the status
// bit never falls, and IRQ_STATUS.SINGLE_DONE must still be set.
localparam int unsigned CommandCycles = 2;  // setup phase to the judging of the first word met

// irq_o is sampled between edges. The task returns after the next rising edge, because a
// transfer started at a falling edge would leave PSEL and PENABLE of the last one standing.
task automatic sample_irq(bit expected, string msg);
  @(negedge clk);
  if (irq !== expected) tb_error(msg);
  @(posedge clk);
endtask

// TRIG is cleared first, so that SINGLE_DONE alone holds irq_o high until its own W1C.
task automatic expect_single_done(string what);
  logic [31:0] data;
  expect_status(what, BitSingleDone, 1'b1);
  expect_status(what, BitArmed, 1'b0);
  expect_status(what, BitHoldoff, 1'b0);
  reg_read(AddrIrqStatus, data);
  if (!data[IrqBitSingleDone]) begin
    tb_error($sformatf("%s: IRQ_STATUS 0x%08h, SINGLE_DONE not set", what, data));
  end

  reg_write(AddrIrqStatus, 32'(1 << IrqBitTrig));
  reg_read(AddrIrqStatus, data);
  if (data !== 32'(1 << IrqBitSingleDone)) begin
    tb_error($sformatf("%s: IRQ_STATUS 0x%08h after the W1C of TRIG, SINGLE_DONE alone expected",
                       what, data));
  end
  sample_irq(1'b1, $sformatf("%s: irq_o low with SINGLE_DONE set and enabled", what));

  reg_write(AddrIrqStatus, 32'(1 << IrqBitSingleDone));
  reg_read(AddrIrqStatus, data);
  if (data !== '0) begin
    tb_error($sformatf("%s: IRQ_STATUS 0x%08h after the W1C of SINGLE_DONE", what, data));
  end
  sample_irq(1'b0, $sformatf("%s: irq_o high with IRQ_STATUS clear", what));
endtask

// Checks that the one new record comes from the word of adc cycle target, forced at lane 0 or
// real at the crossing between lanes lane - 1 and lane.
task automatic expect_word_record(string what, int seen, longint unsigned target, bit forced,
                                  int lane);
  timed_rec_t got;
  longint     due;
  due = present_cycle(target) + 1 + LTrig;
  wait_records(seen + 1, 60);
  if (u_sb.seen_log.size() <= seen) return;
  got = u_sb.seen_log[seen];
  if (got.cycle != due || got.rec.forced !== forced) begin
    tb_error($sformatf("%s: record forced %0d in cycle %0d, expected forced %0d in cycle %0d", what,
                       got.rec.forced, got.cycle, forced, due));
  end
  if (forced && got.rec.ts !== {48'(target), 24'd0}) begin
    tb_error($sformatf("%s: forced ts %018h, expected adc cycle %012h", what, got.rec.ts, target));
  end
  if (!forced && got.rec.ts[71:19] !== 53'(target * Lanes + lane - 1)) begin
    tb_error($sformatf("%s: ts %018h outside lane %0d of adc cycle %012h", what, got.rec.ts, lane,
                       target));
  end
endtask

// ARM, with FORCE or with a rising step at the given lane, set up so that the first word it meets
// is the word of the step.
task automatic rearm_round(string what, int ch, bit with_force, int lane);
  longint unsigned target;
  longint          setup;
  int              seen;
  seen = u_sb.seen_log.size();
  target = (next_adc_cycle() + 12) & CycleMask;
  setup = present_cycle(target) + 1 + JudgeStage - CommandCycles;
  if (!with_force) lane_pulse(ch, target, lane);
  at_cycle(setup);
  command(1'b1, with_force);
  if (u_apb.last_setup_cycle != setup) begin
    tb_error($sformatf("%s: CMD set up in cycle %0d, wanted %0d", what, u_apb.last_setup_cycle,
                       setup));
  end

  expect_word_record(what, seen, target, with_force, lane);
  expect_single_done(what);
  if (u_sb.seen_log.size() != seen + 1) begin
    tb_error($sformatf("%s: %0d records, one expected", what, u_sb.seen_log.size() - seen));
  end
endtask

task automatic single_rearm_test();
  tb_set_t         s;
  longint unsigned target;
  int              lane;
  int              lanes[4];
  int              seen;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.arming = ArmSingle;
  lanes[0] = 0;
  lanes[1] = 31;
  lanes[2] = 1 + int'($urandom % 30);
  lanes[3] = int'($urandom % 32);

  // Start
  tb_reset();
  adc_start({$urandom, $urandom} & 64'h0000_FFFF_FFFF_FFFF, 10.0);
  write_set(s);
  apply();
  reg_write(AddrIrqEnable, 32'hF);
  enable(1'b1);

  // First single trigger
  seen = u_sb.seen_log.size();
  target = (next_adc_cycle() + 12) & CycleMask;
  lane = $urandom % 32;
  lane_pulse(s.primary, target, lane);
  expect_word_record("first single trigger", seen, target, 1'b0, lane);
  expect_single_done("first single trigger");

  // Re-arm rounds
  for (int round = 0; round < 8; round++) begin
    if (round % 2 == 0) begin
      rearm_round($sformatf("ARM with FORCE, round %0d", round / 2), s.primary, 1'b1, 0);
    end else begin
      rearm_round($sformatf("ARM with a step at lane %0d", lanes[round/2]), s.primary, 1'b0,
                  lanes[round/2]);
    end
  end
  min_records = 9;
endtask

// DISPATCH
task automatic run_accept_test(input string name, inout bit found);
  case (name)
    "trig_single": single_test();
    "trig_auto_timeout": auto_timeout_test();
    "trig_auto_meet": auto_meet_test();
    "trig_auto_holdoff": auto_holdoff_test();
    "trig_force": force_test();
    "trig_force_single": force_single_test();
    "trig_force_after_done": force_after_done_test();
    "trig_enable": enable_test();
    "trig_single_rearm": single_rearm_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
