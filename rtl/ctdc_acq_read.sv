// Record readout: header read, word reads with bank retry, lane rotator and AXI4-Stream output.
module ctdc_acq_read
  import ctdc_trig_pkg::LaneW;
  import ctdc_trig_pkg::word_t;
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumCh = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // SETTINGS
    // Only SEG_LOG2, REC and DEC shape the readout.
    // verilator lint_off UNUSEDSIGNAL
    input layout_t            layout_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic               rd_enable_i,
    input logic [NumCh-1:0]   rd_mask_i,

    // SEGMENT RING
    // verilator lint_off UNUSEDSIGNAL
    input  seg_status_t seg_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic        read_start_o,
    output logic        read_free_o,

    // HEADER RAM
    output logic     hdr_re_o,
    output seg_idx_t hdr_raddr_o,
    // The reserved bits go out as zero whatever the RAM holds.
    // verilator lint_off UNUSEDSIGNAL
    input  header_t  hdr_rdata_i,
    // verilator lint_on UNUSEDSIGNAL

    // ACQUISITION MEMORY
    output logic    mem_req_o,
    output ch_idx_t mem_ch_o,
    output addr_t   mem_addr_o,
    input  logic    mem_grant_i,
    input  word_t   mem_rdata_i,

    // RECORD STREAM
    output logic              axis_tvalid_o,
    input  logic              axis_tready_i,
    output logic [TdataW-1:0] axis_tdata_o,
    output logic [TuserW-1:0] axis_tuser_o,
    output logic              axis_tlast_o
);

  `include "ctdc_assert.svh"

  // Beats held between the rotator and the output register. A credit returns three cycles
  // after its request, so three entries keep one beat a cycle and the fourth is margin.
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoPtrW = $clog2(FifoDepth);
  localparam int unsigned FifoCntW = FifoPtrW + 1;
  localparam int unsigned BeatsW = RecWordsW;

  typedef logic [FifoPtrW-1:0] fifo_ptr_t;
  typedef logic [FifoCntW-1:0] fifo_cnt_t;
  typedef logic [NumCh-1:0] mask_t;

  // Word request position
  typedef struct packed {
    logic       active;  // words left to request
    ch_idx_t    ch;
    mask_t      rest;  // channels after ch
    rec_words_t k;  // word of the channel block
    rec_words_t last_k;  // N - 1
    slot_t      slot;
    slot_t      start;
    logic       shifted;  // off != 0, so a block reads one word more than it sends
  } req_t;

  // Granted word in the RAM stage
  typedef struct packed {
    logic    valid;
    logic    emit;  // the word completes a beat
    logic    last;  // that beat ends the packet
    ch_idx_t ch;
  } ram_tag_t;

  typedef struct packed {
    logic              last;
    ch_idx_t           ch;
    logic [TdataW-1:0] data;
  } beat_t;

  function automatic ch_idx_t lowest_ch(mask_t mask);
    ch_idx_t ch;
    ch = '0;
    for (int c = NumCh - 1; c >= 0; c--) begin
      if (mask[c]) begin
        ch = ch_idx_t'(c);
      end
    end
    return ch;
  endfunction

  function automatic mask_t without_ch(mask_t mask, ch_idx_t ch);
    return mask & ~(mask_t'(1) << ch);
  endfunction

  // PACKET START
  logic busy_q;  // from the start to the acceptance of the last beat
  logic hdr_phase_q;  // header RAM data on hdr_rdata_i
  logic start;
  logic last_accept;

  assign start = rd_enable_i && seg_i.queued && !busy_q;
  assign last_accept = axis_tvalid_o && axis_tready_i && axis_tlast_o;

  // Segment base and slot mask, fixed for the packet by the layout rule.
  addr_t seg_base_d, seg_base_q;
  slot_t slot_mask_d, slot_mask_q;

  always_comb begin
    seg_base_d  = seg_base_q;
    slot_mask_d = slot_mask_q;
    if (start) begin
      seg_base_d  = addr_t'({seg_i.read_idx, SlotW'(0)} >> (SlotW - 32'(layout_i.seg_log2)));
      slot_mask_d = slot_t'((MemWords - 1) >> (SlotW - 32'(layout_i.seg_log2)));
    end
  end

  // HEADER
  rec_words_t beats;
  header_t    header;
  mask_t      packet_mask;

  assign beats       = rec_words_t'(layout_i.rec >> LaneW);
  assign packet_mask = rd_mask_i;

  always_comb begin
    header          = hdr_rdata_i;
    header.reserved = '0;
  end

  logic [TdataW-1:0] hdr_beat;

  // DEC, like the beats, cannot change while a segment is complete or reading.
  always_comb begin
    hdr_beat                                     = '0;
    hdr_beat[HeaderW-1:0]                        = header;
    hdr_beat[HdrMaskLsb+:NumCh]                  = packet_mask;
    hdr_beat[HdrBeatsLsb+:BeatsW]                = beats;
    hdr_beat[HdrDecModeLsb+:ctdc_dec_pkg::ModeW] = layout_i.dec.mode;
    hdr_beat[HdrDecKLsb+:ctdc_dec_pkg::KW]       = layout_i.dec.k;
  end

  // WORD REQUESTS
  // The first request goes out in the header cycle, straight from the header RAM, and a
  // refused request holds its position until the bank is free.
  req_t req_d, req_q;
  req_t cur;
  logic cur_emit;
  logic cur_last_word;
  logic credit_ok;
  logic issue;
  logic grant;

  always_comb begin
    cur = req_q;
    if (hdr_phase_q) begin
      cur.active  = packet_mask != '0;
      cur.ch      = lowest_ch(packet_mask);
      cur.rest    = without_ch(packet_mask, lowest_ch(packet_mask));
      cur.k       = '0;
      cur.shifted = header.off != '0;
      cur.last_k  = header.off != '0 ? beats : beats - 1'b1;
      cur.start   = header.start & slot_mask_q;
      cur.slot    = header.start & slot_mask_q;
    end
  end

  fifo_cnt_t credit_d, credit_q;

  assign cur_emit      = !(cur.k == '0 && cur.shifted);
  assign cur_last_word = cur.k == cur.last_k;
  assign credit_ok     = !cur_emit || credit_q != '0;
  assign issue         = cur.active && credit_ok;
  assign grant         = issue && mem_grant_i;

  always_comb begin
    req_d = cur;
    if (grant) begin
      if (cur_last_word) begin
        req_d.active = cur.rest != '0;
        req_d.ch     = lowest_ch(cur.rest);
        req_d.rest   = without_ch(cur.rest, lowest_ch(cur.rest));
        req_d.k      = '0;
        req_d.slot   = cur.start;
      end else begin
        req_d.k    = cur.k + 1'b1;
        req_d.slot = (cur.slot + 1'b1) & slot_mask_q;
      end
    end
  end

  // RAM STAGE AND ROTATOR
  // Beat k takes lanes off to 31 of word k and lanes 0 to off - 1 of word k + 1, so with off
  // set a beat leaves when its second word arrives and the block's first word only loads prev_q.
  ram_tag_t ram_d, ram_q;
  lane_t off_d, off_q;
  word_t prev_q;
  logic [2*TdataW-1:0] pair;
  logic [TdataW-1:0] rotated;
  beat_t rot_beat;

  always_comb begin
    ram_d.valid = grant;
    ram_d.emit  = cur_emit;
    ram_d.last  = cur_last_word && cur.rest == '0;
    ram_d.ch    = cur.ch;
    off_d       = hdr_phase_q ? header.off : off_q;
  end

  assign pair = {mem_rdata_i, prev_q};

  always_comb begin
    if (off_q == '0) begin
      rotated = TdataW'(mem_rdata_i);
    end else begin
      rotated = TdataW'(pair >> {off_q, 3'b000});
    end
    rot_beat.last = ram_q.last;
    rot_beat.ch   = ram_q.ch;
    rot_beat.data = rotated;
  end

  // The words carry no reset: every use is gated by the reset tag.
  always_ff @(posedge clk_i) begin
    if (ram_q.valid) begin
      prev_q <= mem_rdata_i;
    end
  end

  // OUTPUT FIFO
  beat_t [FifoDepth-1:0] fifo_q;
  fifo_ptr_t wr_ptr_d, wr_ptr_q;
  fifo_ptr_t rd_ptr_d, rd_ptr_q;
  fifo_cnt_t count_d, count_q;
  logic push;
  logic pop;

  assign push = ram_q.valid && ram_q.emit;

  always_ff @(posedge clk_i) begin
    if (push) begin
      fifo_q[wr_ptr_q] <= rot_beat;
    end
  end

  // OUTPUT REGISTER
  logic out_free;
  logic hdr_load;
  logic tvalid_d, tvalid_q;
  logic [TdataW-1:0] tdata_d, tdata_q;
  logic [TuserW-1:0] tuser_d, tuser_q;
  logic tlast_d, tlast_q;

  assign out_free = !tvalid_q || axis_tready_i;
  assign hdr_load = hdr_phase_q;
  assign pop = out_free && !hdr_load && count_q != '0;

  always_comb begin
    tvalid_d = tvalid_q;
    tdata_d  = tdata_q;
    tuser_d  = tuser_q;
    tlast_d  = tlast_q;
    if (hdr_load) begin
      tvalid_d = 1'b1;
      tdata_d  = hdr_beat;
      tuser_d  = TuserW'(1);
      tlast_d  = packet_mask == '0;
    end else if (pop) begin
      tvalid_d = 1'b1;
      tdata_d  = fifo_q[rd_ptr_q].data;
      tuser_d  = {fifo_q[rd_ptr_q].ch, 1'b0};
      tlast_d  = fifo_q[rd_ptr_q].last;
    end else if (out_free) begin
      tvalid_d = 1'b0;
    end
  end

  // POINTERS AND CREDITS
  // A credit is a FIFO entry promised to a beat still in the RAM stage or in the FIFO.
  always_comb begin
    wr_ptr_d = push ? wr_ptr_q + 1'b1 : wr_ptr_q;
    rd_ptr_d = pop ? rd_ptr_q + 1'b1 : rd_ptr_q;
    count_d  = count_q + fifo_cnt_t'(push) - fifo_cnt_t'(pop);
    credit_d = credit_q - fifo_cnt_t'(grant && cur_emit) + fifo_cnt_t'(pop);
  end

  // PACKET STATE
  logic busy_d;

  assign busy_d = start || (busy_q && !last_accept);

  // FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      hdr_phase_q <= 1'b0;
      seg_base_q  <= '0;
      slot_mask_q <= '0;
      req_q       <= '0;
      ram_q       <= '0;
      off_q       <= '0;
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      count_q     <= '0;
      credit_q    <= fifo_cnt_t'(FifoDepth);
      tvalid_q    <= 1'b0;
      tdata_q     <= '0;
      tuser_q     <= '0;
      tlast_q     <= 1'b0;
    end else begin
      busy_q      <= busy_d;
      hdr_phase_q <= start;
      seg_base_q  <= seg_base_d;
      slot_mask_q <= slot_mask_d;
      req_q       <= req_d;
      ram_q       <= ram_d;
      off_q       <= off_d;
      wr_ptr_q    <= wr_ptr_d;
      rd_ptr_q    <= rd_ptr_d;
      count_q     <= count_d;
      credit_q    <= credit_d;
      tvalid_q    <= tvalid_d;
      tdata_q     <= tdata_d;
      tuser_q     <= tuser_d;
      tlast_q     <= tlast_d;
    end
  end

  // OUTPUTS
  assign read_start_o  = start;
  assign read_free_o   = last_accept;
  assign hdr_re_o      = start;
  assign hdr_raddr_o   = seg_i.read_idx;
  assign mem_req_o     = issue;
  assign mem_ch_o      = cur.ch;
  assign mem_addr_o    = seg_base_q | addr_t'(cur.slot);
  assign axis_tvalid_o = tvalid_q;
  assign axis_tdata_o  = tdata_q;
  assign axis_tuser_o  = tuser_q;
  assign axis_tlast_o  = tlast_q;

  // ASSERTIONS
`ifdef CTDC_ASSERTIONS_ON
  seg_idx_t read_seg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_seg_q <= '0;
    end else if (start) begin
      read_seg_q <= seg_i.read_idx;
    end
  end

  `CTDC_ASSERT(HeaderOfReadSegment_A, hdr_phase_q |-> hdr_rdata_i.seg == read_seg_q)
`endif

  // Stream rules
  `CTDC_ASSERT(StreamHold_A,
               axis_tvalid_o && !axis_tready_i |=> axis_tvalid_o && $stable(axis_tdata_o)
               && $stable(axis_tuser_o) && $stable(axis_tlast_o))
  `CTDC_ASSERT(StreamOnlyInPacket_A, axis_tvalid_o |-> busy_q)
  `CTDC_ASSERT(HeaderIntoFreeOutput_A, hdr_load |-> !tvalid_q && count_q == '0 && !ram_q.valid)
  `CTDC_ASSERT(HeaderBeatTwoAfterStart_A, start |=> ##1 axis_tvalid_o && axis_tuser_o[0])

  // Segment ownership
  `CTDC_ASSERT(StartWhenQueued_A, read_start_o |-> seg_i.queued && !seg_i.reading)
  `CTDC_ASSERT(ReadingWhileBusy_A, busy_q |-> seg_i.reading)
  `CTDC_ASSERT(FreeOncePerPacket_A, read_free_o |=> !busy_q)
  `CTDC_ASSERT(NoRequestWhenIdle_A, mem_req_o |-> busy_q)
  `CTDC_ASSERT(RequestInSegment_A, mem_req_o |-> (mem_addr_o & ~addr_t'(slot_mask_q)) == seg_base_q)

  // Retried requests hold
  `CTDC_ASSERT(RetryHolds_A,
               mem_req_o && !mem_grant_i |=> mem_req_o && $stable(mem_addr_o) && $stable(mem_ch_o))

  // FIFO and credits
  `CTDC_ASSERT(FifoNoOverflow_A, push && !pop |-> count_q < fifo_cnt_t'(FifoDepth))
  `CTDC_ASSERT(FifoNoUnderflow_A, pop |-> count_q != '0)
  `CTDC_ASSERT(CreditBalance_A,
               32'(credit_q) + 32'(ram_q.valid && ram_q.emit) + 32'(count_q) == FifoDepth)
  `CTDC_ASSERT(DrainedBetweenPackets_A, !busy_q |-> !ram_q.valid && count_q == '0 && !req_q.active)

  `CTDC_ASSERT_KNOWN(StreamKnown_A,
                     {axis_tvalid_o, axis_tdata_o, axis_tuser_o, axis_tlast_o, read_free_o})
  `CTDC_ASSERT_KNOWN(RequestKnown_A,
                     {mem_req_o, mem_ch_o, mem_addr_o, read_start_o, hdr_re_o, hdr_raddr_o})

  `CTDC_COVER(RefusedRequest_C, mem_req_o && !mem_grant_i)
  `CTDC_COVER(RefusedFirstRequest_C, hdr_phase_q && mem_req_o && !mem_grant_i)
  `CTDC_COVER(NoCredit_C, cur.active && !credit_ok)
  `CTDC_COVER(FifoFull_C, count_q == fifo_cnt_t'(FifoDepth))
  `CTDC_COVER(EmptyMaskPacket_C, hdr_load && packet_mask == '0)
  `CTDC_COVER(ShiftedRecord_C, hdr_phase_q && header.off != '0)
  `CTDC_COVER(StallOnLastBeat_C, axis_tvalid_o && axis_tlast_o && !axis_tready_i)
  `CTDC_COVER(StartAfterFree_C, read_free_o ##1 read_start_o)

endmodule
