/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`define CTDC_ACQ_REVIEW_TESTS

// The helpers of the corner tests (window arithmetic, judgement checks, dump) are used here.

// Triggers whose windows follow each other with readout time between them, so that with DELAY
// set by the rule every one is accepted. Returns the last presentation cycle.
function automatic longint spaced_triggers(int unsigned count, int unsigned pre, int unsigned rec,
                                           int lag, bit tdc, int unsigned ch,
                                           ref longint cycles[$]);
  longint unsigned next_r0;
  longint unsigned t;
  acq_window_t     win;
  longint          p;
  int unsigned     slack;
  slack = NumCh * rec / 32 + 10;
  next_r0 = next_word() + lag + 40;
  for (int i = 0; i < int'(count); i++) begin
    t = ((next_r0 + $urandom % 3) << 5) + pre + $urandom % 32;
    win = acq_window(t, pre, rec);
    if (tdc) p = tdc_at(t, lag, ch, 8'($urandom), 1'b0);
    else p = trig_at(t, lag);
    cycles.push_back(p);
    next_r0 = win.r1 + 1 + slack;
  end
  return p;
endfunction

// LATE TRIGGERS AT SMALL SEGMENTS
// Engine source at SEG_LOG2 3 and 4 with DELAY 20: the trigger engine itself, then the
// engine-record model on every lane, then a TDC source with DELAY = lag + 5.
task automatic review_a1_test();
  int unsigned     sw;
  int unsigned     rec;
  int unsigned     pre;
  longint unsigned base[NumOut];
  longint unsigned closes;
  longint unsigned judged;
  longint          cycles[$];
  longint          last;
  int unsigned     ch;
  acq_dump_start("acq_review_a1");
  start_run(random_base());
  for (int k = 3; k <= 4; k++) begin
    sw = 1 << k;
    for (int source = 0; source < 3; source++) begin
      rec = 32 * (1 + $urandom % (sw - 1));
      pre = (source == 0) ? $urandom % (rec + 1) : rec * ($urandom % 2);
      // An engine crossing on lane 0 is stamped in the word before, one more word of distance.
      if (source == 0 && pre > 32 * (sw - 2)) pre = 32 * (sw - 2);
      ch = $urandom % NumTdc;
      acq_relayout(k, pre, rec, 0, (source == 2) ? TdcLag + 5 : EngLag + 5, source == 2, ch);
      use_engine = (source == 0);
      acq_clear_counters();
      foreach (base[i]) base[i] = u_sb.model.outcome_count[i];
      closes = u_sb.model.closes;
      ctrl(1'b1, 1'b1);
      wait_cycles(EngLag + 5 + 2 * sw + 10);
      cycles.delete();
      case (source)
        0: begin
          // Pattern samples cross 128 within a few samples, so the holdoff spaces the triggers.
          engine_setup(pre + rec + 64 + 32 * (NumCh * rec / 32 + 12));
          engine_enable(1'b1);
          wait_records(u_sb.records + 10, 20000);
          engine_enable(1'b0);
          wait_cycles(60);
        end
        1: begin
          last = spaced_triggers(12, pre, rec, EngLag, 1'b0, 0, cycles);
          wait_judged(last);
        end
        default: begin
          last = spaced_triggers(12, pre, rec, TdcLag, 1'b1, ch, cycles);
          wait_judged(last);
        end
      endcase
      acq_wait_closed($sformatf("SEG_LOG2 %0d source %0d", k, source));
      foreach (cycles[i]) acq_expect(cycles[i], OutAccepted, $sformatf("SEG_LOG2 %0d trigger %0d", k, i));
      judged = 0;
      for (int i = 0; i < NumOut; i++) judged += u_sb.model.outcome_count[i] - base[i];
      tb_info($sformatf("SEG_LOG2 %0d source %0d PRE %0d REC %0d: %0d judged, %0d accepted, %0d closed",
                        k, source, pre, rec, judged,
                        u_sb.model.outcome_count[OutAccepted] - base[OutAccepted],
                        u_sb.model.closes - closes));
      if (judged < 10) tb_error($sformatf("only %0d triggers judged", judged));
      if (u_sb.model.outcome_count[OutAccepted] - base[OutAccepted] != judged) begin
        tb_error($sformatf("SEG_LOG2 %0d source %0d: %0d of %0d triggers accepted", k, source,
                           u_sb.model.outcome_count[OutAccepted] - base[OutAccepted], judged));
      end
      ctrl(1'b0, 1'b1);
      drain();
      read_counters();
      acq_expect_counter(CntEarly, 0, "EARLY_COUNT");
      acq_expect_counter(CntLate, 0, "LATE_COUNT");
      acq_expect_counter(CntTaken, judged, "TAKEN_COUNT");
      acq_expect_counter(CntRead, judged, "READ_COUNT");
    end
  end
  use_engine = 1'b0;
  acq_dump_check();
  min_records = 60;
endtask

// JUDGEMENT AFTER THE CYCLE'S OWN WRITE
// SEG_LOG2 6 with a word every cycle. Each case is built on the judging word W: the trigger's
// R0 lies d words before it, and a one-word gap F words before W leaves F at the judgement.
// With word_kind 1 the word of the judging cycle is a gap, with 2 it is a jump.
task automatic a2_case(int unsigned f_want, longint d, int unsigned rec, int unsigned pre,
                       int unsigned lane, int word_kind, outcome_e outcome, string what);
  longint unsigned w;
  longint unsigned t;
  longint          p;
  acq_window_t     win;
  w = next_word() + 120;
  if (f_want < 64) adc_gap(w - f_want, 1);
  t = ((w - d) << 5) + pre + lane;
  win = acq_window(t, pre, rec);
  p = acq_trig_d(t, pre, d, BfmDelay);
  case (word_kind)
    1: adc_gap(w, 1);
    2: begin
      at_cycle(present_cycle(w) - 1);
      adc_jump(w + 500 + $urandom % 500);
    end
    default: ;
  endcase
  wait_judged(p);
  case (word_kind)
    1: acq_expect(p, OutBroken, {what, ", gap in the judging cycle"}, -(64'sd1 <<< 41), 0);
    2: acq_expect(p, OutBroken, {what, ", jump in the judging cycle"}, -(64'sd1 <<< 41), 1);
    default: acq_expect(p, outcome, what, d, f_want);
  endcase
  acq_wait_closed(what);
  if (outcome == OutAccepted && word_kind == 0 && d >= longint'(win.words) - 1 &&
      acq_closed_at(p) != p + JudgeLag) begin
    tb_error($sformatf("%s: record written by the judgement closed in cycle %0d, judged in %0d",
                       what, acq_closed_at(p), p + JudgeLag));
  end
endtask

task automatic review_a2_test();
  int unsigned f_list[2] = '{5, 17};
  int unsigned pre;
  acq_dump_start("acq_review_a2");
  start_run(random_base());
  set_layout(6, 0, 128, 0, BfmDelay);
  ctrl(1'b1, 1'b1);
  wait_cycles(100);

  // Early boundary, F below SEG_WORDS
  foreach (f_list[i]) begin
    a2_case(f_list[i], f_list[i] - 1, 128, 0, 0, 0, OutAccepted, $sformatf("d = F - 1, F %0d", f_list[i]));
    a2_case(f_list[i], f_list[i], 128, 0, 0, 0, OutEarly, $sformatf("d = F, F %0d", f_list[i]));
    a2_case(f_list[i], f_list[i] - 1, 128, 0, 0, 1, OutBroken, $sformatf("d = F - 1, F %0d", f_list[i]));
    a2_case(f_list[i], f_list[i] - 1, 128, 0, 0, 2, OutBroken, $sformatf("d = F - 1, F %0d", f_list[i]));
  end

  // Late boundary, F = SEG_WORDS
  a2_case(64, 63, 128, 0, 0, 0, OutAccepted, "d = 63 with a full segment");
  a2_case(64, 64, 128, 0, 0, 0, OutLate, "d = 64 with a full segment");
  a2_case(64, 63, 128, 0, 0, 1, OutBroken, "d = 63 with a full segment");
  a2_case(64, 63, 128, 0, 0, 2, OutBroken, "d = 63 with a full segment");

  // R1 written in the judging cycle
  a2_case(64, 3, 128, 0, 0, 0, OutAccepted, "d = N - 1, N 4");
  a2_case(64, 2, 128, 0, 0, 0, OutAccepted, "d = N - 2, N 4");
  a2_case(64, 4, 128, 0, 1 + $urandom % 31, 0, OutAccepted, "d = N - 1, N 5");

  // N = SEG_WORDS, the whole record written at the accept
  pre = 32 * ($urandom % 63) + $urandom % 32;
  acq_relayout(6, pre, 63 * 32, 0, BfmDelay);
  ctrl(1'b1, 1'b1);
  wait_cycles(100);
  a2_case(64, 63, 63 * 32, pre, 1 + $urandom % 31, 0, OutAccepted, "N = SEG_WORDS, d = 63");
  a2_case(64, 62, 63 * 32, pre, 1 + $urandom % 31, 0, OutAccepted, "N = SEG_WORDS, d = 62");
  a2_case(64, 64, 63 * 32, pre, 1 + $urandom % 31, 0, OutLate, "N = SEG_WORDS, d = 64");
  a2_case(64, 63, 63 * 32, pre, 1 + $urandom % 31, 1, OutBroken, "N = SEG_WORDS, d = 63");
  ctrl(1'b0, 1'b1);
  drain();
  read_counters();
  acq_dump_check();
  min_records = 8;
endtask

// ADDRESS AND BANK FROM THE WORD'S CYCLE
// Chains of records whose windows follow each other word for word across changes of segment,
// broken up by odd and even gaps and jumps, read out while acquisition writes.
task automatic review_a3_test();
  int unsigned     rec;
  int unsigned     pre;
  int unsigned     length;
  longint unsigned r0;
  longint unsigned t;
  longint          p;
  longint          cycles[$];
  longint          n;
  longint unsigned natural;
  acq_window_t     win;
  acq_dump_start("acq_review_a3");
  start_run(random_base());
  for (int k = 3; k <= 5; k++) begin
    rec = 32 * (2 + $urandom % ((1 << k) - 2 < 5 ? (1 << k) - 2 : 5));
    pre = $urandom % (rec + 1);
    acq_relayout(k, pre, rec, 0, BfmDelay);
    ctrl(1'b1, 1'b1);
    u_sb.stats_clear();
    wait_cycles(60);
    for (int chain = 0; chain < 8; chain++) begin
      // discontinuity: odd or even gap, odd or even jump
      length = 1 + chain % 2 + 2 * ($urandom % 2);
      case (chain % 4)
        0, 1: adc_gap(next_word() + 4, length);
        default: begin
          n = cyc + 4;
          natural = word_at(n + 1);
          at_cycle(n);
          adc_jump(natural + length);
        end
      endcase
      wait_cycles(8);

      // Three records back to back, the first starting just after the restart
      cycles.delete();
      r0 = next_word() + 30;
      for (int i = 0; i < 3; i++) begin
        t = (r0 << 5) + pre + $urandom % 32;
        win = acq_window(t, pre, rec);
        p = acq_trig_d(t, pre, 0, BfmDelay);
        cycles.push_back(p);
        r0 = win.r1 + 1;
      end
      wait_judged(p);
      foreach (cycles[i]) acq_expect(cycles[i], OutAccepted, $sformatf("chain %0d record %0d", chain, i), 0);
      acq_wait_closed($sformatf("chain %0d", chain));
    end
    ctrl(1'b0, 1'b1);
    drain();
    tb_info($sformatf("SEG_LOG2 %0d: %s", k, u_sb.stats_text()));
  end
  read_counters();
  acq_dump_check();
  min_records = 72;
endtask

// LAYOUT WRITES WITH RECORDS QUEUED
// ENABLE low with three records queued behind a packet held on the port, then every layout
// register written (refused) and RD_MASK changed. The packet keeps the mask and length of its
// header, and the queued records are read with the new mask. ENABLE then rises in cycle n with
// triggers presented in n - 1 (full) and n (accepted).
task automatic review_a4_test();
  longint unsigned w;
  longint          p;
  longint          n;
  longint          early_trigger;
  longint          on_time;
  int              first_beat;
  logic [3:0]      all_ch;
  acq_dump_start("acq_review_a4");
  start_run(random_base());
  all_ch = 4'((1 << NumCh) - 1);
  set_layout(5, 32, 128, 0, BfmDelay);
  set_ready(100);
  u_axis.hold_low(100000);
  first_beat = u_axis.rec_data.size();
  ctrl(1'b1, 1'b1);
  wait_cycles(60);
  for (int i = 0; i < 4; i++) begin
    w = next_word() + 30;
    p = acq_trig_d(sample_of(w, $urandom % 32), 32, 1, BfmDelay);
    wait_judged(p);
    acq_expect(p, OutAccepted, $sformatf("queued record %0d", i), 1);
    acq_wait_closed("queued record");
  end
  ctrl(1'b0, 1'b1);
  wait_cycles(4);
  if (!u_sb.in_pkt) tb_error("no packet in flight");
  read_expect("QUEUED", AddrStatus, 32'h0004_0040, 32'h007F_0043);

  // Layout writes refused, RD_MASK taken
  reg_write(AddrRec, 32'd64, '1, 1'b1);
  reg_write(AddrSegLog2, 32'd3, '1, 1'b1);
  reg_write(AddrPre, 32'd0, '1, 1'b1);
  reg_write(AddrRecCount, 32'd2, '1, 1'b1);
  reg_write(AddrDelay, 32'd40, '1, 1'b1);
  reg_write(AddrTrigSrc, 32'h101, '1, 1'b1);
  reg_write(AddrRdMask, 32'h1);
  read_expect("REC", AddrRec, 32'd128);
  read_expect("SEG_LOG2", AddrSegLog2, 32'd5);
  read_expect("PRE", AddrPre, 32'd32);
  read_expect("REC_COUNT", AddrRecCount, 32'd0);
  read_expect("DELAY", AddrDelay, 32'(BfmDelay));
  read_expect("TRIG_SRC", AddrTrigSrc, 32'd0);
  read_expect("RD_MASK", AddrRdMask, 32'h1);

  // The held packet finishes, the next goes out with mask 1, then the mask changes again
  u_axis.stall_until = -1;
  set_ready(60);
  wait_records(u_sb.records + 2, 3000);
  reg_write(AddrRdMask, 32'(all_ch & 4'b1010));
  drain();
  acq_check_lengths(first_beat, "RD_MASK change");
  if (u_axis.rec_data.size() > first_beat) begin
    if (u_axis.rec_data[first_beat][131:128] !== all_ch || u_axis.rec_data[first_beat][145:136] !== 10'd4) begin
      tb_error($sformatf("held packet has mask %b and %0d beats per channel",
                         u_axis.rec_data[first_beat][131:128], u_axis.rec_data[first_beat][145:136]));
    end
  end

  // ENABLE rises in cycle n: R0 two words before the judging word, F 6 at the judgement
  set_ready(100);
  reg_write(AddrRdMask, 32'(all_ch));
  n = cyc + 40;
  w = word_at(n + JudgeLag - DelayBase - BfmDelay);
  early_trigger = n - 1;
  on_time = n;
  u_trig.add(early_trigger, u_trig.sample_ts(sample_of(w - 3, 5) + 32, 19'($urandom)));
  u_trig.add(on_time, u_trig.sample_ts(sample_of(w - 2, 9) + 32, 19'($urandom)));
  at_cycle(n);
  ctrl(1'b1, 1'b1);
  wait_judged(on_time);
  acq_expect(early_trigger, OutFull, "trigger presented before ENABLE rose");
  acq_expect(on_time, OutAccepted, "trigger presented with ENABLE", 2, 6);
  acq_wait_closed("after ENABLE rose");
  ctrl(1'b0, 1'b1);
  drain();
  read_counters();
  acq_dump_check();
  min_records = 5;
endtask

// GAPS AND JUMPS BEFORE THE JUDGEMENT
// Gaps and jumps in the writer cycles p + 2 to p + 7 of a trigger presented in p, and after an
// accept before the close. Words are numbered at the writer: writer cycle p + k holds the word
// presented in p + k - 2 - DELAY.
task automatic a5_case(int k, bit jump, longint delta, outcome_e outcome, longint d_want,
                       string what);
  longint unsigned w;
  longint unsigned at_writer;
  longint          p;
  w = next_word() + 60;
  p = acq_trig_d(sample_of(w, $urandom % 32), 0, 0, BfmDelay);
  at_writer = word_at(p + k - DelayBase - BfmDelay);
  if (jump) begin
    at_cycle(p + k - DelayBase - BfmDelay - 1);
    adc_jump(at_writer + delta);
  end else begin
    adc_gap(at_writer, 1);
  end
  wait_judged(p);
  acq_expect(p, outcome, what, d_want);
  acq_wait_closed(what);
  wait_cycles(20);
endtask

task automatic review_a5_test();
  longint unsigned w;
  longint          p;
  longint unsigned abandons;
  longint unsigned closes;
  longint          none;
  none = -(64'sd1 <<< 41);
  acq_dump_start("acq_review_a5");
  start_run(random_base());
  set_layout(5, 0, 96, 0, BfmDelay);
  ctrl(1'b1, 1'b1);
  wait_cycles(80);

  // Gap: p + 2 leaves the run of p + 4 to p + 7 whole, p + 3 to p + 7 break it
  a5_case(2, 1'b0, 0, OutAccepted, 0, "gap in writer cycle p + 2");
  for (int k = 3; k <= 7; k++) a5_case(k, 1'b0, 0, OutBroken, none, $sformatf("gap in writer cycle p + %0d", k));

  // Jump: at p + 3 the run from p + 4 is whole and d follows the new numbering
  a5_case(3, 1'b1, 1, OutAccepted, 1, "jump of +1 in writer cycle p + 3");
  a5_case(3, 1'b1, -3, OutAccepted, -3, "jump of -3 in writer cycle p + 3");
  a5_case(3, 1'b1, 7, OutEarly, 7, "jump of +7 in writer cycle p + 3");
  for (int k = 4; k <= 7; k++) begin
    a5_case(k, 1'b1, (k % 2 == 0) ? 1 : -2, OutBroken, none, $sformatf("jump in writer cycle p + %0d", k));
    a5_case(k, 1'b1, (k % 2 == 0) ? 2 : -1, OutBroken, none, $sformatf("jump in writer cycle p + %0d", k));
  end

  // Accepted, then a gap or a jump before R1: abandoned, and the segment takes the next record
  for (int kind = 0; kind < 2; kind++) begin
    abandons = u_sb.model.abandons;
    closes = u_sb.model.closes;
    w = next_word() + 60;
    p = acq_trig_d(sample_of(w, 0), 0, -3, BfmDelay);
    if (kind == 0) begin
      adc_gap(w + 1, 2);
    end else begin
      at_cycle(present_cycle(w + 2) - 1);
      adc_jump(w + 1);
    end
    wait_judged(p);
    acq_expect(p, OutAccepted, "record later broken", -3);
    wait_cycles(40);
    if (u_sb.model.abandons != abandons + 1) tb_error("record with a break not abandoned");
    if (u_sb.model.closes != closes) tb_error("record with a break closed");
    w = next_word() + 60;
    p = acq_trig_d(sample_of(w, $urandom % 32), 0, 1, BfmDelay);
    wait_judged(p);
    acq_expect(p, OutAccepted, "record after an abandoned one", 1);
    acq_wait_closed("record after an abandoned one");
  end
  ctrl(1'b0, 1'b1);
  drain();
  read_counters();
  read_status();
  acq_dump_check();
  min_records = 5;
endtask

task automatic run_review_test(input string name, inout bit found);
  case (name)
    "acq_review_a1": review_a1_test();
    "acq_review_a2": review_a2_test();
    "acq_review_a3": review_a3_test();
    "acq_review_a4": review_a4_test();
    "acq_review_a5": review_a5_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
