/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`define CTDC_ACQ_CORNER_TESTS

// Outcomes, distances and fill counts below are worked out from the window rules and the cycle
// arithmetic of the interface, then compared with the model's judgement. The scoreboard compares
// every packet, answer and irq_o cycle of the design with the model.

// WINDOW ARITHMETIC
typedef struct {
  longint unsigned t;
  longint unsigned s0;
  longint unsigned r0;
  longint unsigned r1;
  int unsigned     off;
  int unsigned     words;
} acq_window_t;

function automatic acq_window_t acq_window(longint unsigned t, int unsigned pre, int unsigned rec);
  acq_window_t win;
  win.t = t & IndexMask;
  win.s0 = (t - longint'(pre)) & IndexMask;
  win.r0 = win.s0 >> 5;
  win.off = win.s0 & 31;
  win.words = rec / 32 + ((win.off != 0) ? 1 : 0);
  win.r1 = (win.r0 + win.words - 1) & CycleMask;
  return win;
endfunction

function automatic longint acq_writer_cycle(longint unsigned word, int unsigned delay);
  return present_cycle(word) + DelayBase + delay;
endfunction

// Engine-record trigger on sample t whose distance at the judgement is d, with contiguous words
// and the given DELAY. Returns the presentation cycle.
function automatic longint acq_trig_d(longint unsigned t, int unsigned pre, longint d,
                                      int unsigned delay);
  acq_window_t win;
  longint      lag;
  win = acq_window(t, pre, 32);
  lag = d + signed_cyc(win.r0 - (t >> 5)) + longint'(delay) - 5;
  return trig_at(t, int'(lag));
endfunction

// JUDGEMENT CHECKS
function automatic bit acq_judge_entry(longint p, output judge_t entry);
  for (int i = u_sb.model.judge_log.size() - 1; i >= 0; i--) begin
    if (u_sb.model.judge_log[i].p == p) begin
      entry = u_sb.model.judge_log[i];
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Outcome, and d and F when given (d_want below -2^40 and f_want < 0 skip them)
function automatic void acq_expect(longint p, outcome_e outcome, string what,
                                   longint d_want = -(64'sd1 <<< 41), int f_want = -1);
  judge_t entry;
  expect_outcome(p, outcome, what);
  if (!acq_judge_entry(p, entry)) return;
  if (d_want > -(64'sd1 <<< 40) && entry.d != d_want) begin
    tb_error($sformatf("%s: d %0d at the judgement, built for %0d", what, entry.d, d_want));
  end
  if (f_want >= 0 && entry.f != f_want) begin
    tb_error($sformatf("%s: F %0d at the judgement, built for %0d", what, entry.f, f_want));
  end
endfunction

function automatic longint acq_closed_at(longint p);
  for (int i = u_sb.model.rec_log.size() - 1; i >= 0; i--) begin
    if (u_sb.model.rec_log[i].p == p) return u_sb.model.rec_log[i].closed;
  end
  return -1;
endfunction

// Waits until no record is set, or reports the record that never closed.
task automatic acq_wait_closed(string what, int limit = 3000);
  int waited;
  waited = 0;
  while (u_sb.model.rec_set && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (u_sb.model.rec_set) tb_error($sformatf("%s: record not closed after %0d cycles", what, limit));
  wait_cycles(2);
endtask

task automatic acq_expect_counter(counter_e which, longint unsigned value, string what);
  read_expect(what, AddrCounters + 12'(4 * int'(which)), 32'(value));
endtask

task automatic acq_clear_counters();
  for (int i = 0; i < NumCnt; i++) reg_write(AddrCounters + 12'(4 * i), 32'h0);
endtask

// Stops acquisition, lets the readout finish and takes a new layout.
task automatic acq_relayout(int unsigned k, int unsigned pre, int unsigned rec,
                            longint unsigned count, int unsigned delay, bit tdc = 1'b0,
                            int unsigned ch = 0);
  engine_enable(1'b0);
  ctrl(1'b0, 1'b1);
  triggers_quiet();
  set_ready(100);
  u_axis.stall_until = -1;
  drain();
  set_layout(k, pre, rec, count, delay, tdc, ch);
endtask

// Packets in the sink log from beat first on: every packet's length follows its header.
function automatic void acq_check_lengths(int first, string what);
  int unsigned want;
  int unsigned seen;
  int          header;
  header = -1;
  for (int i = first; i < u_axis.rec_data.size(); i++) begin
    if (header < 0) begin
      if (u_axis.rec_user[i] !== 3'b001) begin
        tb_error($sformatf("%s: beat %0d starts a packet without a header", what, i));
        return;
      end
      header = i;
      want = 1 + $countones(u_axis.rec_data[i][131:128]) * u_axis.rec_data[i][145:136];
      seen = 0;
    end
    seen++;
    if (u_axis.rec_last[i]) begin
      if (seen != want) begin
        tb_error($sformatf("%s: packet at beat %0d has %0d beats, its header gives %0d", what,
                           header, seen, want));
      end
      header = -1;
    end
  end
endfunction

// DUMP AND NUMPY CHECK
// A test that calls acq_dump_start() dumps its run, to +DUMP or to +DUMPDIR, and
// acq_dump_check() runs the NumPy rebuild of the records on it at the end.
string acq_dump_file = "";

task automatic acq_dump_start(string name);
  string dir;
  if ($value$plusargs("DUMP=%s", acq_dump_file)) return;
  if (!$value$plusargs("DUMPDIR=%s", dir)) dir = "build/acq_dump";
  void'($system({"mkdir -p ", dir}));
  acq_dump_file = $sformatf("%s/%s_%0d_%0d.dump", dir, name, NumCh, seed);
  u_sb.dump_open(acq_dump_file);
endtask

task automatic acq_dump_check();
  string script;
  int    status;
  wait_cycles(4);
  u_sb.dump_close();
  if (!$value$plusargs("CHECK_SCRIPT=%s", script)) script = "dv/scripts/ctdc_acq_check.py";
  status = $system({"python3 ", script, " ", acq_dump_file});
  if (status != 0) begin
    tb_error($sformatf("%s %s failed or could not run (%0d)", script, acq_dump_file, status));
  end else begin
    tb_info($sformatf("%s %s agrees", script, acq_dump_file));
  end
endtask

// WINDOW CORNERS
// Lanes 0 and 31, off 0, PRE 0 and PRE = REC, d = -SEG_WORDS and -SEG_WORDS - 1, triggers before
// and after their words, at DELAY 0, 37, 64 and 127.
task automatic corner_window_test();
  int unsigned     delays[4] = '{0, 37, 64, 127};
  int unsigned     delay;
  int unsigned     pre;
  int unsigned     rec;
  longint unsigned w;
  longint          p;
  acq_window_t     win;
  acq_dump_start("acq_corner_window");
  start_run(random_base());
  foreach (delays[round]) begin
    delay = delays[round];
    rec = 32 * (2 + $urandom % 4);
    pre = (round % 2 == 0) ? 0 : rec;
    acq_relayout(5, pre, rec, 0, delay);
    ctrl(1'b1, 1'b1);
    wait_cycles(delay + 80);

    // lane 0 with PRE 0 gives off 0, judged in the writer cycle of its word
    w = next_word() + 40;
    p = acq_trig_d(sample_of(w, 0) + pre, pre, 0, delay);
    wait_judged(p);
    acq_expect(p, OutAccepted, $sformatf("DELAY %0d lane 0 at its word", delay), 0);
    acq_wait_closed("lane 0");

    // lane 31, trigger after its word
    w = next_word() + 40;
    p = acq_trig_d(sample_of(w, 31), pre, 3, delay);
    wait_judged(p);
    acq_expect(p, OutAccepted, $sformatf("DELAY %0d lane 31 after its word", delay), 3);
    acq_wait_closed("lane 31");

    // before its word
    w = next_word() + 60;
    p = acq_trig_d(sample_of(w, 31), pre, -5, delay);
    wait_judged(p);
    acq_expect(p, OutAccepted, $sformatf("DELAY %0d before its word", delay), -5);
    acq_wait_closed("before its word");

    // d = -SEG_WORDS waits a whole segment, one more is out of range
    w = next_word() + 80;
    p = acq_trig_d(sample_of(w, $urandom % 32), pre, -32, delay);
    wait_judged(p);
    acq_expect(p, OutAccepted, $sformatf("DELAY %0d d = -SEG_WORDS", delay), -32);
    acq_wait_closed("d = -SEG_WORDS");
    w = next_word() + 80;
    p = acq_trig_d(sample_of(w, $urandom % 32), pre, -33, delay);
    wait_judged(p);
    acq_expect(p, OutRange, $sformatf("DELAY %0d d = -SEG_WORDS - 1", delay), -33);

    // PRE = REC ends the record on the word before the trigger sample
    w = next_word() + 40;
    win = acq_window(sample_of(w, 0), pre, rec);
    p = acq_trig_d(win.t, pre, (pre == rec) ? 0 : win.words - 1, delay);
    wait_judged(p);
    acq_expect(p, OutAccepted, $sformatf("DELAY %0d lane 0 PRE %0d", delay, pre));
    acq_wait_closed("lane 0 again");
  end
  acq_relayout(5, 0, 64, 0, 15);
  read_counters();
  acq_dump_check();
  min_records = 20;
endtask

// CYCLE WRAP
// Records across the 48-bit wrap of the word cycle, and one whose window starts before sample 0.
task automatic corner_wrap_test();
  longint unsigned w;
  longint          p[6];
  longint          q;
  int unsigned     pre;
  acq_dump_start("acq_corner_wrap");
  start_run(CycleMask - 400);
  pre = 32 * 6 + 5;
  set_layout(5, pre, 256, 0, BfmDelay);
  ctrl(1'b1, 1'b1);
  wait_cycles(60);

  // Nine-word records 12 words apart from just before the wrap
  for (int i = 0; i < 6; i++) begin
    w = (CycleMask - 30 + 12 * i) & CycleMask;
    p[i] = acq_trig_d(sample_of(w, $urandom % 32), pre, 0, BfmDelay);
  end
  wait_judged(p[5]);
  for (int i = 0; i < 6; i++) acq_expect(p[i], OutAccepted, $sformatf("record %0d at the wrap", i), 0);
  acq_wait_closed("at the wrap");

  // s0 = t - PRE below 0: the window starts in the words before the wrap
  adc_jump(CycleMask - 60);
  wait_cycles(20);
  q = acq_trig_d(sample_of(0, 2), pre, 0, BfmDelay);
  wait_judged(q);
  acq_expect(q, OutAccepted, "trigger in word 0 with its pre-window before the wrap", 0);
  acq_wait_closed("pre-window before the wrap");
  ctrl(1'b0, 1'b1);
  drain();
  read_counters();
  acq_dump_check();
  min_records = 7;
endtask

// BREAKS
// A gap or jump inside the pre-window of a later trigger (early), and after an accept and before
// the close (abandoned, no packet).
task automatic corner_breaks_test();
  longint unsigned w;
  longint unsigned restart;
  longint          p;
  longint unsigned abandons;
  longint unsigned packets;
  int unsigned     pre;
  int unsigned     gap_length;
  acq_dump_start("acq_corner_breaks");
  start_run(random_base());
  pre = 32 * 8;
  set_layout(5, pre, 320, 0, BfmDelay);
  ctrl(1'b1, 1'b1);
  wait_cycles(80);
  for (int kind = 0; kind < 2; kind++) begin
    // pre-window across the restart: R0 two words before it, F 7, d 8
    w = next_word() + 60;
    restart = w - 6;
    if (kind == 0) begin
      gap_length = 1 + $urandom % 3;
      adc_gap(restart - gap_length, gap_length);
    end else begin
      at_cycle(present_cycle(restart) - 1);
      adc_jump(restart + 1000);
      w = restart + 1006;
    end
    p = acq_trig_d(sample_of(w, 0), pre, 8, BfmDelay);
    wait_judged(p);
    acq_expect(p, OutEarly, kind == 0 ? "gap in the pre-window" : "jump in the pre-window", 8,
               7);
    wait_cycles(40);

    // accepted with d = -4, broken before the close
    abandons = u_sb.model.abandons;
    packets = u_sb.model.closes;
    w = next_word() + 60;
    p = acq_trig_d(sample_of(w, 0), pre, -4, BfmDelay);
    if (kind == 0) begin
      adc_gap(w + 1, 1);
    end else begin
      at_cycle(present_cycle(w + 1) - 1);
      adc_jump(w + 3);
    end
    wait_judged(p);
    acq_expect(p, OutAccepted, "record later broken", -4);
    wait_cycles(40);
    if (u_sb.model.abandons != abandons + 1) tb_error("record with a break not abandoned");
    if (u_sb.model.closes != packets) tb_error("record with a break closed");

    // the segment takes the next record
    w = next_word() + 60;
    p = acq_trig_d(sample_of(w, $urandom % 32), pre, 0, BfmDelay);
    wait_judged(p);
    acq_expect(p, OutAccepted, "record after an abandoned one", 0);
    acq_wait_closed("after an abandoned one");
  end
  ctrl(1'b0, 1'b1);
  drain();
  read_counters();
  read_status();
  acq_dump_check();
  min_records = 2;
endtask

// MEMORY FULL
// SEG_LOG2 8 gives two segments. Header-only packets (RD_MASK 0) end on their header, so the
// cycle that frees a segment is the one cycle in which TREADY is raised.
task automatic ready_pulse(longint z);
  u_axis.stall_until = z;
  at_cycle(z);
  // after the sink has taken TREADY for cycle z at this edge
  #(TRefFs / 4);
  u_axis.hold_low(100000);
endtask

task automatic corner_full_test();
  longint unsigned w;
  longint          p;
  longint          q;
  longint          x;
  longint          z;
  acq_window_t     win;
  acq_dump_start("acq_corner_full");
  start_run(random_base());
  set_layout(8, 0, 128, 0, BfmDelay);
  reg_write(AddrRdMask, 32'h0);
  set_ready(100);
  u_axis.hold_low(100000);
  ctrl(1'b1, 1'b1);
  wait_cycles(60);

  // Two records fill the memory, the next trigger is full.
  for (int i = 0; i < 2; i++) begin
    w = next_word() + 40;
    p = acq_trig_d(sample_of(w, 0), 0, 3, BfmDelay);
    wait_judged(p);
    acq_expect(p, OutAccepted, $sformatf("record %0d of two", i), 3);
  end
  wait_cycles(10);
  if (!u_sb.model.full()) tb_error("memory not full after two records");
  w = next_word() + 40;
  p = acq_trig_d(sample_of(w, 0), 0, 0, BfmDelay);
  wait_judged(p);
  acq_expect(p, OutFull, "trigger with the memory full");
  read_status();

  // The readout frees segment 0 in cycle z, which fills from writer cycle z + 1: a trigger
  // judged in z + 2 sees F 2.
  z = cyc + 40;
  w = word_at(z + 2 - DelayBase - BfmDelay);
  p = acq_trig_d(sample_of(w - 1, 0), 0, 1, BfmDelay);
  ready_pulse(z);
  wait_judged(p);
  acq_expect(p, OutAccepted, "trigger after the memory was freed", 1, 2);
  acq_wait_closed("after the memory was freed");
  wait_cycles(10);
  if (!u_sb.model.full()) tb_error("memory not full again");

  // One packet leaves, then the last free segment closes in writer cycle x while the next
  // packet leaves in x. The freed segment fills from x + 1, so a trigger judged in x + 3 sees F 3.
  ready_pulse(cyc + 5);
  wait_cycles(10);
  w = next_word() + 60;
  p = acq_trig_d(sample_of(w, 0), 0, -2, BfmDelay);
  win = acq_window(sample_of(w, 0), 0, 128);
  x = acq_writer_cycle(win.r1, BfmDelay);
  w = word_at(x + 3 - DelayBase - BfmDelay);
  q = acq_trig_d(sample_of(w - 2, 0), 0, 2, BfmDelay);
  ready_pulse(x);
  wait_judged(q);
  acq_expect(p, OutAccepted, "record closing as a segment is freed", -2);
  if (acq_closed_at(p) != x) tb_error($sformatf("record closed in cycle %0d, expected %0d", acq_closed_at(p), x));
  acq_expect(q, OutAccepted, "trigger in the segment freed with the close", 2, 3);
  acq_wait_closed("freed with the close");
  read_status();
  read_counters();
  u_axis.stall_until = -1;
  ctrl(1'b0, 1'b1);
  drain();
  read_status();
  acq_dump_check();
  min_records = 5;
endtask

// RECORD COUNT
// REC_COUNT 3: done after the third close, then full; restarted by ENABLE and by CLEAR.
task automatic corner_count_test();
  longint unsigned w;
  longint          p;
  acq_dump_start("acq_corner_count");
  start_run(random_base());
  set_layout(4, 32, 96, 3, BfmDelay);
  ctrl(1'b1, 1'b1);
  wait_cycles(60);
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < 4; i++) begin
      w = next_word() + 40;
      p = acq_trig_d(sample_of(w, $urandom % 32), 32, 1, BfmDelay);
      wait_judged(p);
      acq_expect(p, (i < 3) ? OutAccepted : OutFull, $sformatf("round %0d trigger %0d of REC_COUNT 3",
                                                               round, i));
      acq_wait_closed("REC_COUNT");
    end
    if (!u_sb.model.done) tb_error("not done after REC_COUNT records");
    read_status();
    read_expect("DONE", AddrStatus, 32'h20, 32'h22);
    ctrl(1'b0, 1'b1);
    drain();
    if (round == 1) begin
      // CLEAR ends done and the count; ENABLE then sets it going again
      clear();
      read_expect("DONE after CLEAR", AddrStatus, 32'h0, 32'h20);
    end
    ctrl(1'b1, 1'b1);
    read_expect("DONE after ENABLE rose", AddrStatus, 32'h0, 32'h20);
    wait_cycles(40);
  end
  ctrl(1'b0, 1'b1);
  drain();
  read_counters();
  acq_dump_check();
  min_records = 9;
endtask

// SEGMENT SIZES
// Every SEG_LOG2 from 3 to 9 with the longest record (N = SEG_WORDS when off is not 0) and a
// short one.
task automatic corner_seglog2_test();
  longint unsigned w;
  longint          p;
  int unsigned     sw;
  int unsigned     rec;
  int unsigned     pre;
  acq_window_t     win;
  acq_dump_start("acq_corner_seglog2");
  start_run(random_base());
  for (int k = 3; k <= 9; k++) begin
    sw = 1 << k;
    rec = 32 * (sw - 1);
    pre = $urandom % (rec + 1);
    acq_relayout(k, pre, rec, 0, BfmDelay);
    ctrl(1'b1, 1'b1);
    wait_cycles(sw + 40);
    w = next_word() + 30;
    win = acq_window(sample_of(w, 1 + $urandom % 31) + pre, pre, rec);
    if (win.off == 0) win = acq_window(win.t + 1, pre, rec);
    p = acq_trig_d(win.t, pre, sw - 1, BfmDelay);
    wait_judged(p);
    acq_expect(p, OutAccepted, $sformatf("SEG_LOG2 %0d, N = SEG_WORDS, whole record written", k),
               sw - 1, sw);
    if (win.words != sw) tb_error($sformatf("SEG_LOG2 %0d: N %0d", k, win.words));
    if (acq_closed_at(p) != p + JudgeLag) tb_error($sformatf("SEG_LOG2 %0d: no close at the judgement", k));
    drain();
    w = next_word() + 40 + pre / 32;
    p = acq_trig_d(sample_of(w, $urandom % 32), pre, -2, BfmDelay);
    wait_judged(p);
    acq_expect(p, OutAccepted, $sformatf("SEG_LOG2 %0d, record ahead of its words", k), -2);
    acq_wait_closed("SEG_LOG2", 4 * sw + 100);
  end
  acq_relayout(6, 0, 32, 0, BfmDelay);
  read_counters();
  acq_dump_check();
  min_records = 14;
endtask

// ENABLE LOW MID-RECORD
task automatic corner_abort_test();
  longint unsigned w;
  longint          p;
  longint unsigned aborts;
  acq_dump_start("acq_corner_abort");
  start_run(random_base());
  set_layout(5, 64, 256, 0, BfmDelay);
  set_ready(100);
  u_axis.hold_low(2000);
  ctrl(1'b1, 1'b1);
  wait_cycles(60);
  for (int i = 0; i < 2; i++) begin
    w = next_word() + 40;
    p = acq_trig_d(sample_of(w, $urandom % 32), 64, 0, BfmDelay);
    wait_judged(p);
    acq_expect(p, OutAccepted, "queued record");
    acq_wait_closed("queued record");
  end
  aborts = u_sb.model.aborts;
  w = next_word() + 40;
  p = acq_trig_d(sample_of(w, 7), 64, -6, BfmDelay);
  wait_judged(p);
  acq_expect(p, OutAccepted, "record waiting for its words", -6);
  wait_cycles(2);
  ctrl(1'b0, 1'b1);
  wait_cycles(4);
  if (u_sb.model.aborts != aborts + 1) tb_error("record not aborted by ENABLE low");
  read_status();
  read_counters();
  acq_expect_counter(CntAborted, 1, "ABORTED_COUNT");
  read_expect("QUEUED after the abort", AddrStatus, 32'h0002_0000, 32'h007F_0003);
  u_axis.stall_until = -1;
  drain();
  read_status();
  acq_dump_check();
  min_records = 2;
endtask

// REFUSED WRITES
// CLEAR and layout writes with records queued and with a packet in flight.
task automatic corner_refuse_test();
  longint unsigned w;
  longint          p;
  acq_dump_start("acq_corner_refuse");
  start_run(random_base());
  set_layout(5, 0, 96, 0, BfmDelay);
  ctrl(1'b1, 1'b0);
  wait_cycles(60);
  for (int i = 0; i < 2; i++) begin
    w = next_word() + 40;
    p = acq_trig_d(sample_of(w, 0), 0, 2, BfmDelay);
    wait_judged(p);
    acq_expect(p, OutAccepted, "queued record");
  end
  ctrl(1'b0, 1'b0);

  // Records queued with RD_ENABLE clear: layout refused, CLEAR accepted
  refuse_layout("records queued");
  clear();
  read_expect("QUEUED after CLEAR", AddrStatus, 32'h0, 32'h007F_0000);

  // Records queued with RD_ENABLE set and a packet held on the port: both refused
  ctrl(1'b1, 1'b1);
  set_ready(100);
  u_axis.hold_low(100000);
  wait_cycles(60);
  for (int i = 0; i < 2; i++) begin
    w = next_word() + 40;
    p = acq_trig_d(sample_of(w, 0), 0, 2, BfmDelay);
    wait_judged(p);
    acq_expect(p, OutAccepted, "record behind a held packet");
  end
  ctrl(1'b0, 1'b1);
  wait_cycles(6);
  if (!u_sb.in_pkt) tb_error("no packet in flight");
  refuse_layout("packet in flight");
  clear(1'b1);

  // RD_ENABLE low lets the packet finish: the queued record stays, CLEAR is still refused
  // while the packet is in flight
  ctrl(1'b0, 1'b0);
  clear(1'b1);
  u_axis.stall_until = -1;
  wait_cycles(40);
  refuse_layout("record queued after the packet");
  clear();
  read_expect("QUEUED after CLEAR", AddrStatus, 32'h0, 32'h007F_0000);
  reg_write(AddrPre, 32'd32);
  read_expect("PRE after CLEAR", AddrPre, 32'd32);
  read_counters();
  acq_dump_check();
  min_records = 1;
endtask

task automatic refuse_layout(string what);
  reg_write(AddrSegLog2, 32'd4, '1, 1'b1);
  reg_write(AddrPre, 32'd32, '1, 1'b1);
  reg_write(AddrRec, 32'd64, '1, 1'b1);
  reg_write(AddrRecCount, 32'd1, '1, 1'b1);
  reg_write(AddrDelay, 32'd3, '1, 1'b1);
  reg_write(AddrTrigSrc, 32'h1, '1, 1'b1);
  read_expect({"SEG_LOG2, ", what}, AddrSegLog2, 32'd5);
  read_expect({"PRE, ", what}, AddrPre, 32'd0);
  read_expect({"REC, ", what}, AddrRec, 32'd96);
  read_expect({"REC_COUNT, ", what}, AddrRecCount, 32'd0);
  read_expect({"DELAY, ", what}, AddrDelay, 32'(BfmDelay));
  read_expect({"TRIG_SRC, ", what}, AddrTrigSrc, 32'd0);
endtask

// JUDGEMENT AND CLOSE IN ONE CYCLE
// The second trigger lies in R1 of the first record, so it is judged in the close cycle.
task automatic corner_busy_test();
  longint unsigned w;
  longint          p;
  longint          q;
  acq_window_t     win;
  acq_dump_start("acq_corner_busy");
  start_run(random_base());
  set_layout(5, 0, 128, 0, BfmDelay);
  ctrl(1'b1, 1'b1);
  wait_cycles(60);
  for (int i = 0; i < 4; i++) begin
    w = next_word() + 40;
    win = acq_window(sample_of(w, (i == 0) ? 0 : $urandom % 32), 0, 128);
    p = acq_trig_d(win.t, 0, 0, BfmDelay);
    q = acq_trig_d(sample_of(win.r1, $urandom % 32), 0, 0, BfmDelay);
    wait_judged(q);
    acq_expect(p, OutAccepted, "record");
    acq_expect(q, OutBusy, "trigger judged in the close cycle");
    if (acq_closed_at(p) != q + JudgeLag) tb_error("close not in the cycle of the second judgement");
    wait_cycles(20);
  end
  ctrl(1'b0, 1'b1);
  drain();
  read_counters();
  acq_expect_counter(CntBusy, 4, "BUSY_COUNT");
  acq_dump_check();
  min_records = 4;
endtask

// DEAD TIME
// Every trigger is judged in the writer cycle of its own word. After a record whose last word is
// R1, a trigger on sample 32 x (R1 + 1) + PRE - 1 is early and one on 32 x (R1 + 1) + PRE is
// taken, with F counted from word R1 + 1: the next segment loses no cycle at the close.
task automatic corner_dead_test();
  localparam int unsigned Pre = 100;
  localparam int unsigned Rec = 256;
  longint unsigned w;
  longint unsigned edge_sample;
  longint unsigned word;
  longint          p;
  longint          q;
  acq_window_t     win;
  acq_window_t     next;
  int unsigned     taken;
  acq_dump_start("acq_corner_dead");
  start_run(random_base());
  set_layout(5, Pre, Rec, 0, BfmDelay);
  ctrl(1'b1, 1'b1);
  wait_cycles(80);
  taken = 0;
  for (int i = 0; i < 8; i++) begin
    w = next_word() + 40;
    win = acq_window(sample_of(w, $urandom % 32), Pre, Rec);
    p = trig_at(win.t, BfmLag);

    // First sample of the next pre-window that the next segment can hold
    edge_sample = ((win.r1 + 1) << 5) + Pre - ((i % 2 == 0) ? 1 : 0);
    next = acq_window(edge_sample, Pre, Rec);
    word = next.t >> 5;
    q = trig_at(next.t, BfmLag);
    wait_judged(p);
    acq_expect(p, OutAccepted, "record before the dead time");
    taken++;
    wait_judged(q);
    if (i % 2 == 0) begin
      acq_expect(q, OutEarly, "one sample inside the dead time", signed_cyc(word - next.r0),
                 int'(signed_cyc(word - win.r1)));
    end else begin
      acq_expect(q, OutAccepted, "first sample after the dead time", signed_cyc(word - next.r0),
                 int'(signed_cyc(word - win.r1)));
      acq_wait_closed("record after the dead time");
      taken++;
    end
    wait_cycles(20);
  end
  ctrl(1'b0, 1'b1);
  drain();
  read_counters();
  acq_expect_counter(CntEarly, 4, "EARLY_COUNT");
  acq_dump_check();
  min_records = int'(taken);
endtask

// RESET MID-RECORD AND MID-PACKET
// Each reset is followed by an access set up in cycle 0, answered in cycle 2.
task automatic corner_reset_test();
  longint unsigned w;
  longint          p;
  logic [31:0]     data;
  acq_dump_start("acq_corner_reset");
  start_run(random_base());
  for (int round = 0; round < 4; round++) begin
    reg_write(AddrIrqEnable, 32'hF);
    set_layout(5, 32, 128, 0, BfmDelay);
    set_ready(100);
    u_axis.hold_low(5000);
    ctrl(1'b1, 1'b1);
    wait_cycles(60);
    w = next_word() + 40;
    p = acq_trig_d(sample_of(w, $urandom % 32), 32, 1, BfmDelay);
    wait_judged(p);
    acq_wait_closed("record before the reset");
    w = next_word() + 40;
    p = acq_trig_d(sample_of(w, $urandom % 32), 32, -8, BfmDelay);
    wait_judged(p);
    acq_expect(p, OutAccepted, "record waiting at the reset", -8);
    wait_cycles(1 + $urandom % 4);
    if (!u_sb.in_pkt) tb_error("no packet in flight at the reset");
    if (!u_sb.model.rec_set) tb_error("no record set at the reset");
    tb_reset(1 + $urandom % 4);
    if (round % 2 == 0) reg_read(AddrStatus, data);
    else reg_write(AddrPre, 32'd64);
    if (u_apb.last_setup_cycle != 0 || u_apb.last_ready_cycle != 2) begin
      tb_error($sformatf("access after reset set up in cycle %0d, answered in cycle %0d",
                         u_apb.last_setup_cycle, u_apb.last_ready_cycle));
    end
    if (round % 2 == 0 && data !== 32'h0) tb_error($sformatf("STATUS 0x%08h after reset", data));
    u_axis.stall_until = -1;
    wait_cycles(40);
    if (u_sb.in_pkt || axis_tvalid === 1'b1) tb_error("packet after the reset");
    read_status();
    read_counters();
  end
  set_layout(5, 0, 64, 0, BfmDelay);
  ctrl(1'b1, 1'b1);
  wait_cycles(60);
  p = acq_trig_d(sample_of(next_word() + 40, 3), 0, 0, BfmDelay);
  wait_judged(p);
  acq_expect(p, OutAccepted, "record after the resets", 0);
  acq_wait_closed("after the resets");
  ctrl(1'b0, 1'b1);
  drain();
  acq_dump_check();
  min_records = 1;
endtask

task automatic run_corner_test(input string name, inout bit found);
  case (name)
    "acq_corner_window": corner_window_test();
    "acq_corner_wrap": corner_wrap_test();
    "acq_corner_breaks": corner_breaks_test();
    "acq_corner_full": corner_full_test();
    "acq_corner_count": corner_count_test();
    "acq_corner_seglog2": corner_seglog2_test();
    "acq_corner_abort": corner_abort_test();
    "acq_corner_refuse": corner_refuse_test();
    "acq_corner_busy": corner_busy_test();
    "acq_corner_dead": corner_dead_test();
    "acq_corner_reset": corner_reset_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
