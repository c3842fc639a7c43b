// Readout stream, bank slot and delay line of the acquisition controller against their own models.

// The macros match those of the shared checkers, so that this file also compiles on its own.
`ifndef CTDC_CHECK
`ifdef SYNTHESIS
`define CTDC_CHECK(name, expr) always_comb if (rst_ni) name : assert (expr);
`else
`define CTDC_CHECK(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: %s failed", `"name`");
`endif
`endif

// DELAY LINE
// With Every set, a shift register of every presented word is the reference. A proof clears it
// and follows the one word picked by pick_i instead.
module ctdc_acq_delay_checks
  import ctdc_pkg::cyc_t;
  import ctdc_trig_pkg::word_t;
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumCh = 4,
    parameter bit          Every = 1'b1
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            adc_valid_i,
    input cyc_t                            adc_cycle_i,
    input word_t        [NumCh-1:0]        adc_word_i,
    input delay_t                          delay_i,
    input logic                            delay_load_i,
    input logic                            paused_i,
    input stream_info_t                    info_o,
    input word_t        [NumCh-1:0]        word_o,
    input logic                            pick_i
);
  localparam int unsigned Depth = DelayEntries + 1;  // words older than DelayBase - 1 cycles
  localparam int unsigned SinceW = 8;

  typedef logic [SinceW-1:0] since_t;

  typedef struct packed {
    logic                     valid;
    logic                     cont;
    cyc_t                     cycle;
    word_t [NumCh-1:0]        word;
  } entry_t;

  // RUN START
  // Cycles since the first cycle whose word may pass, which is cycle 0 after reset and the cycle
  // of the load pulse after a load.
  since_t since_q;
  since_t due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
    end else if (delay_load_i) begin
      since_q <= since_t'(1);
    end else if (since_q != '1) begin
      since_q <= since_q + since_t'(1);
    end
  end

  assign due = since_t'(DelayBase) + since_t'(delay_i);

  // PRESENTED WORD
  // The predecessor is the word of the cycle before, or with paused input the newest valid word
  // before it, which held_q keeps through the cycles without one.
  logic   prev_valid_q;
  cyc_t   prev_cycle_q;
  logic   held_valid_q;
  cyc_t   held_cycle_q;
  logic   pred_valid;
  cyc_t   pred_cycle;
  entry_t presented;

  assign pred_valid = prev_valid_q || (paused_i && held_valid_q);
  assign pred_cycle = prev_valid_q ? prev_cycle_q : held_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_cycle_q <= '0;
      held_valid_q <= 1'b0;
      held_cycle_q <= '0;
    end else begin
      prev_valid_q <= adc_valid_i;
      prev_cycle_q <= adc_cycle_i;
      held_valid_q <= pred_valid && !delay_load_i;
      held_cycle_q <= pred_cycle;
    end
  end

  // The words before a load pulse lie before the run start, so they are no predecessors.
  always_comb begin
    presented.valid = adc_valid_i;
    presented.cont  = adc_valid_i && pred_valid && !delay_load_i
                      && adc_cycle_i == pred_cycle + cyc_t'(1);
    presented.cycle = adc_cycle_i;
    presented.word  = adc_word_i;
  end

  // EXPECTED OUTPUT
  logic   expect_on;
  entry_t expected;

  if (Every) begin : gen_every
    // Row i holds the word presented i + 1 cycles ago.
    entry_t history_q[Depth];

    always_ff @(posedge clk_i) begin
      history_q[0] <= presented;
      for (int unsigned i = 1; i < Depth; i++) begin
        history_q[i] <= history_q[i-1];
      end
    end

    assign expect_on = since_q >= due;
    assign expected  = history_q[DelayBase-1+32'(delay_i)];
  end else begin : gen_picked
    // The picked word is dropped by a later load, and leaves when its age reaches the delay.
    logic   tracking_q;
    since_t age_q;
    entry_t picked_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tracking_q <= 1'b0;
        age_q      <= '0;
        picked_q   <= '0;
      end else if (!tracking_q) begin
        if (pick_i) begin
          tracking_q <= 1'b1;
          age_q      <= since_t'(1);
          picked_q   <= presented;
        end
      end else begin
        tracking_q <= !delay_load_i && age_q != due;
        age_q      <= age_q + since_t'(1);
      end
    end

    assign expect_on = tracking_q && age_q == due;
    assign expected  = picked_q;
  end

  logic on_time;

  assign on_time = info_o.valid == expected.valid && info_o.cont == expected.cont
                   && (!expected.valid || (info_o.cycle == expected.cycle && word_o == expected.word));

  // Every word leaves DelayBase + DELAY cycles after it was presented, and nothing older passes.
  `CTDC_CHECK(WordOnTime_A, !expect_on || on_time)
  `CTDC_CHECK(GapBeforeStart_A, !(info_o.valid || info_o.cont) || since_q >= due)
endmodule

// BANK SLOT
// With Every set, a copy of the whole memory is the reference. A proof clears it and keeps the
// word of one channel and address only.
module ctdc_acq_mem_checks
  import ctdc_trig_pkg::word_t;
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumCh = 4,
    parameter bit          Every = 1'b1
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input mem_write_t                                write_i,
    input word_t      [NumCh-1:0]                    wdata_i,
    input logic                                      read_req_i,
    input ch_idx_t                                   read_ch_i,
    input addr_t                                     read_addr_i,
    input logic                                      read_grant_o,
    input word_t                                     rdata_o,
    input logic       [NumCh-1:0][1:0]               bank_req,
    input logic       [NumCh-1:0][1:0]               bank_we,
    input bank_addr_t [NumCh-1:0][1:0]               bank_addr,
    input ch_idx_t                                   pick_ch_i,
    input addr_t                                     pick_addr_i
);
  logic write_bank;
  logic bank_free;

  assign write_bank = write_i.addr[0];
  assign bank_free  = !(write_i.valid && write_bank == read_addr_i[0]);

  // WRITE PATH
  // Every write reaches its own bank of every channel in its cycle, and nothing else writes.
  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    for (genvar b = 0; b < 2; b++) begin : gen_bank
      logic write_here;

      assign write_here = write_i.valid && write_bank == b;

      `CTDC_CHECK(WriteInCycle_A,
                  !write_here || (bank_req[c][b] && bank_we[c][b]
                  && bank_addr[c][b] == write_i.addr[AddrW-1:1]))
      `CTDC_CHECK(WriteOnlyOwn_A, !bank_we[c][b] || write_here)
    end
  end

  // GRANT
  `CTDC_CHECK(GrantFreeBank_A, !read_grant_o || (read_req_i && bank_free))
  `CTDC_CHECK(GrantWhenFree_A, !(read_req_i && bank_free) || read_grant_o)

  // READ DATA
  logic  known;
  word_t stored;

  if (Every) begin : gen_every
    word_t            copy_q [NumCh][MemWords];
    logic  [MemWords-1:0] written_q[NumCh];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned c = 0; c < NumCh; c++) begin
          written_q[c] <= '0;
        end
      end else if (write_i.valid) begin
        for (int unsigned c = 0; c < NumCh; c++) begin
          written_q[c][write_i.addr] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (write_i.valid) begin
        for (int unsigned c = 0; c < NumCh; c++) begin
          copy_q[c][write_i.addr] <= wdata_i[c];
        end
      end
    end

    assign known  = 32'(read_ch_i) < NumCh && written_q[read_ch_i][read_addr_i];
    assign stored = copy_q[read_ch_i][read_addr_i];
  end else begin : gen_picked
    logic  written_q;
    word_t copy_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q <= 1'b0;
        copy_q    <= '0;
      end else if (write_i.valid && write_i.addr == pick_addr_i) begin
        written_q <= 1'b1;
        copy_q    <= wdata_i[pick_ch_i];
      end
    end

    assign known  = read_ch_i == pick_ch_i && read_addr_i == pick_addr_i && written_q;
    assign stored = copy_q;
  end

  // A granted read returns in the next cycle the word last written at its channel and address.
  logic  expect_q;
  word_t expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q   <= 1'b0;
      expected_q <= '0;
    end else begin
      expect_q   <= read_grant_o && known;
      expected_q <= stored;
    end
  end

  `CTDC_CHECK(ReadReturnsWord_A, !expect_q || rdata_o == expected_q)
endmodule

// READOUT STREAM
// The packet is followed from its header to its last beat. Tracker t follows the word of every
// Tracks-th grant whose pick_i[t] is set, so a proof with one tracker and a free pick covers
// every word. A proof clears AllLanes and compares only lane pick_lane_i of the word.
module ctdc_acq_read_checks
  import ctdc_trig_pkg::LaneW;
  import ctdc_trig_pkg::word_t;
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumCh    = 4,
    parameter int unsigned Tracks   = 8,
    parameter bit          AllLanes = 1'b1
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input layout_t                        layout_i,
    input logic        [     NumCh-1:0]   rd_mask_i,
    input seg_status_t                    seg_i,
    input logic                           read_start_o,
    input logic                           read_free_o,
    input header_t                        hdr_rdata_i,
    input logic                           mem_req_o,
    input ch_idx_t                        mem_ch_o,
    input addr_t                          mem_addr_o,
    input logic                           mem_grant_i,
    input word_t                          mem_rdata_i,
    input logic                           axis_tvalid_o,
    input logic                           axis_tready_i,
    input logic        [    TdataW-1:0]   axis_tdata_o,
    input logic        [    TuserW-1:0]   axis_tuser_o,
    input logic                           axis_tlast_o,
    input logic        [    Tracks-1:0]   pick_i,
    input lane_t                          pick_lane_i
);
  localparam int unsigned TurnW = Tracks > 1 ? $clog2(Tracks) : 1;

  typedef logic [NumCh-1:0] mask_t;

  function automatic ch_idx_t first_ch(mask_t mask);
    for (int unsigned c = 0; c < NumCh; c++) begin
      if (mask[c]) return ch_idx_t'(c);
    end
    return '0;
  endfunction

  function automatic mask_t above(mask_t mask, ch_idx_t ch);
    mask_t upper;
    for (int unsigned c = 0; c < NumCh; c++) begin
      upper[c] = mask[c] && c > 32'(ch);
    end
    return upper;
  endfunction

  // PACKET
  // Base and slot mask come from the start cycle, the channel mask, lane offset and start slot
  // from the header cycle that follows it.
  logic       head_q;  // header RAM data on hdr_rdata_i
  logic       packet_q;  // from the header cycle to the acceptance of the last beat
  addr_t      base_q;
  slot_t      slots_q;
  rec_words_t beats_q;
  ctdc_dec_pkg::dec_t dec_q;
  mask_t      mask_q;
  lane_t      off_q;
  slot_t      first_q;
  header_t    header_q;

  mask_t      mask;
  lane_t      off;
  slot_t      first;

  assign mask  = head_q ? rd_mask_i : mask_q;
  assign off   = head_q ? hdr_rdata_i.off : off_q;
  assign first = head_q ? hdr_rdata_i.start : first_q;

  // GRANTS
  // Words k = 0 to N - 1 of each channel of the mask in ascending order, each granted once.
  logic       grant;
  logic       word_left_q;
  ch_idx_t    grant_ch_q;
  mask_t      grant_rest_q;
  rec_words_t grant_k_q;
  logic       word_left;
  ch_idx_t    grant_ch;
  mask_t      grant_rest;
  rec_words_t grant_k;
  rec_words_t last_k;
  addr_t      grant_addr;

  assign grant      = mem_req_o && mem_grant_i;
  assign word_left  = head_q ? mask != '0 : word_left_q;
  assign grant_ch   = head_q ? first_ch(mask) : grant_ch_q;
  assign grant_rest = head_q ? above(mask, first_ch(mask)) : grant_rest_q;
  assign grant_k    = head_q ? '0 : grant_k_q;
  assign last_k     = off != '0 ? beats_q : beats_q - rec_words_t'(1);
  assign grant_addr = base_q + addr_t'((first + slot_t'(grant_k)) & slots_q);

  `CTDC_CHECK(GrantInOrder_A,
              !grant || ((head_q || packet_q) && word_left && mem_ch_o == grant_ch
              && mem_addr_o == grant_addr))

  // BEATS
  // The header beat, then REC / 32 beats of each channel of the mask, TLAST on the last one.
  logic       beat;
  logic       header_left_q;
  ch_idx_t    beat_ch_q;
  mask_t      beat_rest_q;
  rec_words_t beat_k_q;
  logic       beat_last;
  logic [TdataW-1:0] header_beat;

  assign beat      = axis_tvalid_o && axis_tready_i;
  assign beat_last = header_left_q ? mask_q == '0
                                   : beat_k_q == beats_q - rec_words_t'(1) && beat_rest_q == '0;

  always_comb begin
    header_beat                      = '0;
    header_beat[HeaderW-1:0]         = header_q;
    header_beat[HdrMaskLsb+:NumCh]   = mask_q;
    header_beat[HdrBeatsLsb+:RecWordsW] = beats_q;
    header_beat[HdrDecModeLsb+:ctdc_dec_pkg::ModeW] = dec_q.mode;
    header_beat[HdrDecKLsb+:ctdc_dec_pkg::KW] = dec_q.k;
  end

  `CTDC_CHECK(BeatInPacket_A, !axis_tvalid_o || packet_q)
  `CTDC_CHECK(HeaderBeat_A,
              !(beat && header_left_q) || (axis_tuser_o == TuserW'(1)
              && axis_tdata_o == header_beat))
  `CTDC_CHECK(DataBeatChannel_A,
              !(beat && !header_left_q) || axis_tuser_o == {beat_ch_q, 1'b0})
  `CTDC_CHECK(LastBeat_A, !beat || axis_tlast_o == beat_last)
  `CTDC_CHECK(FreeOnLastBeat_A, read_free_o == (beat && beat_last))
  `CTDC_CHECK(StartWhenIdle_A, !read_start_o || !(head_q || packet_q))

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= 1'b0;
      packet_q      <= 1'b0;
      base_q        <= '0;
      slots_q       <= '0;
      beats_q       <= '0;
      dec_q         <= '0;
      mask_q        <= '0;
      off_q         <= '0;
      first_q       <= '0;
      header_q      <= '0;
      word_left_q   <= 1'b0;
      grant_ch_q    <= '0;
      grant_rest_q  <= '0;
      grant_k_q     <= '0;
      header_left_q <= 1'b0;
      beat_ch_q     <= '0;
      beat_rest_q   <= '0;
      beat_k_q      <= '0;
    end else begin
      head_q <= read_start_o;

      if (read_start_o) begin
        slots_q <= slot_t'((1 << layout_i.seg_log2) - 1);
        base_q  <= addr_t'(addr_t'(seg_i.read_idx) << layout_i.seg_log2);
        beats_q <= rec_words_t'(layout_i.rec >> LaneW);
        dec_q   <= layout_i.dec;
      end

      if (head_q) begin
        packet_q                 <= 1'b1;
        mask_q                   <= rd_mask_i;
        off_q                    <= hdr_rdata_i.off;
        first_q                  <= hdr_rdata_i.start;
        header_q                 <= hdr_rdata_i;
        header_q.reserved        <= '0;
        header_left_q            <= 1'b1;
        beat_ch_q                <= first_ch(rd_mask_i);
        beat_rest_q              <= above(rd_mask_i, first_ch(rd_mask_i));
        beat_k_q                 <= '0;
      end else if (beat) begin
        if (beat_last) begin
          packet_q <= 1'b0;
        end
        if (header_left_q) begin
          header_left_q <= 1'b0;
        end else if (beat_k_q == beats_q - rec_words_t'(1)) begin
          beat_ch_q   <= first_ch(beat_rest_q);
          beat_rest_q <= above(beat_rest_q, first_ch(beat_rest_q));
          beat_k_q    <= '0;
        end else begin
          beat_k_q <= beat_k_q + rec_words_t'(1);
        end
      end

      word_left_q  <= word_left;
      grant_ch_q   <= grant_ch;
      grant_rest_q <= grant_rest;
      grant_k_q    <= grant_k;
      if (grant) begin
        if (grant_k == last_k) begin
          word_left_q  <= grant_rest != '0;
          grant_ch_q   <= first_ch(grant_rest);
          grant_rest_q <= above(grant_rest, first_ch(grant_rest));
          grant_k_q    <= '0;
        end else begin
          grant_k_q <= grant_k + rec_words_t'(1);
        end
      end
    end
  end

  // TRACKED WORDS
  // Beat k of a channel holds lanes off to 31 of word k in its low lanes and lanes 0 to off - 1
  // of word k + 1 in its high lanes.
  logic [TurnW-1:0] turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else if (grant) begin
      turn_q <= (32'(turn_q) == Tracks - 1) ? '0 : turn_q + TurnW'(1);
    end
  end

  logic [TdataW-1:0] low_lanes;

  assign low_lanes = {TdataW{1'b1}} >> {off_q, 3'b000};

  for (genvar t = 0; t < Tracks; t++) begin : gen_track
    logic       tracking_q;
    logic       read_q;  // the word has come back from the RAM
    ch_idx_t    ch_q;
    rec_words_t k_q;
    word_t      word_q;
    logic       turn;
    logic       low_beat;
    logic       high_beat;
    logic       done;
    logic       data_ok;

    assign turn      = Tracks == 1 || 32'(turn_q) == t;
    assign low_beat  = beat && !header_left_q && beat_ch_q == ch_q && beat_k_q == k_q;
    assign high_beat = beat && !header_left_q && off_q != '0 && beat_ch_q == ch_q
                       && beat_k_q + rec_words_t'(1) == k_q;
    assign done      = off_q == '0 || k_q != beats_q ? low_beat : high_beat;

    // Lane w of the word lands in lane w - off of the low beat, or of the high beat for w < off.
    always_comb begin
      data_ok = read_q;
      if (AllLanes) begin
        if (low_beat) begin
          data_ok &= ((axis_tdata_o ^ (TdataW'(word_q) >> {off_q, 3'b000})) & low_lanes) == '0;
        end
        if (high_beat) begin
          data_ok &= ((axis_tdata_o ^ (TdataW'(word_q) << {~off_q + lane_t'(1), 3'b000}))
                      & ~low_lanes) == '0;
        end
      end else if (low_beat && pick_lane_i >= off_q || high_beat && pick_lane_i < off_q) begin
        data_ok &= axis_tdata_o[{pick_lane_i - off_q, 3'b000}+:8] == word_q[pick_lane_i];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tracking_q <= 1'b0;
        read_q     <= 1'b0;
        ch_q       <= '0;
        k_q        <= '0;
        word_q     <= '0;
      end else if (!tracking_q) begin
        if (grant && turn && pick_i[t]) begin
          tracking_q <= 1'b1;
          read_q     <= 1'b0;
          ch_q       <= grant_ch;
          k_q        <= grant_k;
        end
      end else begin
        if (!read_q) begin
          read_q <= 1'b1;
          word_q <= mem_rdata_i;
        end
        if (done || (beat && beat_last)) begin
          tracking_q <= 1'b0;
        end
      end
    end

    `CTDC_CHECK(TrackedWord_A, !(tracking_q && (low_beat || high_beat)) || data_ok)
    if (Tracks > 1) begin : gen_free
      `CTDC_CHECK(TrackerFree_A, !(grant && turn) || !tracking_q)
    end
  end
endmodule

// BINDINGS
// The proofs instantiate the checkers with one picked item, so the bindings are for simulation.
`ifndef SYNTHESIS
bind ctdc_acq_delay ctdc_acq_delay_checks #(
    .NumCh(NumCh),
    .Every(1'b1)
) u_delay_checks (
    .pick_i(1'b0),
    .*
);
bind ctdc_acq_mem ctdc_acq_mem_checks #(
    .NumCh(NumCh),
    .Every(1'b1)
) u_mem_checks (
    .pick_ch_i  ('0),
    .pick_addr_i('0),
    .*
);
bind ctdc_acq_read ctdc_acq_read_checks #(
    .NumCh (NumCh),
    .Tracks  (32),
    .AllLanes(1'b1)
) u_read_checks (
    .pick_i     ('1),
    .pick_lane_i('0),
    .*
);
`endif
