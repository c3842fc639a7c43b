// Acquisition writer: fill count, runs, trigger judgement, records, headers and memory writes.
module ctdc_acq_write
  import ctdc_pkg::cyc_t;
  import ctdc_pkg::ts_t;
  import ctdc_pkg::ch_t;
  import ctdc_pkg::ver_t;
  import ctdc_pkg::CycW;
  import ctdc_trig_pkg::word_t;
  import ctdc_trig_pkg::mode_e;
  import ctdc_trig_pkg::ModeEdge;
  import ctdc_trig_pkg::LaneW;
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumCh = 4
) (
    input logic clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // WORDS AND TRIGGERS
    input stream_info_t             info_i,
    input word_t        [NumCh-1:0] word_i,
    input window_t                  window_i,

    // SETTINGS AND COMMANDS
    // Only the segment size, PRE and DEC.K are used here.
    // verilator lint_off UNUSEDSIGNAL
    input layout_t     layout_i,
    input seg_status_t seg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic        enable_i,
    input logic        clear_i,

    // MEMORY WRITES
    output mem_write_t             mem_write_o,
    output word_t      [NumCh-1:0] mem_wdata_o,
    output logic                   hdr_we_o,
    output seg_idx_t               hdr_idx_o,
    output header_t                hdr_o,

    // EVENTS AND STATE
    output logic          close_o,
    output write_event_t  event_o,
    output write_status_t status_o
);

  `include "ctdc_assert.svh"

  localparam int unsigned HalfW = CycW / 2;
  localparam int unsigned SatW = DistW - 1;  // d saturates here, so the advance cannot wrap
  localparam dist_t DistMax = dist_t'((1 << (SatW - 1)) - 1);
  localparam dist_t DistMin = -dist_t'(1 << (SatW - 1));
  localparam int unsigned AdvW = $clog2(DistAdvance);  // advance before the judging cycle

  typedef logic [AdvW-1:0] adv_t;

  // Trigger fields carried from the window register to the judgement
  typedef struct packed {
    logic ovf;
    logic armed;
    slot_t start;
    lane_t off;
    ts_t ts;
    logic src_tdc;
    ch_t ch;
    ver_t ver;
    logic forced;
    mode_e mode;
    logic negative;
    run_t run;  // run number when d was formed
  } carry_t;

  // Fields of an accepted record, kept until its close
  typedef struct packed {
    ts_t   ts;
    slot_t start;
    lane_t off;
    logic  src_tdc;
    ch_t   ch;
    ver_t  ver;
    logic  forced;
    mode_e mode;
    logic  negative;
  } record_t;

  // LAYOUT
  // Copies of the derived values are one cycle late, which is harmless because the layout only
  // changes while acquisition is disabled.
  logic  [SegLog2W-1:0] seg_log2;
  logic  [SegLog2W-1:0] seg_log2_q;
  fill_t                seg_words_q;
  fill_t                seg_last_q;  // SEG_WORDS - 1
  dist_t                seg_neg_q;  // -SEG_WORDS
  slot_t                slot_mask_q;
  fill_t                pre_words_q;  // ceil(PRE / 32)

  always_comb begin
    seg_log2 = layout_i.seg_log2;
    if (seg_log2 < SegLog2W'(SegLog2Min)) begin
      seg_log2 = SegLog2W'(SegLog2Min);
    end else if (seg_log2 > SegLog2W'(SegLog2Max)) begin
      seg_log2 = SegLog2W'(SegLog2Max);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_log2_q  <= SegLog2Reset;
      seg_words_q <= fill_t'(1) << SegLog2Reset;
      seg_last_q  <= (fill_t'(1) << SegLog2Reset) - fill_t'(1);
      seg_neg_q   <= -(dist_t'(1) << SegLog2Reset);
      slot_mask_q <= (slot_t'(1) << SegLog2Reset) - slot_t'(1);
      pre_words_q <= '0;
    end else begin
      seg_log2_q  <= seg_log2;
      seg_words_q <= fill_t'(1) << seg_log2;
      seg_last_q  <= (fill_t'(1) << seg_log2) - fill_t'(1);
      seg_neg_q   <= -(dist_t'(1) << seg_log2);
      slot_mask_q <= (slot_t'(1) << seg_log2) - slot_t'(1);
      pre_words_q <= fill_t'(layout_i.pre[LenW-1:LaneW]) + fill_t'(|layout_i.pre[LaneW-1:0]);
    end
  end

  // STREAM STATE
  // With paused input a cycle without a word keeps W, F, the run and a set record.
  logic  filling;
  logic  contiguous;
  logic  pause;
  logic  run_break;  // the run changes in this cycle
  logic  write;
  cyc_t  newest_q;  // W
  run_t  run_q;
  fill_t fill_q;  // F
  fill_t fill_next;
  logic  close;

  assign filling    = seg_i.filling;
  assign contiguous = info_i.valid && info_i.cont;
  assign pause      = layout_i.dec.k != '0 && !info_i.valid;
  assign run_break  = !contiguous && !pause;
  assign write      = filling && info_i.valid;

  always_comb begin
    if (!filling) begin
      fill_next = '0;
    end else if (pause) begin
      fill_next = fill_q;
    end else if (!info_i.valid) begin
      fill_next = '0;
    end else if (!info_i.cont) begin
      fill_next = fill_t'(1);
    end else if (fill_q >= seg_words_q) begin
      fill_next = seg_words_q;
    end else begin
      fill_next = fill_q + fill_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_q <= '0;
      run_q    <= '0;
      fill_q   <= '0;
    end else begin
      if (info_i.valid) begin
        newest_q <= info_i.cycle;
      end
      if (run_break) begin
        run_q <= run_q + run_t'(1);
      end
      // The next segment starts empty after a close.
      fill_q <= close ? '0 : fill_next;
    end
  end

  // DISTANCE, LOW HALF
  // d = W - R0 with W of the cycle before the window register, split at the half word. The
  // advance counts the judging cycle's own word and the contiguous words from the window cycle
  // on, and each stage adds its cycle's contiguous bit as a carry.
  logic               dist_a_valid_q;
  carry_t             dist_a_q;
  logic   [  HalfW:0] dist_a_low_q;  // [HalfW] is the borrow
  logic   [HalfW-1:0] dist_a_newest_q;
  logic   [HalfW-1:0] dist_a_r0_q;
  adv_t               dist_a_adv_q;
  dist_t              dist_a_last_q;  // N - 1 - advance
  carry_t             carry_in;

  always_comb begin
    carry_in.ovf      = window_i.ovf;
    carry_in.armed    = window_i.armed;
    carry_in.start    = window_i.r0[SlotW-1:0];
    carry_in.off      = window_i.off;
    carry_in.ts       = window_i.ts;
    carry_in.src_tdc  = window_i.src_tdc;
    carry_in.ch       = window_i.src_tdc ? window_i.ch : '0;
    carry_in.ver      = window_i.src_tdc ? window_i.ver : '0;
    carry_in.forced   = !window_i.src_tdc && window_i.forced;
    carry_in.mode     = window_i.src_tdc ? ModeEdge : window_i.mode;
    carry_in.negative = !window_i.src_tdc && window_i.negative;
    carry_in.run      = run_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_a_valid_q  <= 1'b0;
      dist_a_q        <= '0;
      dist_a_low_q    <= '0;
      dist_a_newest_q <= '0;
      dist_a_r0_q     <= '0;
      dist_a_adv_q    <= '0;
      dist_a_last_q   <= '0;
    end else begin
      dist_a_valid_q  <= window_i.valid;
      dist_a_q        <= carry_in;
      dist_a_low_q    <= {1'b0, newest_q[HalfW-1:0]} - {1'b0, window_i.r0[HalfW-1:0]};
      dist_a_newest_q <= newest_q[CycW-1:HalfW];
      dist_a_r0_q     <= window_i.r0[CycW-1:HalfW];
      dist_a_adv_q    <= adv_t'(1) + adv_t'(contiguous);
      dist_a_last_q   <= dist_t'(window_i.words) - dist_t'(2) - dist_t'(contiguous);
    end
  end

  // DISTANCE, HIGH HALF AND SATURATION
  logic               dist_b_valid_q;
  carry_t             dist_b_q;
  dist_t              dist_b_sat_q;
  adv_t               dist_b_adv_q;
  dist_t              dist_b_last_q;
  logic   [HalfW-1:0] dist_high;
  logic   [ CycW-1:0] dist_full;
  logic               dist_fits;
  dist_t              dist_sat;

  assign dist_high = dist_a_newest_q - dist_a_r0_q - HalfW'(dist_a_low_q[HalfW]);
  assign dist_full = {dist_high, dist_a_low_q[HalfW-1:0]};
  assign dist_fits = &dist_full[CycW-1:SatW-1] || !(|dist_full[CycW-1:SatW-1]);

  always_comb begin
    if (dist_fits) begin
      dist_sat = dist_t'($signed(dist_full[SatW-1:0]));
    end else if (dist_full[CycW-1]) begin
      dist_sat = DistMin;
    end else begin
      dist_sat = DistMax;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_b_valid_q <= 1'b0;
      dist_b_q       <= '0;
      dist_b_sat_q   <= '0;
      dist_b_adv_q   <= '0;
      dist_b_last_q  <= '0;
    end else begin
      dist_b_valid_q <= dist_a_valid_q;
      dist_b_q       <= dist_a_q;
      dist_b_sat_q   <= dist_sat;
      dist_b_adv_q   <= dist_a_adv_q + adv_t'(contiguous);
      dist_b_last_q  <= dist_a_last_q - dist_t'(contiguous);
    end
  end

  // ADVANCED DISTANCE
  // d and remain = N - 1 - d, the words still to come up to R1, as they are after a contiguous
  // word in the judging cycle.
  logic   judge_valid_q;
  carry_t judge_q;
  dist_t  dist_q;
  dist_t  remain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      judge_valid_q <= 1'b0;
      judge_q       <= '0;
      dist_q        <= '0;
      remain_q      <= '0;
    end else begin
      judge_valid_q <= dist_b_valid_q;
      judge_q       <= dist_b_q;
      dist_q        <= dist_b_sat_q + dist_t'(dist_b_adv_q) + dist_t'(contiguous);
      remain_q      <= dist_b_last_q - dist_b_sat_q - dist_t'(contiguous);
    end
  end

  // JUDGEMENT
  // W and F are those after this cycle's own word. Each compare works on registers, and the
  // stream bits of this cycle pick the one that matches F after the write. A pause leaves its
  // word out of d, so its compares are those of d - 1.
  logic     rec_set_q;
  logic     abandon;
  logic     abort;
  logic     busy;
  logic     broken;
  logic     below;
  logic     below_pause;  // d - 1 < -SEG_WORDS
  logic     above_fill;  // d > F before this cycle
  logic     at_seg;  // d >= SEG_WORDS
  dist_t    seg_words_dist;
  logic     reach_fill;  // d >= F after this cycle
  logic     saturated;  // F after this cycle is SEG_WORDS
  logic     accept;
  logic     at_once;
  dist_t    remain;  // N - 1 - d for the judging cycle's word
  outcome_e outcome;

  assign abort          = rec_set_q && !enable_i;
  assign abandon        = rec_set_q && enable_i && run_break;
  assign busy           = rec_set_q && !abandon;
  assign broken         = run_q != judge_q.run || run_break;
  assign seg_words_dist = dist_t'(seg_words_q);
  assign below_pause    = dist_q <= seg_neg_q;
  assign below          = pause ? below_pause : dist_q < seg_neg_q;
  assign above_fill     = dist_q > $signed({2'b00, fill_q});
  assign at_seg         = dist_q >= seg_words_dist;
  assign saturated      = pause ? fill_q >= seg_words_q : contiguous && fill_q >= seg_last_q;
  assign at_once        = pause ? remain_q < dist_t'(0) : remain_q <= dist_t'(0);
  assign remain         = remain_q + dist_t'(pause);

  always_comb begin
    if (pause) begin
      reach_fill = above_fill;
    end else if (!info_i.valid) begin
      reach_fill = !dist_q[DistW-1];
    end else if (!info_i.cont) begin
      reach_fill = dist_q > dist_t'(0);
    end else begin
      reach_fill = above_fill || at_seg;
    end
  end

  always_comb begin
    if (judge_q.ovf) begin
      outcome = OutOverflow;
    end else if (!judge_q.armed || !filling) begin
      outcome = OutFull;
    end else if (busy) begin
      outcome = OutBusy;
    end else if (broken) begin
      outcome = OutBroken;
    end else if (below) begin
      outcome = OutRange;
    end else if (reach_fill && saturated) begin
      outcome = OutLate;
    end else if (reach_fill) begin
      outcome = OutEarly;
    end else begin
      outcome = OutAccepted;
    end
  end

  assign accept = judge_valid_q && outcome == OutAccepted;

  // RECORD
  logic       close_count;
  logic       close_once;
  rec_words_t count_q;  // words still to write up to R1
  record_t    record_q;
  record_t    record_in;
  seq_t       seq_q;

  assign close_count = rec_set_q && enable_i && contiguous && count_q == rec_words_t'(1);
  assign close_once  = accept && at_once;
  assign close       = close_count || close_once;

  always_comb begin
    record_in.ts       = judge_q.ts;
    record_in.start    = judge_q.start & slot_mask_q;
    record_in.off      = judge_q.off;
    record_in.src_tdc  = judge_q.src_tdc;
    record_in.ch       = judge_q.ch;
    record_in.ver      = judge_q.ver;
    record_in.forced   = judge_q.forced;
    record_in.mode     = judge_q.mode;
    record_in.negative = judge_q.negative;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_set_q <= 1'b0;
      count_q   <= '0;
      record_q  <= '0;
    end else begin
      if (clear_i || close_count || abandon || abort) begin
        rec_set_q <= 1'b0;
      end else if (accept && !at_once) begin
        rec_set_q <= 1'b1;
      end
      if (accept) begin
        count_q  <= rec_words_t'($unsigned(remain));
        record_q <= record_in;
      end else if (rec_set_q && contiguous) begin
        count_q <= count_q - rec_words_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (clear_i) begin
      seq_q <= '0;
    end else if (close) begin
      seq_q <= seq_q + seq_t'(1);
    end
  end

  // HEADER
  record_t closing;

  assign closing = close_once ? record_in : record_q;

  always_comb begin
    hdr_o          = '0;
    hdr_o.ts       = closing.ts;
    hdr_o.seq      = seq_q;
    hdr_o.start    = closing.start;
    hdr_o.seg      = seg_i.fill_idx;
    hdr_o.off      = closing.off;
    hdr_o.src_tdc  = closing.src_tdc;
    hdr_o.ch       = closing.ch;
    hdr_o.ver      = closing.ver;
    hdr_o.forced   = closing.forced;
    hdr_o.mode     = closing.mode;
    hdr_o.negative = closing.negative;
  end

  assign hdr_we_o  = close;
  assign hdr_idx_o = seg_i.fill_idx;
  assign close_o   = close;

  // MEMORY WRITE
  // The word of this cycle is written in the next one at its cycle's slot of the segment.
  mem_write_t             mem_write_q;
  word_t      [NumCh-1:0] mem_wdata_q;
  addr_t                  seg_base;

  assign seg_base = addr_t'(seg_i.fill_idx) << seg_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_write_q <= '0;
    end else begin
      mem_write_q.valid <= write;
      mem_write_q.addr  <= seg_base | addr_t'(info_i.cycle[SlotW-1:0] & slot_mask_q);
    end
  end

  // Data needs no reset, every use is qualified by the write valid.
  always_ff @(posedge clk_i) begin
    mem_wdata_q <= word_i;
  end

  assign mem_write_o = mem_write_q;
  assign mem_wdata_o = mem_wdata_q;

  // EVENTS
  write_event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q.judged    <= judge_valid_q;
      event_q.outcome   <= judge_valid_q ? outcome : OutAccepted;
      event_q.closed    <= close;
      event_q.abandoned <= abandon;
      event_q.aborted   <= abort;
    end
  end

  assign event_o = event_q;

  // STATUS
  logic pre_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_full_q <= 1'b0;
    end else begin
      pre_full_q <= !close && fill_next > pre_words_q;
    end
  end

  always_comb begin
    status_o.filling  = filling;
    status_o.pre_full = filling && pre_full_q;
    status_o.rec_set  = rec_set_q;
    status_o.fill     = filling ? fill_q : '0;
  end

  // ASSERTIONS
  seg_idx_t written_seg;

  assign written_seg = seg_idx_t'(mem_write_o.addr >> seg_log2_q);

  `CTDC_ASSERT(JudgeEveryTrigger_A, window_i.valid |-> ##3 judge_valid_q)
  `CTDC_ASSERT(OneEventPerTrigger_A, event_o.judged == $past(judge_valid_q))
  `CTDC_ASSERT(AcceptWithoutRecord_A, accept |-> !rec_set_q)
  `CTDC_ASSERT(CloseWhileFilling_A, close |-> filling && (info_i.valid || pause))
  `CTDC_ASSERT(RecordWhileFilling_A, rec_set_q && enable_i |-> filling)
  `CTDC_ASSERT(RecordCount_A, rec_set_q |-> count_q != '0)
  `CTDC_ASSERT(FillBound_A, fill_q <= seg_words_q)
  `CTDC_ASSERT(OneRecordEvent_A, $onehot0({close, abandon, abort}))
  `CTDC_ASSERT(WriteBank_A, mem_write_o.valid |-> mem_write_o.addr[0] == $past(info_i.cycle[0]))
  `CTDC_ASSERT(WriteInSegment_A, mem_write_o.valid |-> written_seg == $past(seg_i.fill_idx))
  `CTDC_ASSERT(AcceptRemain_A,
               accept && !at_once |-> remain > dist_t'(0) && remain <= dist_t'(2 * seg_words_q - 1))
  `CTDC_ASSERT_KNOWN(MemWriteKnown_A, mem_write_o)
  `CTDC_ASSERT_KNOWN(MemDataKnown_A, mem_write_o.valid ? mem_wdata_o : '0)
  `CTDC_ASSERT_KNOWN(HeaderWeKnown_A, hdr_we_o)
  `CTDC_ASSERT_KNOWN(HeaderKnown_A, hdr_we_o ? {hdr_idx_o, hdr_o} : '0)
  `CTDC_ASSERT_KNOWN(CloseKnown_A, close_o)
  `CTDC_ASSERT_KNOWN(EventKnown_A, event_o)
  `CTDC_ASSERT_KNOWN(StatusKnown_A, status_o)

  `CTDC_COVER(CloseAtOnce_C, close_once)
  `CTDC_COVER(BusyAtClose_C, judge_valid_q && close_count)
  `CTDC_COVER(AbandonAtJudge_C, judge_valid_q && abandon)
  `CTDC_COVER(AcceptAhead_C, accept && dist_q < dist_t'(0))
  `CTDC_COVER(LateAtBoundary_C, judge_valid_q && outcome == OutLate && dist_q == seg_words_dist)
  `CTDC_COVER(Aborted_C, abort)
  `CTDC_COVER(JudgedInPause_C, judge_valid_q && pause && outcome == OutAccepted)
  `CTDC_COVER(CloseAtOnceInPause_C, close_once && pause)
  `CTDC_COVER(RecordThroughPause_C, rec_set_q && pause)

endmodule
