/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Every packet, APB answer and irq_o cycle is checked by the scoreboard against the model. The
// outcome checks below compare the model's judgement with the outcome each trigger was built
// for, worked out in the test from the layout and the cycles.

localparam int unsigned BfmLag = 10;  // engine-record model: cycles after the word
localparam int unsigned BfmDelay = BfmLag + 5;

// Start cycles are random, and one run in four starts a few thousand cycles before the
// 48-bit wrap.
function automatic longint unsigned random_base();
  if ($urandom % 4 == 0) return (CycleMask - 300 - $urandom % 3000) & CycleMask;
  return {16'd0, 16'($urandom), $urandom};
endfunction

task automatic start_run(longint unsigned base);
  tb_reset();
  adc_start(base);
  wait_cycles(4);
  reg_write(AddrIrqEnable, 32'hF);
endtask

function automatic longint unsigned sample_of(longint unsigned word, int unsigned lane);
  return ((word & CycleMask) << 5) + lane;
endfunction

// Waits until the trigger presented in cycle p has been judged.
task automatic wait_judged(longint p);
  while (cyc < p + JudgeLag + 1) @(posedge clk);
endtask

// SMOKE
// The engine watches the same words, so with DELAY 20 every trigger is judged in the writer
// cycle of its own word.
task automatic smoke_test();
  int unsigned accepted;
  start_run(random_base());
  use_engine = 1'b1;
  engine_setup(3000);
  engine_enable(1'b1);
  set_layout(6, 64, 256, 0, 20);
  ctrl(1'b1, 1'b1);
  wait_records(5, 20000);
  read_status();
  read_counters();
  ctrl(1'b0, 1'b1);
  engine_enable(1'b0);
  drain();
  read_status();
  read_counters();

  accepted = 0;
  foreach (u_sb.model.judge_log[i]) begin
    judge_t entry;
    entry = u_sb.model.judge_log[i];
    if (entry.outcome != OutAccepted) continue;
    accepted++;
    if (entry.w != entry.trig.ts[71:24]) begin
      tb_error($sformatf("engine trigger of word %012h judged at word %012h with DELAY 20",
                         entry.trig.ts[71:24], entry.w));
    end
  end
  if (accepted < 5) tb_error($sformatf("%0d engine triggers accepted", accepted));
  min_records = 5;
endtask

// OUTCOMES
// SEG_LOG2 6 (64 words, 8 segments), PRE 64, REC 128 and a lag of 10 cycles with DELAY 15, so
// a trigger presented 10 cycles after its word is judged in the writer cycle of that word.
task automatic outcomes_test();
  longint          c0;
  longint          p[string];
  longint          n_off;
  longint unsigned c;
  int unsigned     ch;
  longint unsigned abandons;
  start_run(random_base());
  use_engine = 1'b0;
  set_layout(6, 64, 128, 0, BfmDelay);

  // full: ENABLE clear
  c0 = next_word() + 30;
  p["full_disabled"] = trig_at(sample_of(c0, 5), BfmLag);
  wait_judged(p["full_disabled"]);
  ctrl(1'b1, 1'b1);
  wait_cycles(100);

  // One record from word c0 - 2, busy until its close and in it, early in the next segment
  c0 = next_word() + 40;
  p["accepted"] = trig_at(sample_of(c0, 7), BfmLag);  // R0 c0-2, N 5, closes at word c0+2
  p["busy"] = trig_at(sample_of(c0 + 1, 3), BfmLag);
  p["busy_close"] = trig_at(sample_of(c0 + 2, 31), BfmLag);
  p["early_f1"] = trig_at(sample_of(c0 + 3, 0), BfmLag);  // F 1, d 2
  p["early_f2"] = trig_at(sample_of(c0 + 4, 0), BfmLag);  // F 2, d 2
  p["accepted_f4"] = trig_at(sample_of(c0 + 6, 0), BfmLag);  // F 4, d 2, closes at c0+7

  // Whole record already written: judged at word c0+30 with d 12, closes at once
  p["accepted_written"] = trig_at(sample_of(c0 + 20, 0), BfmLag + 10);

  // late: segment from word c0+31 full at c0+94, judged at c0+100 with d 72
  p["late"] = trig_at(sample_of(c0 + 30, 0), BfmLag + 70);

  // range: judged at word c0+110 with R0 c0+180
  p["range"] = trig_at(sample_of(c0 + 182, 0), int'(BfmLag) - 72);

  // Waits 8 words for its record: judged at c0+120 with d -8, closes at word c0+131
  p["accepted_waits"] = trig_at(sample_of(c0 + 130, 0), int'(BfmLag) - 10);

  // broken: a one-word gap at c0+150
  adc_gap(c0 + 150, 1);
  p["broken"] = trig_at(sample_of(c0 + 151, 4), BfmLag);

  // Abandoned by a gap at c0+195: judged at c0+190 with d -8
  p["abandoned"] = trig_at(sample_of(c0 + 200, 0), int'(BfmLag) - 10);
  adc_gap(c0 + 195, 1);

  // Aborted by ENABLE low: judged at c0+230 with d -28
  p["aborted"] = trig_at(sample_of(c0 + 260, 0), int'(BfmLag) - 30);

  // Judged in cycle present(c0+247), closes in present(c0+278): ENABLE low from present(c0+262)
  n_off = present_cycle(c0 + 260);
  at_cycle(n_off);
  abandons = u_sb.model.abandons;
  ctrl(1'b0, 1'b1);
  p["full_after_off"] = trig_at(sample_of(word_at(cyc + 20), 9), BfmLag);
  wait_judged(p["full_after_off"]);
  read_status();
  read_counters();

  expect_outcome(p["full_disabled"], OutFull, "trigger while disabled");
  expect_outcome(p["accepted"], OutAccepted, "first record");
  expect_outcome(p["busy"], OutBusy, "trigger during a record");
  expect_outcome(p["busy_close"], OutBusy, "trigger in the close cycle");
  expect_outcome(p["early_f1"], OutEarly, "first word of a segment");
  expect_outcome(p["early_f2"], OutEarly, "second word of a segment");
  expect_outcome(p["accepted_f4"], OutAccepted, "fourth word of a segment");
  expect_outcome(p["accepted_written"], OutAccepted, "record already written");
  expect_outcome(p["late"], OutLate, "pre-window overwritten");
  expect_outcome(p["range"], OutRange, "trigger far ahead");
  expect_outcome(p["accepted_waits"], OutAccepted, "record ahead of the words");
  expect_outcome(p["broken"], OutBroken, "gap before the judgement");
  expect_outcome(p["abandoned"], OutAccepted, "record later abandoned");
  expect_outcome(p["aborted"], OutAccepted, "record later aborted");
  expect_outcome(p["full_after_off"], OutFull, "trigger after ENABLE low");
  if (u_sb.model.aborts != 1) tb_error($sformatf("%0d aborts, expected 1", u_sb.model.aborts));
  if (u_sb.model.abandons < 1) tb_error("no record abandoned");
  drain();

  // done: REC_COUNT 2, then the third trigger is full
  set_layout(6, 64, 128, 2, BfmDelay);
  ctrl(1'b1, 1'b1);
  wait_cycles(80);
  c0 = next_word() + 30;
  p["done_1"] = trig_at(sample_of(c0, 3), BfmLag);
  p["done_2"] = trig_at(sample_of(c0 + 10, 3), BfmLag);
  p["done_full"] = trig_at(sample_of(c0 + 20, 3), BfmLag);
  wait_judged(p["done_full"]);
  read_status();
  expect_outcome(p["done_1"], OutAccepted, "first of REC_COUNT 2");
  expect_outcome(p["done_2"], OutAccepted, "second of REC_COUNT 2");
  expect_outcome(p["done_full"], OutFull, "trigger after done");
  if (!u_sb.model.done) tb_error("not done after REC_COUNT records");

  // ENABLE low and high again ends done
  ctrl(1'b0, 1'b1);
  ctrl(1'b1, 1'b1);
  wait_cycles(80);
  c0 = next_word() + 30;
  p["after_done"] = trig_at(sample_of(c0, 3), BfmLag);
  wait_judged(p["after_done"]);
  expect_outcome(p["after_done"], OutAccepted, "trigger after done ended");
  ctrl(1'b0, 1'b1);
  drain();

  // full: eight records with RD_ENABLE clear, then the ninth trigger finds no segment
  set_layout(6, 64, 128, 0, BfmDelay);
  ctrl(1'b1, 1'b0);
  wait_cycles(80);
  c0 = next_word() + 30;
  for (int i = 0; i < 8; i++) begin
    p[$sformatf("fill_%0d", i)] = trig_at(sample_of(c0 + 12 * i, $urandom % 32), BfmLag);
  end
  p["memory_full"] = trig_at(sample_of(c0 + 100, 0), BfmLag);
  wait_judged(p["memory_full"]);
  read_status();
  for (int i = 0; i < 8; i++) begin
    expect_outcome(p[$sformatf("fill_%0d", i)], OutAccepted, $sformatf("record %0d of 8", i));
  end
  expect_outcome(p["memory_full"], OutFull, "trigger with every segment complete");
  if (!u_sb.model.full()) tb_error("memory not full after eight records");

  // The readout frees segments and acquisition resumes.
  ctrl(1'b1, 1'b1);
  wait_records(u_sb.records + 8, 5000);
  wait_cycles(80);
  c0 = next_word() + 30;
  p["after_full"] = trig_at(sample_of(c0, 11), BfmLag);
  wait_judged(p["after_full"]);
  expect_outcome(p["after_full"], OutAccepted, "trigger after the readout freed segments");
  ctrl(1'b0, 1'b1);
  drain();

  // overflow: TDC source
  ch = $urandom % NumTdc;
  set_layout(6, 64, 128, 0, TdcLag + 5, 1'b1, ch);
  ctrl(1'b1, 1'b1);
  wait_cycles(120);
  c0 = next_word() + 30;
  p["overflow"] = tdc_at(sample_of(c0, 2), TdcLag, ch, 8'($urandom), 1'b1);
  p["tdc_accepted"] = tdc_at(sample_of(c0 + 10, 21), TdcLag, ch, 8'($urandom), 1'b0);
  wait_judged(p["tdc_accepted"]);
  expect_outcome(p["overflow"], OutOverflow, "TDC trigger with overflow");
  expect_outcome(p["tdc_accepted"], OutAccepted, "TDC trigger");
  ctrl(1'b0, 1'b1);
  drain();
  read_status();
  read_counters();

  for (int i = 0; i < NumOut; i++) begin
    if (u_sb.model.outcome_count[i] == 0) begin
      tb_error($sformatf("no trigger judged %s", outcome_name(outcome_e'(i))));
    end
  end
  min_records = 16;
endtask

// TDC SOURCE
// Several channels a cycle, the selected channel on any lane and sometimes twice, overflow
// flags and versions. The timestamps lag their words by TdcLag cycles.
task automatic tdc_test();
  int unsigned     ch;
  longint unsigned word;
  longint          pc;
  int unsigned     others;
  int unsigned     triggers;
  int unsigned     rec;
  start_run(random_base());
  use_engine = 1'b0;
  for (int round = 0; round < 3; round++) begin
    ch = (round == 0) ? NumTdc - 1 : $urandom % NumTdc;
    rec = 32 * (2 + $urandom % 8);
    set_layout(5, $urandom % (rec + 1), rec, 0, TdcLag + 5, 1'b1, ch);
    ctrl(1'b1, 1'b1);
    wait_cycles(130);
    word = next_word() + TdcLag;
    triggers = 0;
    while (triggers < 14) begin
      word += 8 + $urandom % 24;
      pc = present_cycle(word) + TdcLag;
      others = $urandom % NumTdc;
      for (int i = 0; i < int'(others); i++) tdc_other(pc, (ch + 1 + $urandom % 7) % 8);
      void'(tdc_at(sample_of(word, $urandom % 32), TdcLag, ch, 8'($urandom),
                   ($urandom % 6 == 0)));
      if (others + 1 < NumTdc && $urandom % 4 == 0) begin
        // a second lane of the same channel is ignored
        u_tdc.add(pc, ch, {$urandom, $urandom, 8'($urandom)}, 8'($urandom), 1'b0);
      end
      if ($urandom % 3 == 0) tdc_other(pc + 1 + $urandom % 4, (ch + 1) % 8);
      triggers++;
    end
    while (u_tdc.pending() != 0) @(posedge clk);
    wait_cycles(TdcLag + 40);
    ctrl(1'b0, 1'b1);
    drain();
    read_counters();
  end
  read_status();
  if (u_sb.model.outcome_count[OutOverflow] == 0) tb_error("no overflow trigger judged");
  min_records = 12;
endtask

task automatic run_basic_test(input string name, inout bit found);
  case (name)
    "acq_smoke": smoke_test();
    "acq_outcomes": outcomes_test();
    "acq_tdc": tdc_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
