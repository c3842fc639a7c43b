// Port-level scoreboard of the acquisition-memory controller.
module ctdc_acq_scoreboard
  import ctdc_acq_ref_pkg::*;
#(
    parameter int unsigned NumCh  = 4,
    parameter int unsigned NumTdc = 8
) (
    input logic   clk_i,
    input logic   rst_ni,
    input longint cycle_i, // cycle ending at this edge

    // INPUTS
    input logic                                       adc_valid_i,
    input logic                [              47:0]   adc_cycle_i,
    input ctdc_trig_pkg::word_t [NumCh-1:0]           adc_word_i,
    input ctdc_pkg::tp_lane_t  [NumTdc-1:0]           tp_i,
    input ctdc_trig_pkg::trig_rec_t                   trig_i,

    // STREAM
    input logic              tvalid_i,
    input logic              tready_i,
    input logic [TdataW-1:0] tdata_i,
    input logic [TuserW-1:0] tuser_i,
    input logic              tlast_i,

    // APB
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [11:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [ 3:0] pstrb_i,
    input logic [31:0] prdata_i,
    input logic        pready_i,
    input logic        pslverr_i,
    input logic        irq_i
);

  timeunit 1fs; timeprecision 1fs;

  acq_model        model;
  int unsigned     errors = 0;
  longint unsigned responses = 0;  // APB answers compared
  longint unsigned records = 0;  // packets compared beat for beat
  longint unsigned beats = 0;
  longint unsigned resets = 0;
  bit              check_irq = 1'b1;
  bit              pattern_check = 1'b1;  // presented samples must follow the pattern
  bit              first_edge = 1'b1;
  bit              verbose = 1'b0;

  // Dump for the NumPy check
  int              dump_fd = 0;

  // Packet in flight
  bit              in_pkt = 1'b0;
  bit              pkt_bad;  // no record was queued for it
  beat_t           pkt_beats[$];
  int unsigned     pkt_index;
  rec_t            pkt_rec;
  logic [MaxCh-1:0] pkt_mask;
  longint          pkt_header;
  longint          pkt_last_accept;
  bit              pkt_ready_high;  // TREADY high in every cycle of the packet
  int unsigned     pkt_idle[$];  // idle cycles before each beat after the first
  int              pkt_kind[$];  // after the header, between blocks or inside a block

  // AXI4-Stream hold
  bit              hold_q = 1'b0;
  logic [TdataW-1:0] hold_data_q;
  logic [TuserW-1:0] hold_user_q;
  logic            hold_last_q;

  // Header deadline
  longint          rd_on = -1000;
  bit              rd_prev = 1'b0;
  longint          late_reported = -1;  // close cycle of the record last reported late

  // Readout figures, for packets with TREADY high throughout
  localparam int KindWithin = 0;
  localparam int KindBlock = 1;
  localparam int KindHeader = 2;
  localparam int Bins = 8;  // idle cycles counted apart, the last bin for more
  longint unsigned stat_packets = 0;
  longint unsigned stat_stopped = 0;  // packets sent with no word written
  longint unsigned stat_idle[3][Bins];  // idle cycles by kind
  int unsigned     stat_max[3];
  int unsigned     stat_total_max = 0;  // idle cycles of one packet
  int unsigned     stat_bound_min = 0;  // bound of that packet
  longint unsigned stat_moves = 0;  // bank alternation breaks inside the packets
  longint unsigned stat_paused = 0;  // packets read with DEC.K above 0
  longint unsigned stat_paused_near = 0;  // of those, packets within one cycle of the bound

  initial begin
    model = new(NumCh, NumTdc);
    stats_clear();
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR %m cycle %0d: %s", cycle_i, msg);
  endfunction

  function automatic void stats_clear();
    stat_packets = 0;
    stat_stopped = 0;
    for (int kind = 0; kind < 3; kind++) begin
      stat_max[kind] = 0;
      for (int i = 0; i < Bins; i++) stat_idle[kind][i] = 0;
    end
    stat_total_max = 0;
    stat_bound_min = 0;
    stat_moves = 0;
    stat_paused = 0;
    stat_paused_near = 0;
  endfunction

  function automatic string histogram(int kind);
    string text;
    text = "";
    for (int i = 0; i <= int'(stat_max[kind]) && i < Bins; i++) begin
      text = {text, $sformatf(" %0d:%0d", i, stat_idle[kind][i])};
    end
    return text;
  endfunction

  function automatic string stats_text();
    return $sformatf(
        "%0d packets with TREADY high (%0d with no word written, %0d with paused input, %0d of them within a cycle of the bound); idle cycles:packets after the header%s, between blocks%s, inside blocks%s; at most %0d in one packet (bound %0d); %0d bank alternation breaks",
        stat_packets, stat_stopped, stat_paused, stat_paused_near, histogram(KindHeader),
        histogram(KindBlock), histogram(KindWithin), stat_total_max, stat_bound_min, stat_moves);
  endfunction

  // RESET
  always @(negedge rst_ni) begin
    model.reset();
    in_pkt = 1'b0;
    hold_q = 1'b0;
    rd_on = -1000;
    rd_prev = 1'b0;
    late_reported = -1;
    resets++;
    if (dump_fd != 0) $fwrite(dump_fd, "r %0d\n", cycle_i);
  end

  function automatic void check_reset_outputs();
    if (tvalid_i !== 1'b0 || tdata_i !== '0 || tuser_i !== '0 || tlast_i !== 1'b0) begin
      fail("stream outputs set in reset");
    end
    if (pready_i !== 1'b0 || pslverr_i !== 1'b0 || prdata_i !== '0) fail("APB outputs set in reset");
    if (irq_i !== 1'b0) fail("irq_o set in reset");
  endfunction

  // PACKET END
  // With TREADY high throughout, the idle cycles of a packet are bounded in all, and with no
  // word written they are exact: 1 or 2 after the header and 0 or 1 between blocks, for off 0
  // or not.
  // With paused input two refused reads are as far apart as two writes. The bound takes the
  // smaller of D and the fewest cycles between two writes of the packet, so a test that pauses
  // for less than D - 1 cycles is still bounded. With two adjacent writes it falls back to the
  // bound of a writer that writes in every cycle.
  function automatic int unsigned paused_bound(longint e, int unsigned channels,
                                               int unsigned moves, output longint spacing);
    longint      apart;
    int unsigned requests;
    int unsigned extra;
    apart = longint'(1) << model.dec_k;
    spacing = model.write_spacing(pkt_header - 4, e);
    if (spacing != 0 && spacing < apart) apart = spacing;
    if (apart < 2) return 3 + 2 * (channels - 1) + moves;
    extra = (pkt_rec.off != 0) ? 1 : 0;
    requests = channels * (pkt_rec.beats + extra);
    return 1 + channels * extra + int'((longint'(requests) + apart - 2) / (apart - 1));
  endfunction

  function automatic void packet_done(longint e);
    int unsigned total;
    int unsigned channels;
    int unsigned moves;
    int unsigned bound;
    int unsigned want;
    longint      spacing;
    bit          stopped;
    string       text;
    records++;
    if (!pkt_ready_high) return;
    total = 0;
    text = "";
    foreach (pkt_idle[i]) begin
      total += pkt_idle[i];
      text = {text, $sformatf(" %0d", pkt_idle[i])};
    end
    channels = $countones(pkt_mask);
    moves = model.phase_moves(pkt_header - 4, e);
    stopped = !model.writes_within(pkt_header - 4, e);
    spacing = 0;
    if (channels == 0) bound = 0;
    else if (model.dec_k != 0) bound = paused_bound(e, channels, moves, spacing);
    else bound = 3 + 2 * (channels - 1) + moves;
    if (model.dec_k != 0) begin
      stat_paused++;
      if (channels != 0 && total + 1 >= bound) stat_paused_near++;
    end
    stat_packets++;
    if (stopped) stat_stopped++;
    stat_moves += moves;
    if (total > stat_total_max) begin
      stat_total_max = total;
      stat_bound_min = bound;
    end
    foreach (pkt_idle[i]) begin
      stat_idle[pkt_kind[i]][(pkt_idle[i] < Bins) ? pkt_idle[i] : Bins - 1]++;
      if (pkt_idle[i] > stat_max[pkt_kind[i]]) stat_max[pkt_kind[i]] = pkt_idle[i];
    end
    if (total > bound && model.dec_k != 0) begin
      fail($sformatf(
           "packet seq %0d from cycle %0d, %0d channels, off %0d, DEC.K %0d, writes %0d apart: %0d idle cycles, at most %0d",
           pkt_rec.seq, pkt_header, channels, pkt_rec.off, model.dec_k, spacing, total, bound));
    end else if (total > bound) begin
      fail($sformatf(
           "packet seq %0d from cycle %0d, %0d channels: %0d idle cycles, at most %0d with %0d bank alternation breaks",
           pkt_rec.seq, pkt_header, channels, total, bound, moves));
    end
    if (stopped) begin
      foreach (pkt_idle[i]) begin
        case (pkt_kind[i])
          KindHeader: want = (pkt_rec.off == 0) ? 1 : 2;
          KindBlock: want = (pkt_rec.off == 0) ? 0 : 1;
          default: want = 0;
        endcase
        if (pkt_idle[i] != want) begin
          fail($sformatf(
               "packet seq %0d from cycle %0d, off %0d, writer stopped: %0d idle cycles before beat %0d, expected %0d",
               pkt_rec.seq, pkt_header, pkt_rec.off, pkt_idle[i], i + 1, want));
          break;
        end
      end
    end
    if (verbose || total > bound) begin
      $display("[%0d] packet seq %0d header %0d off %0d mask %b%s, idle before beats:%s; breaks at:%s",
               e, pkt_rec.seq, pkt_header, pkt_rec.off, pkt_mask, stopped ? " no writes" : "",
               text, model.phase_text(pkt_header - 100, e + 100));
    end
  endfunction

  // STREAM OF CYCLE e
  function automatic void check_stream(longint e, output bit last_now);
    beat_t       seen;
    beat_t       want;
    longint      deadline;
    last_now = 1'b0;

    if ($isunknown(tvalid_i)) begin
      fail("TVALID unknown");
      return;
    end
    if (hold_q) begin
      if (tvalid_i !== 1'b1) fail("TVALID fell while TREADY was low");
      else if (tdata_i !== hold_data_q || tuser_i !== hold_user_q || tlast_i !== hold_last_q) begin
        fail("TDATA, TUSER or TLAST changed while TREADY was low");
      end
    end
    if (tvalid_i && $isunknown({tdata_i, tuser_i, tlast_i})) fail("beat with unknown bits");
    if ($isunknown(tready_i)) fail("TREADY unknown");

    // Header deadline
    if (model.rd_enable && !rd_prev) rd_on = e;
    rd_prev = model.rd_enable;
    if (!in_pkt && !tvalid_i && model.rd_enable && model.complete() != 0) begin
      deadline = model.seg_rec[model.head].closed + HeaderLag;
      if (model.last_free + HeaderLag > deadline) deadline = model.last_free + HeaderLag;
      if (rd_on + HeaderLag > deadline) deadline = rd_on + HeaderLag;
      if (e > deadline && late_reported != model.seg_rec[model.head].closed) begin
        late_reported = model.seg_rec[model.head].closed;
        fail($sformatf("no header by cycle %0d for the record closed in cycle %0d",
                       deadline, model.seg_rec[model.head].closed));
      end
    end

    if (tvalid_i === 1'b1) begin
      seen.data = tdata_i;
      seen.user = tuser_i;
      seen.last = tlast_i;
      if (!in_pkt) begin
        in_pkt = 1'b1;
        pkt_index = 0;
        pkt_header = e;
        pkt_last_accept = e;
        pkt_ready_high = 1'b1;
        pkt_idle.delete();
        pkt_kind.delete();
        pkt_bad = !model.start_packet(e, pkt_rec);
        if (!pkt_bad) begin
          pkt_mask = model.rd_mask_at((e > 0) ? e - 1 : 0);
          packet_beats(pkt_rec, pkt_mask, NumCh, pkt_beats);
          if (e < pkt_rec.closed + HeaderLag) begin
            fail($sformatf("header in cycle %0d for a record closed in cycle %0d", e,
                           pkt_rec.closed));
          end
          if (!model.rd_enable_within(e - 4, e - 1)) fail("header with RD_ENABLE clear");
        end
      end
      if (!tready_i) pkt_ready_high = 1'b0;
      if (!pkt_bad) begin
        want = pkt_beats[pkt_index];
        if (seen.data !== want.data || seen.user !== want.user ||
            seen.last !== want.last) begin
          fail($sformatf("beat %0d of packet seq %0d (%s):\n  seen TUSER %03b TLAST %0d %064h\n  want TUSER %03b TLAST %0d %064h",
                         pkt_index, pkt_rec.seq, rec_text(pkt_rec), seen.user, seen.last,
                         seen.data, want.user, want.last, want.data));
        end
      end
      if (tready_i === 1'b1) begin
        beats++;
        if (pkt_index != 0) begin
          pkt_idle.push_back(e - pkt_last_accept - 1);
          if (pkt_index == 1) pkt_kind.push_back(KindHeader);
          else if (!pkt_bad && pkt_beats[pkt_index].user != pkt_beats[pkt_index-1].user) begin
            pkt_kind.push_back(KindBlock);
          end else begin
            pkt_kind.push_back(KindWithin);
          end
        end
        pkt_last_accept = e;
        pkt_index++;
        if (tlast_i === 1'b1 || (!pkt_bad && pkt_index == pkt_beats.size())) begin
          in_pkt = 1'b0;
          if (!pkt_bad) begin
            last_now = 1'b1;
            packet_done(e);
          end
        end
      end
    end else if (in_pkt && tready_i !== 1'b1) begin
      pkt_ready_high = 1'b0;
    end
    hold_q = (tvalid_i === 1'b1) && (tready_i !== 1'b1);
    hold_data_q = tdata_i;
    hold_user_q = tuser_i;
    hold_last_q = tlast_i;
  endfunction

  // DUMP
  function automatic void dump_open(string path);
    dump_fd = $fopen(path, "w");
    if (dump_fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    $fwrite(dump_fd, "# acquisition controller dump, NumCh %0d NumTdc %0d, one event a line\n",
            NumCh, NumTdc);
    $fwrite(dump_fd, "# cycle is the core cycle of the testbench, restarting at 0 after each reset\n");
    $fwrite(dump_fd, "# w cycle valid adc_cycle(hex) word0 .. word%0d(hex, lane 31 first)\n",
            NumCh - 1);
    $fwrite(dump_fd, "# t cycle eng ts(hex) mode negative forced width seq\n");
    $fwrite(dump_fd, "# t cycle tdc lane ch ver ovf ts(hex)\n");
    $fwrite(dump_fd, "# b cycle tuser(bin) tlast tdata(hex, bits 255 to 0)\n");
    $fwrite(dump_fd, "# a cycle setup_cycle W|R addr(hex) data(hex) strb(hex) pslverr\n");
    $fwrite(dump_fd, "# r cycle (reset falls)\n");
  endfunction

  function automatic void dump_close();
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;
  endfunction

  function automatic void dump_cycle(longint e);
    string line;
    logic [255:0] text_order;
    line = $sformatf("w %0d %0d %012h", e, adc_valid_i, adc_cycle_i);
    for (int ch = 0; ch < int'(NumCh); ch++) begin
      for (int lane = 0; lane < Lanes; lane++) text_order[8*lane+:8] = adc_word_i[ch][lane];
      line = {line, $sformatf(" %064h", text_order)};
    end
    $fwrite(dump_fd, "%s\n", line);
    if (trig_i.valid === 1'b1) begin
      $fwrite(dump_fd, "t %0d eng %018h %0d %0d %0d %0d %0d\n", e, trig_i.ts, trig_i.mode,
              trig_i.negative, trig_i.forced, trig_i.width, trig_i.seq);
    end
    for (int lane = 0; lane < int'(NumTdc); lane++) begin
      if (tp_i[lane].valid === 1'b1) begin
        $fwrite(dump_fd, "t %0d tdc %0d %0d %0d %0d %018h\n", e, lane, tp_i[lane].ch,
                tp_i[lane].ver, tp_i[lane].ovf, tp_i[lane].ts);
      end
    end
    if (tvalid_i === 1'b1 && tready_i === 1'b1) begin
      $fwrite(dump_fd, "b %0d %03b %0d %064h\n", e, tuser_i, tlast_i, tdata_i);
    end
    if (pready_i === 1'b1 && model.xfer.active) begin
      $fwrite(dump_fd, "a %0d %0d %s %03h %08h %01h %0d\n", e, model.xfer.setup,
              model.xfer.write ? "W" : "R", model.xfer.addr,
              model.xfer.write ? model.xfer.wdata : prdata_i, model.xfer.strb, pslverr_i);
    end
  endfunction

  // EDGE
  always @(posedge clk_i) begin
    longint              e;
    bit                  checked;
    bit                  last_now;
    ctdc_pkg::tp_lane_t  lanes[MaxTdc];
    e = cycle_i;
    if (!rst_ni || e < 0) begin
      if (!first_edge) check_reset_outputs();
    end else begin
      if (dump_fd != 0) dump_cycle(e);
      if (check_irq && irq_i !== model.irq_expect) begin
        fail($sformatf("irq_o %b, expected %0d", irq_i, model.irq_expect));
      end
      model.answer(e, pready_i, pslverr_i, prdata_i, checked);
      if (checked) responses++;
      check_stream(e, last_now);
      // Without the pattern the model takes the samples as they were presented.
      if (!pattern_check && adc_valid_i === 1'b1) begin
        use_presented = 1'b1;
        for (int ch = 0; ch < int'(NumCh); ch++) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            presented[ch][(({16'd0, adc_cycle_i} << LaneW) + lane) & IndexMask] = adc_word_i[ch][lane];
          end
        end
      end
      if (pattern_check && adc_valid_i === 1'b1) begin
        for (int ch = 0; ch < int'(NumCh); ch++) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            if (adc_word_i[ch][lane] !== sample_value(({16'd0, adc_cycle_i} << LaneW) + lane, ch))
            begin
              fail($sformatf("ADC sample of cycle %012h lane %0d channel %0d is not the pattern",
                             adc_cycle_i, lane, ch));
              break;
            end
          end
        end
      end
      for (int lane = 0; lane < MaxTdc; lane++) lanes[lane] = (lane < NumTdc) ? tp_i[lane] : '0;
      model.step(e, psel_i, penable_i, pwrite_i, paddr_i, pwdata_i, pstrb_i, adc_valid_i,
                 adc_cycle_i, lanes, trig_i, last_now);
    end
    first_edge = 1'b0;
  end

  // END OF TEST
  // With RD_ENABLE set, every record closed must have been sent by the end.
  function automatic int unsigned end_check();
    if (in_pkt) fail("packet unfinished at the end of the test");
    if (model.rd_enable && model.complete() != 0) begin
      fail($sformatf("%0d complete records never sent", model.complete()));
    end
    if (model.xfer.active) fail($sformatf("transfer to 0x%03h never answered", model.xfer.addr));
    return errors + model.errors;
  endfunction

endmodule
