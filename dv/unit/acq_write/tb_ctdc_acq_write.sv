// Unit testbench of the acquisition writer and segment ring against a cycle model.
module tb_ctdc_acq_write #(
    parameter int unsigned NumCh = 4
);
  import ctdc_acq_pkg::*;
  import ctdc_pkg::cyc_t;
  import ctdc_pkg::CycW;
  import ctdc_pkg::ts_t;
  import ctdc_trig_pkg::word_t;
  import ctdc_trig_pkg::mode_e;

  // Random draws and loop indices are wider than the fields they fill.
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off WIDTHTRUNC

  localparam longint unsigned CycMask = (64'd1 << CycW) - 1;
  localparam int unsigned MaxCycles = 2_000_000;
  localparam int unsigned MaxReports = 20;

  // CLOCK AND DUT
  logic                      clk;
  logic                      rst_n;
  stream_info_t              info;
  word_t         [NumCh-1:0] word;
  window_t                   window;
  layout_t                   layout;
  logic                      enable;
  logic                      clear;
  logic                      start;
  logic                      read_start;
  logic                      read_free;
  mem_write_t                mem_write;
  word_t         [NumCh-1:0] mem_wdata;
  logic                      hdr_we;
  seg_idx_t                  hdr_idx;
  header_t                   hdr;
  logic                      close;
  write_event_t              write_event;
  write_status_t             write_status;
  seg_status_t               seg_status;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ctdc_acq_write #(
      .NumCh(NumCh)
  ) u_write (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .info_i     (info),
      .word_i     (word),
      .window_i   (window),
      .layout_i   (layout),
      .enable_i   (enable),
      .clear_i    (clear),
      .seg_i      (seg_status),
      .mem_write_o(mem_write),
      .mem_wdata_o(mem_wdata),
      .hdr_we_o   (hdr_we),
      .hdr_idx_o  (hdr_idx),
      .hdr_o      (hdr),
      .close_o    (close),
      .event_o    (write_event),
      .status_o   (write_status)
  );

  ctdc_acq_seg u_seg (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .layout_i    (layout),
      .enable_i    (enable),
      .start_i     (start),
      .clear_i     (clear),
      .close_i     (close),
      .read_start_i(read_start),
      .read_free_i (read_free),
      .status_o    (seg_status)
  );

  `include "ctdc_tb_rng.svh"

  function automatic bit chance_pm(int unsigned per_mille);
    return (rnd() % 1000) < per_mille;
  endfunction

  function automatic longint unsigned rnd64();
    return {rnd(), rnd()};
  endfunction

  // Samples of one channel's word, a hash of its cycle
  function automatic word_t word_of(longint unsigned cycle, int ch);
    logic [WordW-1:0] bits;
    longint unsigned h;
    h = cycle ^ (longint'(ch + 1) << 52) ^ 64'h9E37_79B9_7F4A_7C15;
    for (int k = 0; k < int'(WordW / 64); k++) begin
      h = h ^ (h >> 29);
      h = h * 64'hBF58_476D_1CE4_E5B9;
      h = h ^ (h >> 32);
      bits[64*k+:64] = h;
    end
    return word_t'(bits);
  endfunction

  // CHECKS AND COVERAGE
  int errors;
  int checks;
  int cycle;
  int cov[string];

  function automatic void fail(string what);
    errors++;
    if (errors <= int'(MaxReports)) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void hit(string bin);
    if (cov.exists(bin)) begin
      cov[bin]++;
    end else begin
      cov[bin] = 1;
    end
  endfunction

  // STIMULUS SETTINGS OF A PHASE
  int unsigned gap_pm;  // gap start, per mille of cycles
  int unsigned jump_pm;
  int unsigned trig_pm;
  int unsigned drop_pm;  // ENABLE low mid-run
  int unsigned read_pm;  // readout takes a queued segment
  int          read_hold_max;  // cycles a packet stays in flight
  bit          rd_hold;  // readout starts no packet
  // Paused input: DEC.K = dec_k > 0 and one word every D = 2^dec_k cycles, with shorter and
  // longer pauses mixed in
  int          dec_k;
  int unsigned short_pm;  // a pause shorter than D - 1
  int unsigned long_pm;  // a pause longer than D - 1

  // STREAM
  typedef struct {
    bit              valid;
    bit              cont;
    longint unsigned cycle;
  } item_t;

  item_t           ahead                                      [$];  // the item of this cycle first
  longint unsigned src_cycle;  // cycle of the next valid item
  bit              gen_prev_valid;
  longint unsigned gen_prev_cycle;
  bit              gen_paused;  // DEC.K > 0 when the item reaches the writer
  int              gap_left;

  function automatic item_t gen_item();
    item_t it;
    int    pace;
    pace = 1 << dec_k;
    if (gen_paused) begin
      // A word, then a pause of D - 1 cycles, or a shorter or longer one
      it.valid = gap_left == 0;
      if (gap_left > 0) begin
        gap_left--;
      end else if (chance_pm(short_pm)) begin
        gap_left = rnd_range(0, pace - 2);
      end else if (chance_pm(long_pm)) begin
        gap_left = rnd_range(pace, 4 * pace);
      end else begin
        gap_left = pace - 1;
      end
    end else begin
      if (gap_left == 0 && chance_pm(gap_pm)) begin
        gap_left = chance_pm(600) ? 1 : rnd_range(2, 6);
      end
      it.valid = gap_left == 0;
      if (gap_left > 0) begin
        gap_left--;
        src_cycle = (src_cycle + 1) & CycMask;
      end
    end
    if (!it.valid) begin
      it.cycle = rnd64() & CycMask;
    end else begin
      if (chance_pm(jump_pm)) begin
        case (rnd_range(
            0, 4
        ))
          0: src_cycle = (src_cycle + longint'(rnd_range(1, 7))) & CycMask;
          1: src_cycle = (src_cycle - longint'(rnd_range(1, 7))) & CycMask;
          2: src_cycle = (CycMask + 1 - longint'(rnd_range(20, 400))) & CycMask;
          3: src_cycle = (src_cycle + 64'd1000 + longint'(rnd())) & CycMask;
          default: src_cycle = rnd64() & CycMask;
        endcase
      end
      it.cycle  = src_cycle;
      src_cycle = (src_cycle + 1) & CycMask;
    end
    // With paused input the predecessor is the newest valid word, however long ago.
    it.cont = it.valid && gen_prev_valid && it.cycle == ((gen_prev_cycle + 1) & CycMask);
    if (it.valid || !gen_paused) begin
      gen_prev_valid = it.valid;
    end
    if (it.valid) begin
      gen_prev_cycle = it.cycle;
    end
    return it;
  endfunction

  // REFERENCE MODEL
  // Written from the acquisition rules: W, F, runs by contiguity of the words, judgement order,
  // close by the word R1, abandon, abort, the ring of segments, done and full.
  typedef struct {
    int              window_cycle;  // cycle the window register holds it, p + 4
    bit              broken;        // a cycle from p + 4 on had no contiguous word, nor a pause
    int              advance;       // contiguous words from p + 4 on
    bit              ovf;
    bit              armed;
    longint unsigned r0;
    int              off;
    int              words;
    ts_t             ts;
    bit              src_tdc;
    logic [2:0]      ch;
    logic [7:0]      ver;
    bit              forced;
    logic [1:0]      mode;
    bit              negative;
  } trig_t;

  trig_t           pending                                                     [$];
  longint unsigned m_newest;
  int              m_fill;
  bit              m_fill_gap;  // F restarted by a gap or jump in this segment
  bit              m_rec_set;
  longint unsigned m_r0;
  longint unsigned m_r1;
  trig_t           m_rec;
  int              m_seq;
  int              m_read_idx;
  int              m_count;
  bit              m_reading;
  longint unsigned m_tally;
  bit              m_done;
  int              m_seg_log2;
  int              m_seg_words;
  int              m_num_seg;
  int              m_pre_words;
  longint unsigned m_rec_count;
  int              m_dec_k;
  int              m_pause_run;  // cycles without a word since the newest one, paused input

  // Registered outputs expected in the next cycle
  bit              exp_write;
  addr_t           exp_addr;
  longint unsigned exp_data_cycle;
  write_event_t    exp_event;

  // Readout
  int              read_timer;

  function automatic longint signed distance(longint unsigned w, longint unsigned r0);
    longint unsigned diff;
    diff = (w - r0) & CycMask;
    if (diff >= (64'd1 << (CycW - 1))) begin
      return longint'(diff) - longint'(64'd1 << CycW);
    end
    return longint'(diff);
  endfunction

  function automatic int fill_idx();
    return (m_read_idx + m_count) % m_num_seg;
  endfunction

  function automatic bit m_filling(bit en);
    return en && m_count < m_num_seg && !m_done;
  endfunction

  function automatic header_t header_of(trig_t t, longint unsigned r0);
    header_t h;
    h          = '0;
    h.ts       = t.ts;
    h.seq      = seq_t'(m_seq);
    h.start    = slot_t'(r0 % longint'(m_seg_words));
    h.seg      = seg_idx_t'(fill_idx());
    h.off      = lane_t'(t.off);
    h.src_tdc  = t.src_tdc;
    h.ch       = t.src_tdc ? t.ch : '0;
    h.ver      = t.src_tdc ? t.ver : '0;
    h.forced   = t.src_tdc ? 1'b0 : t.forced;
    h.mode     = t.src_tdc ? mode_e'(0) : mode_e'(t.mode);
    h.negative = t.src_tdc ? 1'b0 : t.negative;
    return h;
  endfunction

  function automatic string outcome_name(outcome_e o);
    case (o)
      OutAccepted: return "accepted";
      OutBusy:     return "busy";
      OutEarly:    return "early";
      OutLate:     return "late";
      OutRange:    return "range";
      OutFull:     return "full";
      OutOverflow: return "overflow";
      default:     return "broken";
    endcase
  endfunction

  // Checks the outputs of this cycle and steps the model through it.
  function automatic void model_cycle(item_t it, bit en, bit clr, bit st, bit rstart, bit rfree);
    bit              filling;
    bit              contig;
    bit              pause;
    bit              rec_before;
    bit              close_now;
    bit              abandon;
    bit              abort;
    bit              judged;
    bit              was_full;
    int              fill_before;
    outcome_e        outcome;
    header_t         close_hdr;
    trig_t           t;
    longint signed   d;
    longint unsigned close_r0;
    longint unsigned close_r1;

    filling = m_filling(en);
    contig  = it.valid && it.cont;
    pause   = m_dec_k != 0 && !it.valid;

    // Registered outputs of the previous cycle
    checks++;
    if (mem_write.valid !== exp_write) begin
      fail($sformatf("memory write valid %0b, expected %0b", mem_write.valid, exp_write));
    end else if (exp_write) begin
      if (mem_write.addr !== exp_addr) begin
        fail($sformatf("memory write address %0d, expected %0d", mem_write.addr, exp_addr));
      end
      for (int c = 0; c < int'(NumCh); c++) begin
        if (mem_wdata[c] !== word_of(exp_data_cycle, c)) begin
          fail($sformatf(
               "memory write data of channel %0d is not the word of cycle %0h", c, exp_data_cycle));
        end
      end
    end
    if (write_event !== exp_event) begin
      fail($sformatf("event %p, expected %p", write_event, exp_event));
    end

    // State after the previous cycle
    if (seg_status.filling !== filling || write_status.filling !== filling) begin
      fail($sformatf(
           "filling %0b/%0b, expected %0b", seg_status.filling, write_status.filling, filling));
    end
    // A layout change leaves the ring position modulo the new number of segments.
    if (seg_status.count !== seg_cnt_t'(m_count)
        || seg_status.read_idx !== seg_idx_t'(m_read_idx % m_num_seg)
        || seg_status.reading !== m_reading || seg_status.done !== m_done
        || seg_status.full !== (m_count == m_num_seg)
        || seg_status.queued !== (m_count != 0 && !m_reading)) begin
      fail($sformatf(
           "ring %p, expected count %0d read %0d reading %0b done %0b",
           seg_status,
           m_count,
           m_read_idx,
           m_reading,
           m_done
           ));
    end
    if (seg_status.fill_idx !== seg_idx_t'(fill_idx())) begin
      fail($sformatf("fill index %0d, expected %0d", seg_status.fill_idx, fill_idx()));
    end
    if (write_status.rec_set !== m_rec_set || write_status.fill !== fill_t'(filling ? m_fill : 0)
        || write_status.pre_full !== (filling && m_fill > m_pre_words)) begin
      fail($sformatf("writer status %p, expected rec_set %0b F %0d", write_status, m_rec_set, m_fill
           ));
    end

    // Segment ring coverage
    was_full = m_count == m_num_seg;
    if (was_full && rfree) begin
      hit("full_then_free");
    end
    if (clr && m_count > 0) begin
      hit("clear_with_queued");
    end

    // WRITER
    if (it.valid) begin
      m_newest = it.cycle;
    end
    exp_write      = filling && it.valid;
    exp_addr       = addr_t'(fill_idx() * m_seg_words + int'(it.cycle % longint'(m_seg_words)));
    exp_data_cycle = it.cycle;

    rec_before     = m_rec_set;
    close_now      = 1'b0;
    abandon        = 1'b0;
    abort          = 1'b0;
    fill_before    = m_fill;
    if (filling) begin
      if (pause) begin
        if (m_rec_set) begin
          hit("paused_record_kept");
        end
      end else if (!it.valid) begin
        m_fill = 0;
      end else if (!it.cont) begin
        m_fill = 1;
      end else if (m_fill < m_seg_words) begin
        m_fill++;
      end
      if (!contig && !pause) begin
        m_fill_gap = 1'b1;
      end
    end else begin
      m_fill     = 0;
      m_fill_gap = 1'b0;
    end

    if (m_rec_set && !en) begin
      abort     = 1'b1;
      m_rec_set = 1'b0;
      hit("aborted");
    end else if (m_rec_set && !contig && !pause) begin
      abandon   = 1'b1;
      m_rec_set = 1'b0;
      hit(it.valid ? "abandon_jump" : "abandon_gap");
      if (m_dec_k != 0) begin
        hit("paused_abandon_jump");
      end
    end else if (m_rec_set && contig && it.cycle == m_r1) begin
      close_now = 1'b1;
      close_hdr = header_of(m_rec, m_r0);
      close_r0  = m_r0;
      close_r1  = m_r1;
      m_rec_set = 1'b0;
    end

    // Runs of the triggers in flight
    foreach (pending[k]) begin
      if (pending[k].window_cycle <= cycle && !contig && !pause) begin
        pending[k].broken = 1'b1;
      end
      if (pending[k].window_cycle <= cycle && contig) begin
        pending[k].advance++;
      end
    end

    // Pause lengths before each word of paused input
    if (m_dec_k != 0 && it.valid) begin
      if (m_pause_run >= (1 << m_dec_k)) begin
        hit($sformatf("pause_k%0d_long", m_dec_k));
      end else if (m_pause_run > 0) begin
        hit($sformatf("pause_k%0d_%0d", m_dec_k, m_pause_run));
      end
    end
    m_pause_run = it.valid ? 0 : m_pause_run + 1;

    // JUDGEMENT
    judged  = 1'b0;
    outcome = OutAccepted;
    if (pending.size() > 0 && pending[0].window_cycle + 3 == cycle) begin
      t      = pending.pop_front();
      judged = 1'b1;
      d      = distance(m_newest, t.r0);
      if (t.ovf) begin
        outcome = OutOverflow;
      end else if (!t.armed || !filling) begin
        outcome = OutFull;
      end else if (rec_before && !abandon) begin
        outcome = OutBusy;
        if (close_now) begin
          hit("busy_at_close");
        end
      end else if (t.broken) begin
        outcome = OutBroken;
        if (abandon) begin
          hit("abandon_at_judgement");
        end
        if (m_dec_k != 0) begin
          hit(pause ? "paused_broken_in_pause" : "paused_broken");
        end
        if (contig || pause) begin
          hit("broken_before_judgement");
        end else if (it.valid) begin
          hit("broken_jump_at_judgement");
        end else begin
          hit("broken_gap_at_judgement");
          if (d == longint'(fill_before) - 1 || d == longint'(fill_before)) begin
            hit(fill_before == m_seg_words ? "edge_no_write_late" : "edge_no_write_early");
          end
        end
      end else if (d < -longint'(m_seg_words)) begin
        outcome = OutRange;
        if (d == -longint'(m_seg_words) - 1) begin
          hit("range_edge_out");
        end
      end else if (d >= longint'(m_fill)) begin
        outcome = (m_fill == m_seg_words) ? OutLate : OutEarly;
        if (d == longint'(m_fill)) begin
          hit(m_fill == m_seg_words ? "late_edge_at" : "early_edge_at");
        end
        if (m_fill_gap && outcome == OutEarly) begin
          hit("early_after_gap");
        end
      end else begin
        outcome = OutAccepted;
        if (d == longint'(m_fill) - 1) begin
          hit(m_fill == m_seg_words ? "late_edge_below" : "early_edge_below");
          if (m_fill == fill_before + 1) begin
            hit("judging_word_counts");
          end
        end
        if (d == -longint'(m_seg_words)) begin
          hit("range_edge_in");
        end
        if (d < 0) begin
          hit("accept_ahead");
        end
        if (m_fill_gap) begin
          hit("accept_after_gap");
        end
        if (d >= longint'(t.words) - 1) begin
          close_now = 1'b1;
          close_hdr = header_of(t, t.r0);
          close_r0  = t.r0;
          close_r1  = (t.r0 + longint'(t.words) - 1) & CycMask;
          hit("close_at_once");
          if (t.words == m_seg_words) begin
            hit("close_at_once_full_segment");
          end
        end else begin
          m_rec_set = 1'b1;
          m_rec     = t;
          m_r0      = t.r0;
          m_r1      = (t.r0 + longint'(t.words) - 1) & CycMask;
        end
      end
      hit({"outcome_", outcome_name(outcome)});
      if (m_dec_k != 0) begin
        if (pause) begin
          hit({"paused_judged_in_pause_", outcome_name(outcome)});
        end
        if (!t.broken && t.armed && !t.ovf) begin
          hit($sformatf("paused_advance_%0d", t.advance));
        end
        if (outcome == OutAccepted) begin
          hit(d < 0 ? "paused_accept_ahead" : "paused_accept_behind");
          if (close_now && pause) begin
            hit("paused_close_at_once_in_pause");
          end
        end
        if (outcome == OutEarly && m_fill_gap) begin
          hit("paused_early_after_jump");
        end
      end
    end

    // Close of this cycle
    checks++;
    if (close !== close_now || hdr_we !== close_now) begin
      fail($sformatf("close %0b header write %0b, expected %0b", close, hdr_we, close_now));
    end else if (close_now) begin
      if (hdr_idx !== seg_idx_t'(fill_idx()) || hdr !== close_hdr) begin
        fail($sformatf("header %p at %0d, expected %p at %0d", hdr, hdr_idx, close_hdr, fill_idx()
             ));
      end
    end
    if (close_now) begin
      hit($sformatf("close_seg_log2_%0d", m_seg_log2));
      if (close_r1 < close_r0) begin
        hit("record_across_cycle_wrap");
      end
      if (rfree) begin
        hit("close_and_free");
      end
      m_seq++;
      m_count++;
      m_tally++;
      if (m_rec_count != 0 && m_tally == m_rec_count) begin
        m_done = 1'b1;
        hit("done_reached");
      end
      if (m_count == m_num_seg) begin
        hit("memory_full");
      end
      m_fill     = 0;
      m_fill_gap = 1'b0;
    end

    exp_event           = '0;
    exp_event.judged    = judged;
    exp_event.outcome   = judged ? outcome : OutAccepted;
    exp_event.closed    = close_now;
    exp_event.abandoned = abandon;
    exp_event.aborted   = abort;

    // SEGMENT RING
    if (clr) begin
      m_read_idx = 0;
      m_count    = 0;
      m_reading  = 1'b0;
      m_tally    = 0;
      m_done     = 1'b0;
      m_seq      = 0;
    end else begin
      if (rfree) begin
        m_read_idx = (m_read_idx + 1) % m_num_seg;
        m_count--;
        m_reading = 1'b0;
      end else if (rstart) begin
        m_reading = 1'b1;
      end
      if (st) begin
        m_tally = 0;
        m_done  = 1'b0;
      end
    end
  endfunction

  // CYCLE
  bit en_v;
  bit start_v;
  bit clear_v;
  bit en_hist[4];  // ENABLE of the last cycles, [1] the cycle before
  int ahead_words;  // cycles the trigger generator aims ahead

  // Distance for a new trigger judged three cycles on, aimed at the interesting values.
  function automatic longint signed pick_distance(int words, int fill_after, int fill_pre,
                                                  bit aim_pre);
    int sw;
    sw = m_seg_words;
    case (aim_pre ? 2 : rnd_range(
        0, 14
    ))
      0, 1:    return longint'(fill_after) - longint'(rnd_range(0, 1));
      2:       return longint'(fill_pre) - longint'(rnd_range(0, 1));
      3:       return -longint'(sw) - longint'(rnd_range(0, 1));
      4:       return longint'(words) - longint'(rnd_range(0, 2));
      5:       return longint'(sw) - longint'(rnd_range(0, 1));
      6:       return longint'(rnd_range(-sw - 3, fill_after + 3));
      7: begin
        if (rnd_range(0, 1) == 0) begin
          return longint'(rnd_range(1, 1 << 20)) << 20;
        end
        return -(longint'(rnd_range(1, 1 << 20)) << 20);
      end
      8:       return longint'(rnd_range(sw + 1, 3000));
      9:       return -longint'(rnd_range(sw + 1, 3000));
      // Judged before its word, as with paused input
      10:      return -longint'(rnd_range(1, 2));
      default: return longint'(rnd_range(-sw, fill_after > 0 ? fill_after - 1 : 0));
    endcase
  endfunction

  function automatic window_t make_trigger(bit aim_pre);
    window_t         w;
    trig_t           t;
    longint unsigned newest;
    int              fill;
    int              fill_pre;
    int              rec_words;
    longint signed   d;

    // W and F three cycles on, if nothing closes in between
    newest   = m_newest;
    fill     = m_fill;
    fill_pre = m_fill;
    for (int k = 0; k < 4; k++) begin
      fill_pre = fill;
      if (ahead[k].valid) begin
        newest = ahead[k].cycle;
      end
      if (!ahead[k].valid) begin
        fill = m_dec_k != 0 ? fill : 0;
      end else if (!ahead[k].cont) begin
        fill = 1;
      end else if (fill < m_seg_words) begin
        fill++;
      end
    end

    w              = '0;
    w.valid        = 1'b1;
    w.ovf          = chance_pm(30);
    w.armed        = en_hist[2] ? !chance_pm(10) : chance_pm(20);
    w.off          = lane_t'(chance_pm(300) ? 0 : rnd_range(1, 31));
    rec_words      = int'(layout.rec) / 32;
    w.words        = rec_words_t'(rec_words + (w.off != 0));
    d              = pick_distance(int'(w.words), fill, fill_pre, aim_pre);
    w.r0           = cyc_t'((newest - longint'(d)) & CycMask);
    w.ts           = {rnd(), rnd(), rnd()};
    w.src_tdc      = rnd() [0];
    w.ch           = rnd();
    w.ver          = rnd();
    w.forced       = rnd() [0];
    w.mode         = mode_e'(rnd() % 4);
    w.negative     = rnd() [0];

    t.window_cycle = cycle;
    t.broken       = 1'b0;
    t.advance      = 0;
    t.ovf          = w.ovf;
    t.armed        = w.armed;
    t.r0           = w.r0;
    t.off          = int'(w.off);
    t.words        = int'(w.words);
    t.ts           = w.ts;
    t.src_tdc      = w.src_tdc;
    t.ch           = w.ch;
    t.ver          = w.ver;
    t.forced       = w.forced;
    t.mode         = w.mode;
    t.negative     = w.negative;
    pending.push_back(t);
    return w;
  endfunction

  // One cycle: inputs at the falling edge, checks and the model step, then the rising edge.
  task automatic tick();
    item_t it;
    bit    rstart;
    bit    rfree;
    bit    aim_close;
    bit    aim_gap;

    while (ahead.size() < 6) begin
      ahead.push_back(gen_item());
    end
    it = ahead[0];

    // Readout
    rstart = 1'b0;
    rfree = 1'b0;
    if (m_reading) begin
      if (read_timer == 0) begin
        rfree = 1'b1;
      end else begin
        read_timer--;
      end
    end else if (m_count != 0 && !rd_hold && !clear_v && chance_pm(read_pm)) begin
      rstart     = 1'b1;
      read_timer = rnd_range(0, read_hold_max);
    end

    @(negedge clk);
    info.valid = it.valid;
    info.cont  = it.cont;
    info.cycle = cyc_t'(it.cycle);
    for (int c = 0; c < int'(NumCh); c++) begin
      word[c] = word_of(it.cycle, c);
    end
    enable     = en_v;
    start      = start_v;
    clear      = clear_v;
    read_start = rstart;
    read_free  = rfree;

    // Triggers: random, and aimed at the cycle of a countdown close
    // and at a gap in the judging cycle after a long run
    aim_close  = m_rec_set && ahead[3].valid && ahead[3].cycle == m_r1 && chance_pm(500);
    aim_gap    = !ahead[3].valid && ahead[2].valid && m_fill + 3 >= m_seg_words && chance_pm(500);
    if (aim_close || aim_gap || chance_pm(trig_pm)) begin
      window = make_trigger(aim_gap);
    end else begin
      window = '0;
      window.r0 = rnd64();
      window.ts = {rnd(), rnd(), rnd()};
    end
    #1;

    model_cycle(it, en_v, clear_v, start_v, rstart, rfree);
    void'(ahead.pop_front());
    en_hist[3] = en_hist[2];
    en_hist[2] = en_hist[1];
    en_hist[1] = en_v;
    start_v    = 1'b0;
    clear_v    = 1'b0;
    cycle++;
    @(posedge clk);
  endtask

  task automatic ticks(int n);
    for (int k = 0; k < n; k++) begin
      tick();
    end
  endtask

  // Start pulse in the cycle before ENABLE rises, as the register file gives it.
  task automatic enable_on();
    start_v = 1'b1;
    tick();
    en_v = 1'b1;
  endtask

  // PHASES
  task automatic set_layout(int seg_log2, int pre, int rec, longint unsigned rec_count);
    layout.seg_log2  = 4'(seg_log2);
    layout.pre       = len_t'(pre);
    layout.rec       = len_t'(rec);
    layout.rec_count = rec_count_t'(rec_count);
    m_seg_log2       = seg_log2;
    m_seg_words      = 1 << seg_log2;
    m_num_seg        = int'(MemWords) >> seg_log2;
    m_pre_words      = (pre + 31) / 32;
    m_rec_count      = rec_count;
  endtask

  // DEC of a phase, written with the layout while acquisition is stopped
  task automatic set_dec(int k);
    layout.dec.k    = ctdc_dec_pkg::k_t'(k);
    layout.dec.mode = ctdc_dec_pkg::dec_mode_e'(k == 0 ? 2 * rnd_range(0, 1) : rnd_range(0, 2));
    m_dec_k         = k;
    dec_k           = k;
    gen_paused      = k != 0;
    short_pm        = rnd_range(50, 300);
    long_pm         = rnd_range(20, 200);
  endtask

  task automatic run_phase(int seg_log2, bit max_rec, bit sparse, int length, int k);
    int sw;
    int rec;
    int pre;
    int drop;
    sw   = 1 << seg_log2;

    // Quiesce: ENABLE low, finish the packet in flight, then clear or drain
    en_v = 1'b0;
    if (chance_pm(500)) begin
      rd_hold = 1'b1;
      while (m_reading) begin
        tick();
      end
      clear_v = 1'b1;
      tick();
      rd_hold = 1'b0;
    end else begin
      rd_hold = 1'b0;
      read_pm = 300;
      read_hold_max = 8;
      while (m_count != 0) begin
        tick();
      end
    end
    ticks(2);

    // Layout
    rec = max_rec ? (sw - 1) * 32 : 32 * rnd_range(1, sw - 1);
    case (rnd_range(
        0, 3
    ))
      0:       pre = 0;
      1:       pre = rec;
      2:       pre = 32 * rnd_range(0, rec / 32);
      default: pre = rnd_range(0, rec);
    endcase
    set_layout(seg_log2, pre, rec, chance_pm(250) ? longint'(rnd_range(1, 4)) : 0);
    set_dec(k);
    length = length * (k > 3 ? 8 : 1 << k);
    gap_pm        = sparse ? rnd_range(0, 1) : rnd_range(2, 25);
    jump_pm       = sparse ? rnd_range(0, 1) : rnd_range(1, 8);
    trig_pm       = sparse ? rnd_range(2, 6) : rnd_range(20, 250);
    drop_pm       = chance_pm(500) ? 0 : rnd_range(1, 4);
    read_pm       = chance_pm(300) ? rnd_range(2, 20) : rnd_range(100, 900);
    read_hold_max = chance_pm(300) ? rnd_range(50, 400) : rnd_range(1, 30);
    if (chance_pm(400)) begin
      src_cycle = (CycMask + 1 - longint'(rnd_range(100, 3000))) & CycMask;
    end
    ticks(2);
    enable_on();

    for (int n = 0; n < length; n++) begin
      if (en_v && chance_pm(drop_pm)) begin
        en_v = 1'b0;
        drop = rnd_range(1, 40);
        ticks(drop);
        n += drop;
        enable_on();
      end
      // A readout stall makes the memory fill.
      if (chance_pm(2)) begin
        rd_hold = 1'b1;
        drop = rnd_range(50, sw < 150 ? 20 * sw : 3000);
        ticks(drop);
        n += drop;
        rd_hold = 1'b0;
      end
      tick();
    end
  endtask

  // RUN
  int unsigned seed;
  int          phase_count;
  string       required    [$];
  int          missing;

  initial begin
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    rng_seed(32'h2545_F491, seed, 32'h9E37_79B9);
    $display("tb_ctdc_acq_write NumCh %0d seed %0d", NumCh, seed);

    errors          = 0;
    checks          = 0;
    cycle           = 0;
    rst_n           = 1'b0;
    info            = '0;
    word            = '0;
    window          = '0;
    enable          = 1'b0;
    clear           = 1'b0;
    start           = 1'b0;
    read_start      = 1'b0;
    read_free       = 1'b0;
    layout          = '0;
    layout.seg_log2 = SegLog2Reset;
    layout.rec      = RecReset;
    en_v            = 1'b0;
    start_v         = 1'b0;
    clear_v         = 1'b0;
    rd_hold         = 1'b0;
    en_hist         = '{default: 1'b0};
    gap_pm          = 5;
    jump_pm         = 2;
    trig_pm         = 50;
    drop_pm         = 0;
    read_pm         = 300;
    read_hold_max   = 8;
    read_timer      = 0;
    src_cycle       = rnd64() & CycMask;
    gen_prev_valid  = 1'b0;
    gen_prev_cycle  = 0;
    gap_left        = 0;

    // Model state after reset
    m_newest        = 0;
    m_fill          = 0;
    m_fill_gap      = 1'b0;
    m_rec_set       = 1'b0;
    m_dec_k         = 0;
    m_pause_run     = 0;
    gen_paused      = 1'b0;
    dec_k           = 0;
    short_pm        = 0;
    long_pm         = 0;
    m_seq           = 0;
    m_read_idx      = 0;
    m_count         = 0;
    m_reading       = 1'b0;
    m_tally         = 0;
    m_done          = 1'b0;
    set_layout(int'(SegLog2Reset), 0, int'(RecReset), 0);
    exp_write = 1'b0;
    exp_event = '0;

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // Every segment size twice, once with the longest record and few triggers
    for (int k = int'(SegLog2Min); k <= int'(SegLog2Max); k++) begin
      run_phase(k, 1'b0, 1'b0, 1500 + 200 * (1 << (k - 3)), 0);
      run_phase(k, 1'b1, 1'b1, 2000 + 10 * (1 << k), 0);
      run_phase(k, 1'b1, 1'b0, 2000 + 10 * (1 << k), 0);
      phase_count += 3;
    end
    repeat (40) begin
      run_phase(rnd_range(int'(SegLog2Min), int'(SegLog2Max)), chance_pm(300), chance_pm(300),
                rnd_range(1000, 6000), 0);
      phase_count++;
    end

    // Paused input, every k from 1 to 6 on small segments and some on large ones
    for (int k = 1; k <= 6; k++) begin
      repeat (4) begin
        run_phase(rnd_range(int'(SegLog2Min), 5), chance_pm(300), 1'b0, rnd_range(1500, 4000), k);
        phase_count++;
      end
    end
    repeat (12) begin
      run_phase(rnd_range(int'(SegLog2Min), int'(SegLog2Max)), chance_pm(300), chance_pm(300),
                rnd_range(1000, 5000), rnd_range(1, 3));
      phase_count++;
    end

    // COVERAGE
    required = '{
        "outcome_accepted",
        "outcome_busy",
        "outcome_early",
        "outcome_late",
        "outcome_range",
        "outcome_full",
        "outcome_overflow",
        "outcome_broken",
        "early_edge_below",
        "early_edge_at",
        "late_edge_below",
        "late_edge_at",
        "judging_word_counts",
        "edge_no_write_early",
        "edge_no_write_late",
        "range_edge_in",
        "range_edge_out",
        "close_at_once",
        "close_at_once_full_segment",
        "busy_at_close",
        "abandon_gap",
        "abandon_jump",
        "abandon_at_judgement",
        "broken_before_judgement",
        "broken_gap_at_judgement",
        "broken_jump_at_judgement",
        "early_after_gap",
        "accept_after_gap",
        "accept_ahead",
        "aborted",
        "memory_full",
        "full_then_free",
        "close_and_free",
        "done_reached",
        "clear_with_queued",
        "record_across_cycle_wrap",
        "close_seg_log2_3",
        "close_seg_log2_4",
        "close_seg_log2_5",
        "close_seg_log2_6",
        "close_seg_log2_7",
        "close_seg_log2_8",
        "close_seg_log2_9",
        "paused_record_kept",
        "paused_abandon_jump",
        "paused_broken",
        "paused_broken_in_pause",
        "paused_early_after_jump",
        "paused_accept_ahead",
        "paused_accept_behind",
        "paused_close_at_once_in_pause",
        "paused_judged_in_pause_accepted",
        "paused_judged_in_pause_busy",
        "paused_judged_in_pause_early",
        "paused_judged_in_pause_late",
        "paused_judged_in_pause_range",
        "paused_advance_0",
        "paused_advance_1",
        "paused_advance_2",
        "paused_advance_3",
        "paused_advance_4"
    };
    // Every pause length from 1 to D - 1 and a longer one, for D = 2, 4 and 8, and a longer one
    // for every k
    for (int k = 1; k <= 6; k++) begin
      required.push_back($sformatf("pause_k%0d_long", k));
      for (int n = 1; k <= 3 && n < (1 << k); n++) begin
        required.push_back($sformatf("pause_k%0d_%0d", k, n));
      end
    end
    missing = 0;
    foreach (required[k]) begin
      if (!cov.exists(required[k])) begin
        $display("NOT COVERED: %s", required[k]);
        missing++;
      end
    end
    foreach (cov[bin]) begin
      $display("cover %-28s %0d", bin, cov[bin]);
    end
    $display("%0d cycles, %0d phases, %0d checks, %0d errors", cycle, phase_count, checks, errors);
    if (errors == 0 && missing == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors, %0d bins not covered", errors, missing);
    end
    $finish;
  end

  // WATCHDOG
  ctdc_tb_watchdog #(
      .MaxCycles(MaxCycles)
  ) u_watchdog (
      .clk_i  (clk),
      .cycle_o()
  );

endmodule
