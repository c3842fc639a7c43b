/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`define CTDC_ACQ_DEC_TESTS

// Outcomes and distances below are worked out from the word schedule of the ADC model and the
// rules of paused input, then compared with the model's judgement. The scoreboard compares every
// packet, answer and irq_o cycle of the design with the model. The helpers of the corner tests
// are used here.

// DEC SETTING
function automatic logic [31:0] dec_value(int unsigned mode, int unsigned k);
  return {19'd0, 5'(k), 6'd0, 2'(mode)};
endfunction

task automatic set_dec(int unsigned mode, int unsigned k, bit expect_err = 1'b0);
  reg_write(AddrDec, dec_value(mode, k), '1, expect_err);
endtask

// PAUSED WORDS
// Newest word at the writer's input in cycle c
function automatic longint unsigned dec_writer_word(longint c, int unsigned delay);
  return word_by(c - DelayBase - longint'(delay));
endfunction

// Engine-record trigger on sample t, presented lead cycles before the cycle that judges it in
// the writer cycle of its word (after it for a negative lead). The decimator gives a lead of up
// to D - 1 to a trigger of an earlier input word of the interval.
function automatic longint dec_trig(longint unsigned t, int lead);
  return trig_at(t, int'(BfmLag) - lead);
endfunction

// Distance at the judgement of the trigger presented in p, from the word schedule
function automatic longint dec_d(longint p, longint unsigned t, int unsigned pre,
                                 int unsigned delay);
  acq_window_t win;
  win = acq_window(t, pre, 32);
  return signed_cyc(dec_writer_word(p + JudgeLag, delay) - win.r0);
endfunction

// Returns once the word has been at the writer's input.
task automatic dec_wait_word(longint unsigned word, int unsigned delay);
  longint due;
  due = present_cycle(word) + DelayBase + delay + 2;
  while (cyc < due) @(posedge clk);
endtask

task automatic dec_wait_closed(string what, int unsigned words);
  acq_wait_closed(what, int'((words + 4) * adc_every) + 3000);
endtask

// A pause length of the ADC model: short, around the pace, or several paces. Above a pace of 64
// cycles the long pauses are cut to 256 cycles to bound the run time.
function automatic int unsigned dec_pause_length();
  int unsigned limit;
  limit = (adc_every <= 64) ? 4 * adc_every : 256;
  case ($urandom % 4)
    0: return 1 + $urandom % 3;
    1: return (adc_every <= 64) ? adc_every - 1 + $urandom % 3 : $urandom % limit;
    2: return 1 + $urandom % limit;
    default: return 0;
  endcase
endfunction

// Header beats in the sink log from beat first on, each with the DEC given
function automatic int unsigned dec_check_headers(int first, int unsigned mode, int unsigned k,
                                                  string what);
  int unsigned count;
  bit          in_packet;
  count = 0;
  in_packet = 1'b0;
  for (int i = first; i < u_axis.rec_data.size(); i++) begin
    if (!in_packet) begin
      count++;
      if (u_axis.rec_user[i] !== 3'b001) begin
        tb_error($sformatf("%s: beat %0d starts a packet without a header", what, i));
      end else if (u_axis.rec_data[i][161:160] !== 2'(mode) ||
                   u_axis.rec_data[i][172:168] !== 5'(k)) begin
        tb_error($sformatf("%s: header at beat %0d carries DEC mode %0d k %0d, taken under %0d %0d",
                           what, i, u_axis.rec_data[i][161:160], u_axis.rec_data[i][172:168],
                           mode, k));
      end else if (u_axis.rec_data[i][167:162] !== '0 || u_axis.rec_data[i][255:173] !== '0) begin
        tb_error($sformatf("%s: header at beat %0d has bits set around DEC", what, i));
      end
    end
    in_packet = !u_axis.rec_last[i];
  end
  return count;
endfunction

// PAUSED INPUT
// One word every D = 2^k cycles as the decimator sends them, with further pauses of every
// length, SEG_LOG2 5 and DELAY 15. Phase 0 takes a small even PRE, so a trigger in an earlier
// input word of its interval is judged before its word with d = -1. Phase 1 takes PRE of two
// words or more, so a jump can fall inside a pre-window.
task automatic dec_paused_test(int unsigned k);
  int unsigned     mode;
  int unsigned     pre;
  int unsigned     rec;
  int unsigned     rounds;
  int unsigned     every;
  int unsigned     lane;
  int unsigned     accepted;
  int unsigned     taken;
  int unsigned     late_words;
  longint unsigned w;
  longint unsigned t;
  longint unsigned wf;
  longint unsigned abandons;
  longint unsigned closes;
  longint          p;
  longint          q;
  longint          j;
  longint          setup;
  int              lead;
  acq_window_t     win;
  acq_window_t     next;
  every = 1 << k;
  rounds = (k <= 5) ? 3 : 1;
  late_words = (k <= 5) ? 4 : 2;
  start_run(random_base());
  use_engine = 1'b0;
  adc_pace(every);
  taken = 0;
  for (int phase = 0; phase < 2; phase++) begin
    mode = $urandom % 3;
    pre = (phase == 0) ? 2 * ($urandom % 12) : 64 + 2 * ($urandom % 16);
    if (phase == 0) rec = 32 * (1 + $urandom % ((k <= 5) ? 4 : 2));
    else rec = 32 * (3 + $urandom % ((k <= 5) ? 3 : 1));
    ctrl(1'b0, 1'b1);
    drain(int'(20 * every) + 50000);
    reg_write(AddrSegLog2, 32'd5);
    reg_write(AddrPre, 32'(pre));
    reg_write(AddrRec, 32'(rec));
    reg_write(AddrRecCount, 32'd0);
    reg_write(AddrTrigSrc, 32'd0);
    set_dec(mode, k);
    read_expect("DEC", AddrDec, dec_value(mode, k));
    reg_write(AddrCmd, 32'h1);

    // The first word after a DELAY write starts a run, so a trigger whose cycles p + 4 to j
    // hold it is broken.
    reg_write(AddrDelay, 32'(BfmDelay));
    setup = u_apb.last_ready_cycle - 2;
    ctrl(1'b1, 1'b1);
    wf = word_at(setup + 1);
    q = acq_writer_cycle(wf, BfmDelay) - JudgeLag + $urandom % 4;
    u_trig.add(q, u_trig.sample_ts(sample_of(wf + 1, $urandom % 32), 19'($urandom)));
    wait_judged(q);
    acq_expect(q, OutBroken, $sformatf("k %0d first word after the DELAY write", k));
    dec_wait_word(wf + 2, BfmDelay);

    for (int round = 0; round < int'(rounds); round++) begin
      if (phase == 0) begin
        // A trigger judged lead cycles before its word is written, after word w - 1, has
        // d = -1. A second one judged in a pause while the record is set is busy.
        w = next_word() + 2;
        lane = pre + $urandom % (32 - pre);
        t = sample_of(w, lane);
        lead = 1 + $urandom % (every - 1);
        p = dec_trig(t, lead);
        if (dec_writer_word(p + JudgeLag, BfmDelay) != ((w - 1) & CycleMask)) begin
          tb_error("trigger built to be judged before its word is not");
        end
        q = p + 1 + $urandom % lead;
        u_trig.add(q, u_trig.sample_ts(sample_of(w, $urandom % 32), 19'($urandom)));
        wait_judged(q);
        acq_expect(p, OutAccepted, $sformatf("k %0d before its word, lead %0d", k, lead), -1);
        acq_expect(q, OutBusy, $sformatf("k %0d judged in a pause with the record set", k));
        dec_wait_closed("before its word", rec / 32 + 1);
        taken++;

        // A trigger judged after its word. A record whose last word is in already closes in its
        // judging cycle, which in the first round is a pause just after word R1.
        w = next_word() + 2;
        t = sample_of(w, pre + $urandom % (32 - pre));
        win = acq_window(t, pre, rec);
        if (round == 0) lead = -int'((win.words - 1) * every + 1 + $urandom % (every - 1));
        else lead = -int'(($urandom % late_words) * every + $urandom % every);
        p = dec_trig(t, lead);
        wait_judged(p);
        acq_expect(p, OutAccepted, $sformatf("k %0d after its word, lead %0d", k, lead),
                   dec_d(p, t, pre, BfmDelay));
        if (round == 0 && present_cycle(dec_writer_word(p + JudgeLag, BfmDelay)) ==
            p + JudgeLag - DelayBase - BfmDelay) begin
          tb_error("trigger built to be judged in a pause is not");
        end
        if (dec_d(p, t, pre, BfmDelay) >= longint'(win.words) - 1 &&
            acq_closed_at(p) != p + JudgeLag) begin
          tb_error($sformatf("k %0d: record already written closed in cycle %0d, judged in %0d",
                             k, acq_closed_at(p), p + JudgeLag));
        end
        dec_wait_closed("after its word", win.words);
        taken++;

        // A lost word of the decimator after the accept is a jump and abandons the record.
        abandons = u_sb.model.abandons;
        closes = u_sb.model.closes;
        w = next_word() + 2;
        t = sample_of(w, pre + $urandom % (32 - pre));
        win = acq_window(t, pre, rec);
        lead = 1 + $urandom % (every - 1);
        p = dec_trig(t, lead);
        adc_gap(w + $urandom % win.words, 1);
        wait_judged(p);
        acq_expect(p, OutAccepted, $sformatf("k %0d record later broken", k), -1);
        dec_wait_word(win.r1 + 1, BfmDelay);
        if (u_sb.model.abandons != abandons + 1) tb_error("record with a jump not abandoned");
        if (u_sb.model.closes != closes) tb_error("record with a jump closed");

        // A jump in the cycles p + 4 to j
        w = next_word() + 2;
        adc_gap(w - 1, 1);
        q = acq_writer_cycle(w, BfmDelay) - JudgeLag + $urandom % 4;
        u_trig.add(q, u_trig.sample_ts(sample_of(w + 1, $urandom % 32), 19'($urandom)));
        wait_judged(q);
        acq_expect(q, OutBroken, $sformatf("k %0d jump before the judgement", k));
        dec_wait_word(w + 1, BfmDelay);
      end

      // A record and its pre-window straddling pauses of every length
      w = next_word() + 3 + pre / 32;
      t = sample_of(w, $urandom % 32);
      win = acq_window(t, pre, rec);
      for (longint i = -1; i < longint'(win.words); i++) begin
        adc_pause(win.r0 + i, dec_pause_length());
      end
      lead = int'($urandom % (2 * every)) - int'(every);
      p = dec_trig(t, lead);
      wait_judged(p);
      acq_expect(p, OutAccepted, $sformatf("k %0d record across pauses, lead %0d", k, lead),
                 dec_d(p, t, pre, BfmDelay));
      dec_wait_closed("record across pauses", win.words * 5);
      taken++;

      if (phase == 1) begin
        // With word R0 lost, F counts from word R0 + 1, so the trigger is early, or broken when
        // the jump reaches the writer in p + 4 or later.
        w = next_word() + 3 + pre / 32;
        t = sample_of(w, $urandom % 32);
        win = acq_window(t, pre, rec);
        adc_gap(win.r0, 1);
        lead = int'($urandom % every);
        p = dec_trig(t, lead);
        wait_judged(p);
        if (acq_writer_cycle(win.r0 + 1, BfmDelay) >= p + RunFrom) begin
          acq_expect(p, OutBroken, $sformatf("k %0d jump in the pre-window and the run check", k));
        end else begin
          acq_expect(p, OutEarly, $sformatf("k %0d jump in the pre-window", k),
                     dec_d(p, t, pre, BfmDelay),
                     int'(signed_cyc(dec_writer_word(p + JudgeLag, BfmDelay) - win.r0)));
        end
        dec_wait_word(w + 1, BfmDelay);

        // Dead time. The first sample of the next pre-window is accepted after the close, and
        // the sample before it is busy or early.
        w = next_word() + 3 + pre / 32;
        win = acq_window(sample_of(w, $urandom % 32), pre, rec);
        p = dec_trig(win.t, int'($urandom % every));
        next = acq_window(((win.r1 + 1) << 5) + pre - (((round + k / 2) % 2 == 0) ? 1 : 0), pre,
                          rec);
        q = dec_trig(next.t, int'($urandom % every));
        wait_judged(q);
        acq_expect(p, OutAccepted, $sformatf("k %0d record before the dead time", k));
        j = q + JudgeLag;
        if ((round + k / 2) % 2 == 1) begin
          acq_expect(q, OutAccepted, $sformatf("k %0d first sample after the dead time", k),
                     dec_d(q, next.t, pre, BfmDelay));
          taken += 2;
        end else if (j <= acq_writer_cycle(win.r1, BfmDelay)) begin
          acq_expect(q, OutBusy, $sformatf("k %0d one sample inside the dead time", k));
          taken++;
        end else begin
          acq_expect(q, OutEarly, $sformatf("k %0d one sample inside the dead time", k),
                     dec_d(q, next.t, pre, BfmDelay));
          taken++;
        end
        dec_wait_closed("after the dead time", win.words + next.words);
      end
    end
  end
  ctrl(1'b0, 1'b1);
  drain(int'(20 * every) + 50000);
  read_counters();
  read_status();
  accepted = int'(u_sb.model.outcome_count[OutAccepted]);
  if (accepted < taken) begin
    tb_error($sformatf("%0d triggers accepted, %0d built to be", accepted, taken));
  end
  min_records = int'(taken);
endtask

// DEC REGISTER
// Strobes, reserved bits, the layout refusals and the ENABLE check of each rule at and beyond
// its limit, then one record under every mode, each header carrying its DEC.
task automatic dec_try(int unsigned mode, int unsigned k, int unsigned pre, bit ok);
  reg_write(AddrPre, 32'(pre));
  set_dec(mode, k);
  ctrl(1'b1, 1'b0, !ok);
  if (ok) begin
    read_expect("CTRL after an accepted ENABLE", AddrCtrl, 32'h1);
    ctrl(1'b0, 1'b0);
  end else begin
    read_expect("CTRL after a refused ENABLE", AddrCtrl, 32'h0);
    read_expect("CFG_ERR after a refused ENABLE", AddrStatus, 32'h100, 32'h100);
    read_expect("ERROR after a refused ENABLE", AddrIrqStatus, 32'h8, 32'h8);
    reg_write(AddrStatus, 32'h100);
    reg_write(AddrIrqStatus, 32'h8);
  end
endtask

task automatic dec_regs_test();
  logic [31:0] shadow;
  logic [31:0] data;
  logic [3:0]  strb;
  int unsigned mode;
  int unsigned k;
  int unsigned first;
  int unsigned headers;
  longint      p;
  start_run(random_base());
  use_engine = 1'b0;
  read_expect("ID", AddrId, 32'h4151_0101);
  read_expect("DEC after reset", AddrDec, 32'h0);

  // Strobes and bits outside the fields
  shadow = '0;
  for (int round = 0; round < 24; round++) begin
    data = $urandom;
    strb = ($urandom % 3 == 0) ? 4'($urandom) : 4'hF;
    reg_write(AddrDec, data, strb);
    for (int b = 0; b < 4; b++) if (strb[b]) shadow[8*b+:8] = data[8*b+:8];
    shadow &= 32'h0000_1F03;
    read_expect($sformatf("DEC after a write with strobes %04b", strb), AddrDec, shadow);
  end

  // ENABLE check
  reg_write(AddrSegLog2, 32'd5);
  reg_write(AddrRec, 32'd64);
  reg_write(AddrDelay, 32'(BfmDelay));
  dec_try(0, 0, 3, 1'b1);
  dec_try(2, 0, 3, 1'b1);
  dec_try(0, 16, 3, 1'b1);
  dec_try(2, 16, 0, 1'b1);
  dec_try(0, 17, 0, 1'b0);
  dec_try(2, 31, 0, 1'b0);
  dec_try(3, 0, 0, 1'b0);
  dec_try(3, 4, 0, 1'b0);
  dec_try(1, 0, 0, 1'b0);
  dec_try(1, 1, 0, 1'b1);
  dec_try(1, 16, 62, 1'b1);
  dec_try(1, 17, 0, 1'b0);
  dec_try(1, 3, 1, 1'b0);
  dec_try(1, 3, 33, 1'b0);
  dec_try(0, 3, 33, 1'b1);
  for (int round = 0; round < 10; round++) begin
    mode = $urandom % 4;
    k = $urandom % 20;
    p = $urandom % 64;
    dec_try(mode, k, p, mode != 3 && k <= 16 && (mode != 1 || (k >= 1 && p % 2 == 0)));
  end
  // A refused DEC and a refused PRE together
  reg_write(AddrPre, 32'd65);
  set_dec(1, 2);
  ctrl(1'b1, 1'b0, 1'b1);
  reg_write(AddrStatus, 32'h100);
  reg_write(AddrIrqStatus, 32'h8);

  // Refused while enabled and while a record is queued
  reg_write(AddrPre, 32'd0);
  set_dec(0, 0);
  ctrl(1'b1, 1'b0);
  set_dec(2, 3, 1'b1);
  reg_write(AddrDec, 32'h0000_0102, 4'b0001, 1'b1);
  read_expect("DEC after a write refused while enabled", AddrDec, 32'h0);
  wait_cycles(60);
  one_record();
  ctrl(1'b0, 1'b0);
  set_dec(2, 3, 1'b1);
  read_expect("DEC after a write refused with a record queued", AddrDec, 32'h0);
  clear();
  set_dec(2, 3);
  read_expect("DEC after CLEAR", AddrDec, dec_value(2, 3));

  // One record under each mode and at each end of K, read out with the header checked here
  // against the values written and by the scoreboard against the model
  for (int round = 0; round < 6; round++) begin
    case (round)
      0: {mode, k} = {32'd0, 32'd0};
      1: {mode, k} = {32'd2, 32'd0};
      2: {mode, k} = {32'd1, 32'd1};
      3: {mode, k} = {32'd0, 32'd16};
      4: {mode, k} = {32'd2, 32'd7};
      default: {mode, k} = {32'd1, 32'd16};
    endcase
    set_dec(mode, k);
    first = u_axis.rec_data.size();
    ctrl(1'b1, 1'b1);
    wait_cycles(60);
    one_record();
    one_record();
    ctrl(1'b0, 1'b1);
    drain();
    headers = dec_check_headers(first, mode, k, $sformatf("DEC %0d/%0d", mode, k));
    if (headers != 2) tb_error($sformatf("DEC %0d/%0d: %0d packets, expected 2", mode, k, headers));
  end
  read_counters();
  read_status();
  min_records = 12;
  min_responses = 80;
endtask

// RECORDS QUEUED UNDER ONE DEC AND READ AFTER A CHANGE
// Records taken under one DEC wait with RD_ENABLE clear, every write of DEC is refused until
// they have been read, and each header carries the DEC it was taken under. The next records,
// taken under the new DEC, carry that one.
task automatic dec_header_test();
  int unsigned     mode[2];
  int unsigned     k[2];
  int unsigned     first;
  int unsigned     headers;
  int unsigned     count;
  longint unsigned w;
  longint          p;
  start_run(random_base());
  use_engine = 1'b0;
  mode[0] = $urandom % 3;
  k[0] = 1 + $urandom % 4;
  mode[1] = (mode[0] + 1 + $urandom % 2) % 3;
  k[1] = (k[0] % 4) + 1;
  set_layout(4, 32, 64, 0, BfmDelay);
  for (int round = 0; round < 2; round++) begin
    set_dec(mode[round], k[round]);
    adc_pace(1 << k[round]);
    first = u_axis.rec_data.size();
    ctrl(1'b1, 1'b0);
    w = next_word() + 2;
    dec_wait_word(w, BfmDelay);
    count = 3 + $urandom % 3;
    for (int i = 0; i < int'(count); i++) begin
      w = next_word() + 4;
      p = dec_trig(sample_of(w, $urandom % 32), int'($urandom % (1 << k[round])));
      wait_judged(p);
      expect_outcome(p, OutAccepted, $sformatf("record %0d under DEC %0d/%0d", i, mode[round],
                                               k[round]));
      dec_wait_closed("queued record", 3);
    end
    ctrl(1'b0, 1'b0);
    read_expect("QUEUED", AddrStatus, {9'd0, 7'(count), 16'd0}, 32'h007F_0001);

    // DEC is refused while the records wait and while they are read.
    set_dec(mode[1-round], k[1-round], 1'b1);
    reg_write(AddrDec, 32'h0, 4'b0010, 1'b1);
    read_expect("DEC with records queued", AddrDec, dec_value(mode[round], k[round]));
    set_ready(100);
    u_axis.hold_low(200);
    ctrl(1'b0, 1'b1);
    wait_cycles(20);
    if (!u_sb.in_pkt) tb_error("no packet held on the port");
    set_dec(mode[1-round], k[1-round], 1'b1);
    read_expect("DEC with a packet in flight", AddrDec, dec_value(mode[round], k[round]));
    u_axis.stall_until = -1;
    drain();
    headers = dec_check_headers(first, mode[round], k[round], $sformatf("records of round %0d",
                                                                        round));
    if (headers != count) tb_error($sformatf("%0d packets, %0d records queued", headers, count));
    ctrl(1'b0, 1'b0);
    clear();
  end
  read_counters();
  min_records = 6;
endtask

// READOUT WITH PAUSED INPUT
// TREADY high while the writer writes one word every D cycles (k 1 to 3), long records on every
// channel mask, off 0 and not. The scoreboard holds each packet to the bound of paused input.
task automatic dec_idle_test();
  int unsigned     k;
  int unsigned     pre;
  int unsigned     rec;
  longint unsigned w;
  longint          p;
  start_run(random_base());
  use_engine = 1'b0;
  set_ready(100);
  for (int round = 0; round < 6; round++) begin
    k = 1 + round % 3;
    pre = 2 * ($urandom % 16) + ((round < 3) ? 0 : 32);
    rec = 32 * (6 + $urandom % 24);
    ctrl(1'b0, 1'b1);
    drain();
    set_layout(6, pre, rec, 0, BfmDelay);
    set_dec($urandom % 3, k);
    adc_pace(1 << k);
    ctrl(1'b1, 1'b1);
    w = next_word() + 2;
    dec_wait_word(w, BfmDelay);
    u_sb.stats_clear();
    for (int i = 0; i < 8; i++) begin
      if (i == 0) reg_write(AddrRdMask, 32'((1 << NumCh) - 1));
      else reg_write(AddrRdMask, 32'(1 + $urandom % ((1 << NumCh) - 1)));
      w = next_word() + 4 + pre / 32;
      // lane pre % 32 gives off 0
      p = dec_trig(sample_of(w, (i % 2 == 0) ? pre % 32 : $urandom % 32),
                   int'($urandom % (1 << k)));
      wait_judged(p);
      expect_outcome(p, OutAccepted, $sformatf("k %0d record %0d", k, i));
      dec_wait_closed("long record", rec / 32 + 1);
      // the packet is read while the next record fills
      wait_cycles(int'((rec / 32) * NumCh * 3));
    end
    print_figures($sformatf("with paused input at k %0d", k));
    if (u_sb.stat_paused < 6) tb_error($sformatf("k %0d: %0d packets read with TREADY high",
                                                 k, u_sb.stat_paused));
  end
  ctrl(1'b0, 1'b1);
  drain();
  read_counters();
  min_records = 48;
endtask

task automatic run_dec_test(input string name, inout bit found);
  case (name)
    "acq_dec_paused_k1": dec_paused_test(1);
    "acq_dec_paused_k3": dec_paused_test(3);
    "acq_dec_paused_k5": dec_paused_test(5);
    "acq_dec_paused_k10": dec_paused_test(10);
    "acq_dec_paused_k16": dec_paused_test(16);
    "acq_dec_regs": dec_regs_test();
    "acq_dec_header": dec_header_test();
    "acq_dec_idle": dec_idle_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
