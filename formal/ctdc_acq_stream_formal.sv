// Readout stream against its checker, following one granted word picked freely.
module ctdc_acq_stream_formal
  import ctdc_trig_pkg::Lanes;
  import ctdc_trig_pkg::LaneW;
  import ctdc_trig_pkg::word_t;
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumCh = 2
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input layout_t                 layout_i,
    input logic                    rd_enable_i,
    input logic        [NumCh-1:0] rd_mask_i,
    input seg_status_t             seg_i,
    input header_t                 hdr_rdata_i,
    input logic                    mem_grant_i,
    input word_t                   mem_rdata_i,
    input logic                    axis_tready_i,
    input logic                    pick_i,
    input lane_t                   pick_lane_i
);
  logic              read_start;
  logic              read_free;
  logic              hdr_re;
  seg_idx_t          hdr_raddr;
  logic              mem_req;
  ch_idx_t           mem_ch;
  addr_t             mem_addr;
  logic              tvalid;
  logic [TdataW-1:0] tdata;
  logic [TuserW-1:0] tuser;
  logic              tlast;

  ctdc_acq_read #(
      .NumCh(NumCh)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .layout_i     (layout_i),
      .rd_enable_i  (rd_enable_i),
      .rd_mask_i    (rd_mask_i),
      .seg_i        (seg_i),
      .read_start_o (read_start),
      .read_free_o  (read_free),
      .hdr_re_o     (hdr_re),
      .hdr_raddr_o  (hdr_raddr),
      .hdr_rdata_i  (hdr_rdata_i),
      .mem_req_o    (mem_req),
      .mem_ch_o     (mem_ch),
      .mem_addr_o   (mem_addr),
      .mem_grant_i  (mem_grant_i),
      .mem_rdata_i  (mem_rdata_i),
      .axis_tvalid_o(tvalid),
      .axis_tready_i(axis_tready_i),
      .axis_tdata_o (tdata),
      .axis_tuser_o (tuser),
      .axis_tlast_o (tlast)
  );

  ctdc_acq_read_checks #(
      .NumCh   (NumCh),
      .Tracks  (1),
      .AllLanes(1'b0)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .layout_i     (layout_i),
      .rd_mask_i    (rd_mask_i),
      .seg_i        (seg_i),
      .read_start_o (read_start),
      .read_free_o  (read_free),
      .hdr_rdata_i  (hdr_rdata_i),
      .mem_req_o    (mem_req),
      .mem_ch_o     (mem_ch),
      .mem_addr_o   (mem_addr),
      .mem_grant_i  (mem_grant_i),
      .mem_rdata_i  (mem_rdata_i),
      .axis_tvalid_o(tvalid),
      .axis_tready_i(axis_tready_i),
      .axis_tdata_o (tdata),
      .axis_tuser_o (tuser),
      .axis_tlast_o (tlast),
      .pick_i       (pick_i),
      .pick_lane_i  (pick_lane_i)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // CONTRACT
  // A consistent layout, held from the start of a packet to its last beat. Header, grants, read
  // data, mask and TREADY are free.
  layout_t layout_q;
  logic    held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (read_start || read_free) begin
      held_q <= read_start;
    end
  end

  lane_t pick_lane_q;

  always_ff @(posedge clk_i) begin
    layout_q    <= layout_i;
    pick_lane_q <= pick_lane_i;
  end

  always_comb begin
    if (rst_ni) begin
      assume (layout_i.seg_log2 >= SegLog2Min && layout_i.seg_log2 <= SegLog2Max);
      assume (layout_i.rec[LaneW-1:0] == '0);
      assume (layout_i.rec >= len_t'(Lanes));
      assume (32'(layout_i.rec) <= ((1 << layout_i.seg_log2) - 1) * Lanes);
      assume (pick_lane_i == pick_lane_q);
      if (held_q) begin
        assume (layout_i == layout_q);
      end
    end
  end

  // INDUCTION SUPPORT
  // Beats and words are numbered in packet order, beats from the first data beat and words from
  // the first word granted. The RAM stage and the previous word get shadow tags of their word.
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned IndexW = 12;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [NumCh-1:0] mask_t;

  // Start of the channel's block when each channel of the mask takes size entries
  function automatic index_t block_start(mask_t mask, ch_idx_t ch, index_t size);
    block_start = '0;
    for (int unsigned c = 0; c < NumCh; c++) begin
      if (mask[c] && c < 32'(ch)) block_start += size;
    end
  endfunction

  function automatic mask_t above(mask_t mask, ch_idx_t ch);
    for (int unsigned c = 0; c < NumCh; c++) begin
      above[c] = mask[c] && c > 32'(ch);
    end
  endfunction

  function automatic logic in_mask(mask_t mask, ch_idx_t ch);
    in_mask = 1'b0;
    for (int unsigned c = 0; c < NumCh; c++) begin
      if (mask[c] && c == 32'(ch)) in_mask = 1'b1;
    end
  endfunction

  mask_t      mask;
  index_t     beats;
  index_t     words;  // words granted per channel
  logic       shifted;
  index_t     total;  // data beats of the packet
  index_t     accepted;  // beat index of the next data beat on the port
  index_t     granted;  // word index of the next grant
  index_t     emitted;  // beat index of the next beat a grant completes
  logic       out_data;
  index_t     in_flight;
  logic       ram_emit;

  assign mask     = u_check.mask_q;
  assign beats    = index_t'(u_check.beats_q);
  assign shifted  = u_check.off_q != '0;
  assign words    = beats + index_t'(shifted);
  assign total    = block_start(mask, ch_idx_t'(NumCh - 1), beats) + (mask[NumCh-1] ? beats : '0);
  assign accepted = u_check.header_left_q ? '0
                    : block_start(mask, u_check.beat_ch_q, beats) + index_t'(u_check.beat_k_q);
  assign granted  = u_check.word_left_q
                    ? block_start(mask, u_check.grant_ch_q, words) + index_t'(u_check.grant_k_q)
                    : block_start(mask, ch_idx_t'(NumCh - 1), words) + (mask[NumCh-1] ? words : '0);
  assign emitted  = !u_check.word_left_q ? total
                    : block_start(mask, u_check.grant_ch_q, beats)
                      + ((shifted && u_check.grant_k_q != '0) ? index_t'(u_check.grant_k_q) - 1'b1
                                                              : index_t'(u_check.grant_k_q));
  assign out_data  = u_dut.tvalid_q && !u_check.header_left_q;
  assign ram_emit  = u_dut.ram_q.valid && u_dut.ram_q.emit;
  assign in_flight = index_t'(out_data) + index_t'(u_dut.count_q) + index_t'(ram_emit);

  // Shadow tags
  ch_idx_t    ram_ch_q;
  rec_words_t ram_k_q;
  ch_idx_t    prev_ch_q;
  rec_words_t prev_k_q;
  ch_idx_t    [FifoDepth-1:0] entry_ch_q;
  rec_words_t [FifoDepth-1:0] entry_k_q;  // beat k of the channel

  always_ff @(posedge clk_i) begin
    if (u_dut.grant) begin
      ram_ch_q <= u_check.grant_ch;
      ram_k_q  <= u_check.grant_k;
    end
    if (u_dut.ram_q.valid) begin
      prev_ch_q <= ram_ch_q;
      prev_k_q  <= ram_k_q;
    end
    if (u_dut.push) begin
      entry_ch_q[u_dut.wr_ptr_q] <= ram_ch_q;
      entry_k_q[u_dut.wr_ptr_q]  <= shifted ? ram_k_q - 1'b1 : ram_k_q;
    end
  end

  // Tracked word
  logic       tracking;
  logic       word_read;
  ch_idx_t    track_ch;
  rec_words_t track_k;
  word_t      track_word;
  index_t     low_index;
  logic       low_used;
  index_t     high_index;
  logic       high_used;
  logic [TdataW-1:0] low_lanes;

  assign tracking   = u_check.gen_track[0].tracking_q;
  assign word_read  = u_check.gen_track[0].read_q;
  assign track_ch   = u_check.gen_track[0].ch_q;
  assign track_k    = u_check.gen_track[0].k_q;
  assign track_word = u_check.gen_track[0].word_q;
  assign low_index  = block_start(mask, track_ch, beats) + index_t'(track_k);
  assign low_used   = index_t'(track_k) < beats;
  assign high_index = low_index - 1'b1;
  assign high_used  = shifted && track_k != '0;
  assign low_lanes  = u_check.low_lanes;

  function automatic logic beat_ok(logic [TdataW-1:0] data, index_t index);
    beat_ok = 1'b1;
    if (tracking && word_read
        && (low_used && index == low_index && pick_lane_i >= u_check.off_q
            || high_used && index == high_index && pick_lane_i < u_check.off_q)) begin
      beat_ok = data[{pick_lane_i - u_check.off_q, 3'b000}+:8] == track_word[pick_lane_i];
    end
  endfunction

  always_comb begin
    if (rst_ni) begin
      // Packet state
      assert (u_dut.hdr_phase_q == u_check.head_q);
      assert (u_dut.busy_q == (u_check.head_q || u_check.packet_q));
      assert (held_q == u_dut.busy_q);
      assert (!(u_check.head_q && u_check.packet_q));
      assert (u_dut.seg_base_q == u_check.base_q);
      assert (u_dut.slot_mask_q == u_check.slots_q);
      assert (u_dut.off_q == u_check.off_q);
      assert (!held_q || rec_words_t'(layout_q.rec >> LaneW) == u_check.beats_q);
      assert (!held_q || layout_q.dec == u_check.dec_q);
      if (held_q) begin
        assert (u_check.beats_q != '0 && 32'(u_check.beats_q) <= 32'(u_check.slots_q));
        assert (u_check.slots_q >= slot_t'(7) && ((u_check.slots_q + 1'b1) & u_check.slots_q) == '0);
        assert ((u_check.base_q & addr_t'(u_check.slots_q)) == '0);
      end
      assert (32'(u_dut.count_q) <= FifoDepth);
      assert (u_dut.wr_ptr_q == u_dut.rd_ptr_q + 2'(u_dut.count_q));
      assert (32'(u_dut.credit_q) + 32'(ram_emit) + 32'(u_dut.count_q) == FifoDepth);
      if (!u_dut.busy_q) begin
        assert (!u_dut.ram_q.valid && u_dut.count_q == '0 && !u_dut.req_q.active);
        assert (!u_dut.tvalid_q);
      end
      TrackInPacket_A: assert (!tracking || u_check.packet_q);
      if (u_check.head_q) begin
        assert (!u_dut.ram_q.valid && u_dut.count_q == '0 && !u_dut.tvalid_q);
      end

      if (u_check.packet_q) begin
        // Requests
        assert (u_dut.req_q.active == u_check.word_left_q);
        if (u_check.word_left_q) begin
          assert (u_dut.req_q.ch == u_check.grant_ch_q);
          assert (u_dut.req_q.rest == u_check.grant_rest_q);
          assert (u_dut.req_q.k == u_check.grant_k_q);
          assert (u_dut.req_q.last_k == u_check.last_k);
          assert (u_dut.req_q.shifted == shifted);
          assert (u_dut.req_q.start == (u_check.first_q & u_check.slots_q));
          assert (u_dut.req_q.slot
                  == ((u_check.first_q + slot_t'(u_check.grant_k_q)) & u_check.slots_q));
          assert (u_check.grant_k_q <= u_check.last_k);
          assert (in_mask(mask, u_check.grant_ch_q));
          assert (u_check.grant_rest_q == above(mask, u_check.grant_ch_q));
        end

        // Beats on their way
        assert (emitted == accepted + in_flight);
        assert (u_check.header_left_q || accepted < total);
        if (!u_check.header_left_q) begin
          assert (in_mask(mask, u_check.beat_ch_q));
          assert (u_check.beat_rest_q == above(mask, u_check.beat_ch_q));
          assert (u_check.beat_k_q < u_check.beats_q);
        end
        if (u_check.header_left_q) begin
          assert (u_check.beat_k_q == '0);
          assert (u_check.beat_rest_q == above(mask, u_check.beat_ch_q));
          assert (mask == '0 || in_mask(mask, u_check.beat_ch_q));
          assert (block_start(mask, u_check.beat_ch_q, index_t'(1)) == '0);
          assert (u_dut.tvalid_q && u_dut.tuser_q == TuserW'(1));
          assert (u_dut.tdata_q == u_check.header_beat);
          assert (u_dut.tlast_q == (mask == '0));
        end else if (u_dut.tvalid_q) begin
          assert (u_dut.tuser_q == {u_check.beat_ch_q, 1'b0});
          assert (u_dut.tlast_q == u_check.beat_last);
          TrackOut_A: assert (beat_ok(u_dut.tdata_q, accepted));
        end
        if (u_dut.ram_q.valid) begin
          assert (block_start(mask, ram_ch_q, words) + index_t'(ram_k_q) + 1'b1 == granted);
          assert (in_mask(mask, ram_ch_q));
          assert (u_dut.ram_q.ch == ram_ch_q);
          assert (ram_k_q <= u_check.last_k);
          assert (u_dut.ram_q.emit == !(shifted && ram_k_q == '0));
          assert (u_dut.ram_q.last
                  == (ram_k_q == u_check.last_k && above(mask, ram_ch_q) == '0));
          if (shifted && ram_k_q != '0) begin
            assert (prev_ch_q == ram_ch_q && prev_k_q + 1'b1 == ram_k_q);
          end
        end else if (shifted && u_check.word_left_q && u_check.grant_k_q != '0) begin
          assert (prev_ch_q == u_check.grant_ch_q && prev_k_q + 1'b1 == u_check.grant_k_q);
        end

        // Tracked word
        if (tracking) begin
          TrackChannel_A: assert (in_mask(mask, track_ch) && track_k <= u_check.last_k);
          TrackGranted_A: assert (block_start(mask, track_ch, words) + index_t'(track_k) < granted);
          TrackAhead_A: assert (low_used ? low_index >= accepted : high_index >= accepted);
          if (!word_read) begin
            TrackRam_A: assert (u_dut.ram_q.valid && ram_ch_q == track_ch && ram_k_q == track_k);
          end else begin
            TrackPast_A: assert (!(u_dut.ram_q.valid && ram_ch_q == track_ch && ram_k_q == track_k));
          end
          if (word_read && prev_ch_q == track_ch && prev_k_q == track_k) begin
            TrackPrev_A: assert (u_dut.prev_q[pick_lane_i] == track_word[pick_lane_i]);
          end
        end
      end
    end
  end

  for (genvar j = 0; j < FifoDepth; j++) begin : gen_entry
    logic [1:0] slot;
    index_t     index;

    assign slot  = u_dut.rd_ptr_q + 2'(j);
    assign index = accepted + index_t'(out_data) + index_t'(j);

    always_comb begin
      if (rst_ni && u_check.packet_q && 32'(u_dut.count_q) > j) begin
        assert (in_mask(mask, entry_ch_q[slot]) && entry_k_q[slot] < u_check.beats_q);
        assert (block_start(mask, entry_ch_q[slot], beats) + index_t'(entry_k_q[slot]) == index);
        assert (u_dut.fifo_q[slot].ch == entry_ch_q[slot]);
        assert (u_dut.fifo_q[slot].last
                == (entry_k_q[slot] == u_check.beats_q - 1'b1 && above(mask, entry_ch_q[slot]) == '0));
        TrackEntry_A: assert (beat_ok(u_dut.fifo_q[slot].data, index));
      end
    end
  end
endmodule
