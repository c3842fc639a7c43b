// Unit testbench of the record readout against models of the memories, the writer and the ring.
module tb_ctdc_acq_read #(
    parameter int unsigned NumCh = 4
);
  import ctdc_trig_pkg::word_t;
  import ctdc_acq_pkg::*;

  // Loop indices and random draws are wider than the fields they fill.
  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned NumPhases = 60;
  localparam int unsigned MaxCycles = 2_000_000;
  localparam int unsigned DrainLimit = 40_000;
  localparam int unsigned MaxErrors = 20;

  typedef logic [TdataW-1:0] data_t;

  // CLOCK AND DUT
  logic                 clk;
  logic                 rst_n;
  layout_t              layout;
  logic                 rd_enable;
  logic     [NumCh-1:0] rd_mask;
  seg_status_t          seg;
  logic                 read_start;
  logic                 read_free;
  logic                 hdr_re;
  seg_idx_t             hdr_raddr;
  header_t              hdr_rdata;
  logic                 mem_req;
  ch_idx_t              mem_ch;
  addr_t                mem_addr;
  logic                 mem_grant;
  word_t                mem_rdata;
  logic                 tvalid;
  logic                 tready;
  data_t                tdata;
  logic     [TuserW-1:0] tuser;
  logic                 tlast;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ctdc_acq_read #(
      .NumCh(NumCh)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .layout_i     (layout),
      .rd_enable_i  (rd_enable),
      .rd_mask_i    (rd_mask),
      .seg_i        (seg),
      .read_start_o (read_start),
      .read_free_o  (read_free),
      .hdr_re_o     (hdr_re),
      .hdr_raddr_o  (hdr_raddr),
      .hdr_rdata_i  (hdr_rdata),
      .mem_req_o    (mem_req),
      .mem_ch_o     (mem_ch),
      .mem_addr_o   (mem_addr),
      .mem_grant_i  (mem_grant),
      .mem_rdata_i  (mem_rdata),
      .axis_tvalid_o(tvalid),
      .axis_tready_i(tready),
      .axis_tdata_o (tdata),
      .axis_tuser_o (tuser),
      .axis_tlast_o (tlast)
  );

  `include "ctdc_tb_rng.svh"

  function automatic data_t rnd_data();
    data_t value;
    for (int b = 0; b < int'(TdataW); b += 32) begin
      value[b+:32] = rnd();
    end
    return value;
  endfunction

  // MEMORY MODELS
  // Stored words of every channel, the header RAM and the one-cycle read registers.
  data_t   mem_model[NumCh][MemWords];
  header_t hdr_model[MaxSeg];
  logic    wr_valid;  // physical write of this cycle
  addr_t   wr_addr;
  data_t   wr_data  [NumCh];

  // SEGMENT RING MODEL
  int seg_words;
  int num_seg;
  int beats;  // REC / 32
  int read_idx;
  int count;
  bit reading;

  function automatic int fill_idx();
    return (read_idx + count) % num_seg;
  endfunction

  // WRITER MODEL
  typedef enum int {
    WrEvery,
    WrGaps,
    WrStopped,
    WrMixed,
    WrPaced
  } writer_mode_e;

  writer_mode_e writer_mode;
  bit           pend_valid;  // word of the last writer cycle, written in this cycle
  addr_t        pend_addr;
  logic [47:0]  writer_cycle;
  int           close_percent_x10;  // close chance per cycle in tenths of a percent
  bit           closing_allowed;
  int           pace;  // paced writer: one word every pace cycles
  int           pace_left;
  int           paced_turn;

  // STREAM STIMULUS
  typedef enum int {
    ReadyHigh,
    ReadyRandom,
    ReadyLong
  } ready_mode_e;

  ready_mode_e ready_mode;
  int          ready_percent;
  int          ready_hold;  // cycles left in the current long level
  bit          ready_level;
  int          enable_percent;
  int          mask_mode;  // 0 all, 1 fixed random, 2 random every cycle
  logic [NumCh-1:0] fixed_mask;

  // SCOREBOARD
  typedef struct {
    data_t              data;
    logic [TuserW-1:0]  user;
    logic               last;
  } beat_t;

  beat_t expect_q[$];
  bit    busy;  // packet in flight, by the model
  int    start_cycle;
  int    pkt_seg;
  int    pkt_off;
  int    pkt_channels;
  int    pkt_header_seen;
  bit    pkt_ready_high;
  int    pkt_events_at_start;
  int    pkt_writes_at_start;
  int    accept_cycles[$];  // acceptance cycles of the packet's beats, header first
  logic  prev_tvalid;
  logic  prev_tready;
  data_t prev_tdata;
  logic [TuserW-1:0] prev_tuser;
  logic  prev_tlast;
  int    last_free_cycle;
  bit    queued_after_free;

  // Writer phase events: writes that do not continue a run of alternating banks.
  int    events_total;
  int    writes_total;
  bit    prev_write;
  logic  prev_write_bank;

  // COUNTS AND FIGURES
  int errors;
  int cycle;
  int packets;
  int beats_checked;
  int retries;
  int resets_mid_packet;
  int empty_mask_packets;
  int stall_cycles;
  int off_seen[32];
  int figures_checked;

  // Idle figures with TREADY high: [writer stopped, writer every cycle][off != 0][beats odd]
  int hdr_idle_min[2][2];
  int hdr_idle_max[2][2];
  int blk_idle_min[2][2][2];
  int blk_idle_max[2][2][2];
  int inblock_idle_max[2];
  int between_min;
  int between_max;
  int total_bound_checked;
  int total_idle_max_excess;  // largest total idle minus 3 + 2 x (channels - 1), any writer

  // Paced writer figures, by log2 of the pace: packets, refused requests and the largest idle
  // count against the bound 1 + M x (off != 0) + ceil(R / (D - 1))
  int paced_packets[7];
  int paced_refused[7];
  int paced_idle_max[7];
  int paced_bound_gap_min[7];  // smallest bound minus idle
  int paced_beats_max[7];  // data beats of the packet with the largest idle count
  int pkt_retries_at_start;

  function automatic void fail(string message);
    errors++;
    if (errors <= int'(MaxErrors)) begin
      $display("cycle %0d: %s", cycle, message);
    end
  endfunction

  // EXPECTED BEATS
  function automatic data_t header_beat(header_t header, logic [NumCh-1:0] mask);
    data_t   beat;
    header_t sent;
    sent          = header;
    sent.reserved = '0;
    beat          = '0;
    beat[127:0]   = sent;
    beat[131:128] = 4'(mask);
    beat[145:136] = 10'(beats);
    beat[161:160] = layout.dec.mode;
    beat[172:168] = layout.dec.k;
    return beat;
  endfunction

  // Beat k of channel c: lane i is sample off + i of the record's words, from the stored words.
  function automatic data_t data_beat(int c, int k, header_t header);
    data_t beat;
    int    sample;
    int    word;
    int    lane;
    int    addr;
    for (int i = 0; i < 32; i++) begin
      sample = int'(header.off) + i;
      word   = k + sample / 32;
      lane   = sample % 32;
      addr   = int'(header.seg) * seg_words + ((int'(header.start) + word) % seg_words);
      beat[8*i+:8] = mem_model[c][addr][8*lane+:8];
    end
    return beat;
  endfunction

  function automatic void expect_packet(int seg_index, logic [NumCh-1:0] mask);
    header_t header;
    beat_t   beat;
    int      left;
    header = hdr_model[seg_index];
    left   = $countones(mask);
    beat.data = header_beat(header, mask);
    beat.user = 3'b001;
    beat.last = mask == '0;
    expect_q.push_back(beat);
    for (int c = 0; c < int'(NumCh); c++) begin
      if (mask[c]) begin
        left--;
        for (int k = 0; k < beats; k++) begin
          beat.data = data_beat(c, k, header);
          beat.user = {2'(c), 1'b0};
          beat.last = left == 0 && k == beats - 1;
          expect_q.push_back(beat);
        end
      end
    end
    pkt_off      = int'(header.off);
    pkt_channels = $countones(mask);
    if (mask == '0) begin
      empty_mask_packets++;
    end
  endfunction

  // IDLE FIGURES
  // A packet sent with TREADY high throughout is measured from its acceptance cycles.
  function automatic void measure_packet(int end_cycle);
    int events;
    int writes;
    int span;
    int writer;
    int shifted;
    int odd;
    int idle;
    int total;
    int bound;
    int index;
    events  = events_total - pkt_events_at_start;
    writes  = writes_total - pkt_writes_at_start;
    span    = end_cycle - start_cycle;
    shifted = pkt_off != 0;
    odd     = beats % 2;
    if (accept_cycles.size() != 1 + pkt_channels * beats) begin
      fail($sformatf("packet measured with %0d acceptances", accept_cycles.size()));
      return;
    end
    total = end_cycle - accept_cycles[0] + 1 - accept_cycles.size();
    bound = 3 + 2 * (pkt_channels > 0 ? pkt_channels - 1 : 0) + events;
    total_bound_checked++;
    if (pkt_channels > 0 && total - (bound - events) > total_idle_max_excess) begin
      total_idle_max_excess = total - (bound - events);
    end
    if (pkt_channels > 0 && total > bound) begin
      fail($sformatf("packet idle %0d above %0d (%0d channels, %0d writer events)", total, bound,
                     pkt_channels, events));
    end

    // Paced writer: every write refuses at most one request, and refusals are D cycles apart.
    if (writer_mode == WrPaced && pkt_channels > 0) begin
      int log2_pace;
      int requests;
      int paced_bound;
      log2_pace   = $clog2(pace);
      requests    = pkt_channels * (beats + shifted);
      paced_bound = 1 + pkt_channels * shifted + (requests + pace - 2) / (pace - 1);
      paced_packets[log2_pace]++;
      paced_refused[log2_pace] += retries - pkt_retries_at_start;
      if (total > paced_bound) begin
        fail($sformatf("paced packet idle %0d above %0d (D %0d, %0d channels, %0d beats, off %0d)",
                       total, paced_bound, pace, pkt_channels, beats, pkt_off));
      end
      if (total > paced_idle_max[log2_pace]) begin
        paced_idle_max[log2_pace]  = total;
        paced_beats_max[log2_pace] = pkt_channels * beats;
      end
      if (paced_bound - total < paced_bound_gap_min[log2_pace]) begin
        paced_bound_gap_min[log2_pace] = paced_bound - total;
      end
    end
    if (pkt_channels == 0 || events != 0) begin
      return;
    end

    // Per gap bounds while the writer keeps one bank phase
    writer = writes == 0 ? 0 : (writes == span ? 1 : -1);
    index  = 1;
    for (int c = 0; c < pkt_channels; c++) begin
      for (int k = 0; k < beats; k++) begin
        idle = accept_cycles[index] - accept_cycles[index-1] - 1;
        if (k == 0 && c == 0) begin
          if (idle > 3) begin
            fail($sformatf("%0d idle cycles after the header beat", idle));
          end
          if (writer >= 0) begin
            hdr_idle_min[writer][shifted] = idle < hdr_idle_min[writer][shifted] ? idle :
                hdr_idle_min[writer][shifted];
            hdr_idle_max[writer][shifted] = idle > hdr_idle_max[writer][shifted] ? idle :
                hdr_idle_max[writer][shifted];
          end
        end else if (k == 0) begin
          if (idle > 2) begin
            fail($sformatf("%0d idle cycles between channel blocks", idle));
          end
          if (writer >= 0) begin
            blk_idle_min[writer][shifted][odd] = idle < blk_idle_min[writer][shifted][odd] ? idle :
                blk_idle_min[writer][shifted][odd];
            blk_idle_max[writer][shifted][odd] = idle > blk_idle_max[writer][shifted][odd] ? idle :
                blk_idle_max[writer][shifted][odd];
          end
        end else begin
          if (idle != 0) begin
            fail($sformatf("%0d idle cycles inside a channel block", idle));
          end
          if (writer >= 0 && idle > inblock_idle_max[writer]) begin
            inblock_idle_max[writer] = idle;
          end
        end
        index++;
      end
    end
    figures_checked++;
  endfunction

  // PHASE SETTINGS
  int seg_log2;

  task automatic draw_layout();
    int max_beats;
    case (rnd_range(0, 9))
      0: seg_log2 = 9;
      1: seg_log2 = 8;
      2, 3: seg_log2 = 3;
      4, 5: seg_log2 = 4;
      6: seg_log2 = 5;
      7: seg_log2 = 6;
      default: seg_log2 = rnd_range(3, 9);
    endcase
    seg_words = 1 << seg_log2;
    num_seg   = 512 / seg_words;
    // The ring keeps its place across a layout change, taken modulo the new segment count.
    read_idx  = read_idx % num_seg;
    max_beats = seg_words - 1;
    if (chance(40)) begin
      beats = rnd_range(1, max_beats < 4 ? max_beats : 4);
    end else if (chance(90)) begin
      beats = rnd_range(1, max_beats < 40 ? max_beats : 40);
    end else begin
      beats = rnd_range(1, max_beats);
    end
    layout           = '0;
    layout.seg_log2  = 4'(seg_log2);
    layout.rec       = 14'(beats * 32);
    layout.pre       = 14'(rnd_range(0, beats * 32));
    layout.rec_count = rnd();
    layout.delay     = 7'(rnd());
    layout.dec.mode  = ctdc_dec_pkg::dec_mode_e'(rnd());
    layout.dec.k     = ctdc_dec_pkg::k_t'(rnd());
  endtask

  task automatic draw_traffic();
    case (rnd_range(0, 7))
      0, 1: writer_mode = WrEvery;
      2: writer_mode = WrGaps;
      3: writer_mode = WrStopped;
      4, 5: writer_mode = WrMixed;
      default: writer_mode = WrPaced;
    endcase
    case (rnd_range(0, 5))
      0, 1, 2: ready_mode = ReadyHigh;
      3, 4: ready_mode = ReadyRandom;
      default: ready_mode = ReadyLong;
    endcase
    // The paced phases take every D in turn, mostly with TREADY high to measure them.
    if (writer_mode == WrPaced) begin
      pace       = 1 << (1 + paced_turn % 6);
      paced_turn = paced_turn + 1;
      if (chance(70)) begin
        ready_mode = ReadyHigh;
      end
    end
    pace_left = rnd_range(0, pace - 1);
    ready_percent     = rnd_range(10, 95);
    enable_percent    = chance(70) ? 100 : rnd_range(50, 99);
    mask_mode         = rnd_range(0, 2);
    fixed_mask        = NumCh'(rnd());
    close_percent_x10 = chance(50) ? rnd_range(2, 20) : rnd_range(20, 200);
  endtask

  // CYCLE STIMULUS
  function automatic void next_writer_word(output bit valid, output logic [47:0] word_cycle);
    case (writer_mode)
      WrEvery: begin
        valid = 1'b1;
        writer_cycle++;
      end
      WrStopped: begin
        valid = 1'b0;
        writer_cycle++;
      end
      WrPaced: begin
        // Word numbers step by one per word, so the written bank alternates per write.
        valid     = pace_left == 0;
        pace_left = valid ? pace - 1 : pace_left - 1;
        if (valid) begin
          writer_cycle++;
        end
      end
      default: begin
        valid = !chance(writer_mode == WrGaps ? 25 : 5);
        if (!valid) begin
          // Gaps with and without the ADC cycle count moving on
          writer_cycle += chance(50) ? 1 : 0;
        end else if (chance(writer_mode == WrGaps ? 20 : 3)) begin
          writer_cycle += 48'(rnd_range(0, 6));
        end else begin
          writer_cycle++;
        end
      end
    endcase
    word_cycle = writer_cycle;
  endfunction

  function automatic void draw_ready();
    case (ready_mode)
      ReadyHigh: tready = 1'b1;
      ReadyRandom: tready = chance(ready_percent);
      default: begin
        if (ready_hold == 0) begin
          ready_level = !ready_level;
          ready_hold  = ready_level ? rnd_range(1, 60) : rnd_range(10, 300);
        end
        ready_hold--;
        tready = ready_level;
      end
    endcase
  endfunction

  // MODEL REGISTERS
  // Requests of this cycle that act at the edge ending it
  logic             hdr_re_q;
  seg_idx_t         hdr_raddr_q;
  logic             rd_q_valid;
  ch_idx_t          rd_q_ch;
  addr_t            rd_q_addr;
  bit               close_q;
  bit               start_q;
  bit               free_q;

  // RESET OF THE MODELS
  task automatic reset_models();
    read_idx        = 0;
    count           = 0;
    reading         = 1'b0;
    busy            = 1'b0;
    pend_valid      = 1'b0;
    expect_q.delete();
    accept_cycles.delete();
    prev_tvalid     = 1'b0;
    last_free_cycle = -100;
    wr_valid        = 1'b0;
    hdr_re_q        = 1'b0;
    rd_q_valid      = 1'b0;
  endtask

  // ONE CYCLE
  // Inputs change at the falling edge, and outputs are checked just before the rising edge.

  task automatic step_cycle();
    bit          word_valid;
    logic [47:0] word_cycle;
    bit          close_now;
    header_t     header;
    bit          exp_start;
    bit          last_beat;
    beat_t       expect_beat;

    @(negedge clk);
    cycle++;

    // Last cycle's events at the edge that ended it
    if (wr_valid) begin
      for (int c = 0; c < int'(NumCh); c++) begin
        mem_model[c][wr_addr] = wr_data[c];
      end
    end
    if (rd_q_valid) begin
      mem_rdata = word_t'(mem_model[rd_q_ch][rd_q_addr]);
    end
    if (hdr_re_q) begin
      hdr_rdata = hdr_model[hdr_raddr_q];
    end
    if (close_q) begin
      count++;
    end
    if (start_q) begin
      reading = 1'b1;
    end
    if (free_q) begin
      read_idx = (read_idx + 1) % num_seg;
      count--;
      reading = 1'b0;
    end

    // Writer: the word of the last writer cycle is written now, into the segment it filled.
    wr_valid = pend_valid;
    wr_addr  = pend_addr;
    for (int c = 0; c < int'(NumCh); c++) begin
      wr_data[c] = rnd_data();
    end
    if (wr_valid) begin
      if (prev_write ? prev_write_bank == wr_addr[0] : 1'b1) begin
        events_total++;
      end
      writes_total++;
    end
    prev_write      = wr_valid;
    prev_write_bank = wr_addr[0];

    next_writer_word(word_valid, word_cycle);
    pend_valid = word_valid && count < num_seg;
    pend_addr  = addr_t'(fill_idx() * seg_words + int'(word_cycle % 48'(seg_words)));

    // Close of the filling segment, header written in the same cycle
    close_now = closing_allowed && count < num_seg && (rnd() % 1000) < close_percent_x10;
    if (close_now) begin
      header          = header_t'({rnd(), rnd(), rnd(), rnd()});
      header.seg      = seg_idx_t'(fill_idx());
      header.start    = slot_t'(rnd_range(0, seg_words - 1));
      header.off      = lane_t'(rnd());
      hdr_model[fill_idx()] = header;
    end
    close_q = close_now;

    // Ring status seen by the readout
    seg          = '0;
    seg.filling  = count < num_seg;
    seg.fill_idx = seg_idx_t'(fill_idx());
    seg.queued   = count != 0 && !reading;
    seg.read_idx = seg_idx_t'(read_idx);
    seg.reading  = reading;
    seg.count    = seg_cnt_t'(count);
    seg.full     = count == num_seg;

    // Stream side
    rd_enable = chance(enable_percent);
    case (mask_mode)
      0: rd_mask = '1;
      1: rd_mask = fixed_mask;
      default: rd_mask = NumCh'(rnd());
    endcase
    draw_ready();

    #1;

    // Memory grant: the write always wins its bank.
    mem_grant = mem_req && !(wr_valid && wr_addr[0] == mem_addr[0]);
    if (mem_req && !mem_grant) begin
      retries++;
    end
    rd_q_valid = mem_req && mem_grant;
    rd_q_ch    = mem_ch;
    rd_q_addr  = mem_addr;
    if (mem_req) begin
      if (!busy) begin
        fail("word read outside a packet");
      end
      if (int'(mem_ch) >= int'(NumCh)) begin
        fail($sformatf("read of channel %0d", mem_ch));
        rd_q_valid = 1'b0;
      end
      if (int'(mem_addr) / seg_words != pkt_seg) begin
        fail($sformatf("read of address %0d outside segment %0d", mem_addr, pkt_seg));
      end
    end
    if (close_now && hdr_re && hdr_raddr == seg_idx_t'(fill_idx())) begin
      fail("header read of the entry being written");
    end

    // Packet start and header read
    exp_start = rd_enable && count != 0 && !reading && !busy;
    if (read_start !== exp_start) begin
      fail($sformatf("read_start_o %b, expected %b", read_start, exp_start));
    end
    if (hdr_re !== read_start || (hdr_re && hdr_raddr != seg_idx_t'(read_idx))) begin
      fail("header read does not match the start");
    end
    start_q     = read_start === 1'b1;
    hdr_re_q    = hdr_re;
    hdr_raddr_q = hdr_raddr;
    if (start_q) begin
      if (last_free_cycle == cycle - 1) begin
        queued_after_free = 1'b1;
      end else begin
        queued_after_free = 1'b0;
      end
      busy                = 1'b1;
      start_cycle         = cycle;
      pkt_seg             = read_idx;
      pkt_header_seen     = 0;
      pkt_ready_high      = 1'b1;
      pkt_events_at_start = events_total;
      pkt_writes_at_start = writes_total;
      pkt_retries_at_start = retries;
      accept_cycles.delete();
    end
    if (busy && !start_q && cycle == start_cycle + 1) begin
      expect_packet(pkt_seg, rd_mask);
      off_seen[pkt_off] += (pkt_channels > 0) ? 1 : 0;
    end

    // Stream hold rules
    if (prev_tvalid && !prev_tready) begin
      if (tvalid !== 1'b1 || tdata !== prev_tdata || tuser !== prev_tuser
          || tlast !== prev_tlast) begin
        fail("stream changed while TVALID waited for TREADY");
      end
    end
    if (tvalid === 1'b1 && !tready) begin
      stall_cycles++;
    end

    // Beats against the expected packet
    last_beat = 1'b0;
    if (tvalid === 1'b1) begin
      if (!busy || cycle < start_cycle + 2 || expect_q.size() == 0) begin
        fail("beat outside a packet");
      end else begin
        expect_beat = expect_q[0];
        if (pkt_header_seen == 0) begin
          if (cycle != start_cycle + 2) begin
            fail($sformatf("header beat %0d cycles after the start", cycle - start_cycle));
          end
          if (queued_after_free) begin
            between_min = cycle - last_free_cycle - 1 < between_min ?
                cycle - last_free_cycle - 1 : between_min;
            between_max = cycle - last_free_cycle - 1 > between_max ?
                cycle - last_free_cycle - 1 : between_max;
          end
          pkt_header_seen = 1;
        end
        if (tdata !== expect_beat.data || tuser !== expect_beat.user
            || tlast !== expect_beat.last) begin
          fail($sformatf("beat %0d of the packet of segment %0d: tuser %b/%b tlast %b/%b data %s",
                         accept_cycles.size(), pkt_seg, tuser, expect_beat.user, tlast,
                         expect_beat.last, tdata === expect_beat.data ? "ok" : "differs"));
        end
        if (!tready) begin
          pkt_ready_high = 1'b0;
        end else begin
          void'(expect_q.pop_front());
          accept_cycles.push_back(cycle);
          beats_checked++;
          last_beat = expect_q.size() == 0;
        end
      end
    end
    if (busy && pkt_header_seen != 0 && !tready) begin
      pkt_ready_high = 1'b0;
    end
    if (read_free !== last_beat) begin
      fail($sformatf("read_free_o %b, last beat accepted %b", read_free, last_beat));
    end
    free_q = last_beat;
    if (last_beat) begin
      packets++;
      if (pkt_ready_high) begin
        measure_packet(cycle);
      end
      busy            = 1'b0;
      last_free_cycle = cycle;
    end

    prev_tvalid = tvalid;
    prev_tready = tready;
    prev_tdata  = tdata;
    prev_tuser  = tuser;
    prev_tlast  = tlast;
  endtask

  // RESET
  task automatic apply_reset(int unsigned length);
    rst_n = 1'b0;
    reset_models();
    close_q   = 1'b0;
    start_q   = 1'b0;
    free_q    = 1'b0;
    rd_enable = 1'b0;
    tready    = 1'b0;
    seg       = '0;
    mem_grant = 1'b0;
    repeat (length) begin
      @(negedge clk);
      cycle++;
      if (tvalid !== 1'b0 || read_free !== 1'b0 || mem_req !== 1'b0) begin
        fail("readout active in reset");
      end
    end
    rst_n = 1'b1;
  endtask

  // Finishes every queued record with the stream open and the writer still running.
  task automatic drain();
    int waited;
    closing_allowed = 1'b0;
    enable_percent  = 100;
    if (ready_mode == ReadyLong) begin
      ready_mode    = ReadyRandom;
      ready_percent = 70;
    end
    waited = 0;
    // A close of the last cycle is counted at the next edge, so it holds the drain too.
    while ((count != 0 || busy || close_q) && waited < int'(DrainLimit)) begin
      step_cycle();
      waited++;
    end
    if (count != 0 || busy) begin
      fail($sformatf("readout did not drain (%0d queued)", count));
    end
    repeat (4) step_cycle();
  endtask

  initial begin
    int unsigned seed;
    int          length;
    int          reset_at;

    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    rng_seed(32'h9E37_79B9, seed);

    errors                = 0;
    cycle                 = 0;
    packets               = 0;
    beats_checked         = 0;
    retries               = 0;
    resets_mid_packet     = 0;
    empty_mask_packets    = 0;
    stall_cycles          = 0;
    figures_checked       = 0;
    total_bound_checked   = 0;
    total_idle_max_excess = -100;
    events_total          = 0;
    writes_total          = 0;
    prev_write            = 1'b0;
    prev_write_bank       = 1'b0;
    between_min           = 1000;
    between_max           = -1;
    ready_hold            = 0;
    ready_level           = 1'b0;
    writer_cycle          = {rnd(), rnd()};
    foreach (off_seen[i]) off_seen[i] = 0;
    pace       = 2;
    paced_turn = 0;
    for (int k = 0; k < 7; k++) begin
      paced_packets[k]       = 0;
      paced_refused[k]       = 0;
      paced_idle_max[k]      = -1;
      paced_bound_gap_min[k] = 1000;
      paced_beats_max[k]     = 0;
    end
    for (int w = 0; w < 2; w++) begin
      inblock_idle_max[w] = -1;
      for (int s = 0; s < 2; s++) begin
        hdr_idle_min[w][s] = 1000;
        hdr_idle_max[w][s] = -1;
        for (int o = 0; o < 2; o++) begin
          blk_idle_min[w][s][o] = 1000;
          blk_idle_max[w][s][o] = -1;
        end
      end
    end

    // Stored words and headers start random, like the RAMs.
    for (int c = 0; c < int'(NumCh); c++) begin
      for (int a = 0; a < int'(MemWords); a++) begin
        mem_model[c][a] = rnd_data();
      end
    end
    for (int s = 0; s < int'(MaxSeg); s++) begin
      hdr_model[s] = header_t'({rnd(), rnd(), rnd(), rnd()});
    end
    mem_rdata = word_t'(rnd_data());
    hdr_rdata = header_t'({rnd(), rnd(), rnd(), rnd()});

    draw_layout();
    draw_traffic();
    closing_allowed = 1'b1;
    apply_reset(3);

    for (int phase = 0; phase < int'(NumPhases); phase++) begin
      length   = rnd_range(2000, 8000);
      reset_at = chance(20) ? rnd_range(100, length - 1) : -1;
      for (int t = 0; t < length; t++) begin
        if (t == reset_at) begin
          if (busy) begin
            resets_mid_packet++;
          end
          apply_reset(rnd_range(1, 4));
          break;
        end
        step_cycle();
      end
      if (reset_at < 0) begin
        drain();
      end

      // The layout changes only while the ring is empty and the readout idle.
      draw_layout();
      draw_traffic();
      closing_allowed = 1'b1;
      if (chance(30)) begin
        apply_reset(rnd_range(1, 4));
      end
    end
    drain();

    // Paced writer with TREADY high and the stream open, one phase for each D
    for (int k = 1; k <= 6; k++) begin
      draw_layout();
      draw_traffic();
      writer_mode     = WrPaced;
      pace            = 1 << k;
      ready_mode      = ReadyHigh;
      enable_percent  = 100;
      closing_allowed = 1'b1;
      repeat (rnd_range(3000, 6000)) step_cycle();
      drain();
    end

    // FIGURES
    $display("packets %0d, beats %0d, refused reads %0d, cycles with TVALID waiting %0d", packets,
             beats_checked, retries, stall_cycles);
    $display("packets with mask 0 %0d, resets during a packet %0d", empty_mask_packets,
             resets_mid_packet);
    $display("packets measured with TREADY high: %0d (per-gap figures on %0d)",
             total_bound_checked, figures_checked);
    $display("idle cycles after the header beat, off = 0 / off != 0:");
    $display("  writer stopped      %0d..%0d / %0d..%0d", hdr_idle_min[0][0], hdr_idle_max[0][0],
             hdr_idle_min[0][1], hdr_idle_max[0][1]);
    $display("  writer every cycle  %0d..%0d / %0d..%0d", hdr_idle_min[1][0], hdr_idle_max[1][0],
             hdr_idle_min[1][1], hdr_idle_max[1][1]);
    $display("idle cycles between channel blocks, [off = 0, REC/32 even] [off = 0, odd]");
    $display("  [off != 0, even] [off != 0, odd]:");
    for (int w = 0; w < 2; w++) begin
      $display("  %s %0d..%0d  %0d..%0d  %0d..%0d  %0d..%0d",
               w == 0 ? "writer stopped    " : "writer every cycle", blk_idle_min[w][0][0],
               blk_idle_max[w][0][0], blk_idle_min[w][0][1], blk_idle_max[w][0][1],
               blk_idle_min[w][1][0], blk_idle_max[w][1][0], blk_idle_min[w][1][1],
               blk_idle_max[w][1][1]);
    end
    $display("idle cycles inside a block: writer stopped %0d, every cycle %0d",
             inblock_idle_max[0], inblock_idle_max[1]);
    $display("idle cycles from the last beat accepted to the next header beat: %0d..%0d",
             between_min, between_max);
    $display("largest packet idle above 3 + 2 x (channels - 1), any writer: %0d",
             total_idle_max_excess);
    $display("paced writer, D: packets, refused requests, largest idle (its data beats), least");
    $display("  margin to 1 + M x (off != 0) + ceil(R / (D - 1)):");
    for (int k = 1; k < 7; k++) begin
      $display("  %2d: %0d, %0d, %0d (%0d), %0d", 1 << k, paced_packets[k], paced_refused[k],
               paced_idle_max[k], paced_beats_max[k], paced_bound_gap_min[k]);
      if (paced_packets[k] == 0 || paced_refused[k] == 0) begin
        fail($sformatf("no measured paced packet with refused requests for D = %0d", 1 << k));
      end
    end

    // Every case must have been reached.
    for (int o = 0; o < 32; o++) begin
      if (off_seen[o] == 0) begin
        fail($sformatf("no packet with off %0d", o));
      end
    end
    for (int w = 0; w < 2; w++) begin
      for (int s = 0; s < 2; s++) begin
        if (hdr_idle_max[w][s] < 0) begin
          fail($sformatf("no measured packet for writer class %0d, off class %0d", w, s));
        end
      end
    end
    if (retries == 0 || empty_mask_packets == 0 || stall_cycles == 0 || between_max < 0) begin
      fail("stimulus missed a case");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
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
