// Port-level scoreboard of the acquisition decimator.
module ctdc_dec_scoreboard
  import ctdc_dec_ref_pkg::*;
#(
    parameter int unsigned NumCh  = 4,
    parameter int unsigned NumTdc = 8
) (
    input logic   clk_i,
    input logic   rst_ni,
    input longint cycle_i, // cycle ending at this edge

    // INPUTS
    input logic                                   adc_valid_i,
    input logic                 [         47:0]   adc_cycle_i,
    input ctdc_trig_pkg::word_t [    NumCh-1:0]   adc_word_i,
    input ctdc_pkg::tp_lane_t   [   NumTdc-1:0]   tp_i,
    input ctdc_trig_pkg::trig_rec_t               trig_i,

    // OUTPUTS
    input logic                                   adc_valid_o,
    input logic                 [         47:0]   adc_cycle_o,
    input ctdc_trig_pkg::word_t [    NumCh-1:0]   adc_word_o,
    input ctdc_pkg::tp_lane_t   [   NumTdc-1:0]   tp_o,
    input ctdc_trig_pkg::trig_rec_t               trig_o,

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

  dec_model        model;
  int unsigned     errors = 0;
  longint unsigned responses = 0;  // APB answers compared
  longint unsigned words = 0;  // output words compared
  longint unsigned lanes = 0;  // valid trigger lanes and records compared
  longint unsigned held_cycles = 0;  // cycles without a word, held values compared
  longint unsigned resets = 0;
  bit              check_irq = 1'b1;
  bit              first_edge = 1'b1;
  bit              verbose = 1'b0;
  int              dump_fd = 0;

  initial model = new(NumCh, NumTdc);

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR %m cycle %0d: %s", cycle_i, msg);
  endfunction

  // RESET
  always @(negedge rst_ni) begin
    model.reset();
    resets++;
    if (dump_fd != 0) $fwrite(dump_fd, "r %0d\n", cycle_i);
  end

  function automatic void check_reset_outputs();
    if (adc_valid_o !== 1'b0 || adc_cycle_o !== '0 || adc_word_o !== '0) begin
      fail("ADC outputs set in reset");
    end
    if (tp_o !== '0 || trig_o !== '0) fail("trigger outputs set in reset");
    if (pready_i !== 1'b0 || pslverr_i !== 1'b0 || prdata_i !== '0) fail("APB outputs set in reset");
    if (irq_i !== 1'b0) fail("irq_o set in reset");
  endfunction

  // OUTPUTS OF CYCLE e
  function automatic string word_text(int ch, logic [7:0] value[Lanes]);
    string text;
    text = "";
    for (int lane = Lanes - 1; lane >= 0; lane--) text = {text, $sformatf("%02h", value[lane])};
    return text;
  endfunction

  function automatic void check_outputs(longint e);
    bit                 sent;
    logic        [ 7:0] seen[Lanes];
    ctdc_pkg::tp_lane_t want_lane;
    ctdc_trig_pkg::trig_rec_t want_rec;
    sent = model.word_out(e);
    if (adc_valid_o !== sent) fail($sformatf("adc_valid_o %b, expected %0d", adc_valid_o, sent));
    if (adc_cycle_o !== model.held.w) begin
      fail($sformatf("adc_cycle_o %012h, expected %012h%s", adc_cycle_o, model.held.w,
                     sent ? "" : " (held)"));
    end
    for (int ch = 0; ch < int'(NumCh); ch++) begin
      for (int lane = 0; lane < Lanes; lane++) seen[lane] = adc_word_o[ch][lane];
      if (seen !== model.held.data[ch]) begin
        fail($sformatf("adc_word_o channel %0d of w %012h%s:\n  seen %s\n  want %s", ch,
                       model.held.w, sent ? "" : " (held)", word_text(ch, seen),
                       word_text(ch, model.held.data[ch])));
      end
    end
    if (sent) words++;
    else held_cycles++;
    if (adc_valid_o === 1'b1 && dump_fd != 0) begin
      $fwrite(dump_fd, "o %0d %012h", e, adc_cycle_o);
      for (int ch = 0; ch < int'(NumCh); ch++) $fwrite(dump_fd, " %064h", adc_word_o[ch]);
      $fwrite(dump_fd, "\n");
    end
    for (int lane = 0; lane < int'(NumTdc); lane++) begin
      want_lane = model.tp_out(e, lane);
      if (tp_o[lane] !== want_lane) begin
        fail($sformatf("tp_o lane %0d: valid %b ovf %b ch %0d ver %0d ts %018h, expected valid %b ovf %b ch %0d ver %0d ts %018h",
                       lane, tp_o[lane].valid, tp_o[lane].ovf, tp_o[lane].ch, tp_o[lane].ver,
                       tp_o[lane].ts, want_lane.valid, want_lane.ovf, want_lane.ch, want_lane.ver,
                       want_lane.ts));
      end
      if (want_lane.valid) lanes++;
      if (tp_o[lane].valid === 1'b1 && dump_fd != 0) begin
        $fwrite(dump_fd, "u %0d %0d %0d %0d %0d %018h\n", e, lane, tp_o[lane].ch, tp_o[lane].ver,
                tp_o[lane].ovf, tp_o[lane].ts);
      end
    end
    want_rec = model.trig_out(e);
    if (trig_o !== want_rec) begin
      fail($sformatf("trig_o %h, expected %h (ts %018h, expected %018h)", trig_o, want_rec,
                     trig_o.ts, want_rec.ts));
    end
    if (want_rec.valid) lanes++;
    if (trig_o.valid === 1'b1 && dump_fd != 0) begin
      $fwrite(dump_fd, "v %0d %018h %0d %0d %0d %0d %0d\n", e, trig_o.ts, trig_o.mode,
              trig_o.negative, trig_o.forced, trig_o.width, trig_o.seq);
    end
    model.outputs_done(e);
  endfunction

  // DUMP
  function automatic void dump_open(string path);
    dump_fd = $fopen(path, "w");
    if (dump_fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    $fwrite(dump_fd, "# acquisition decimator dump, NumCh %0d NumTdc %0d, one event a line\n",
            NumCh, NumTdc);
    $fwrite(dump_fd, "# cycle is the core cycle of the testbench, restarting at 0 after each reset\n");
    $fwrite(dump_fd, "# w cycle valid adc_cycle(hex) word0 .. word%0d(hex, lane 31 first)\n",
            NumCh - 1);
    $fwrite(dump_fd, "# t cycle lane ch ver ovf ts(hex), presented on tp_i\n");
    $fwrite(dump_fd, "# g cycle ts(hex) mode negative forced width seq, presented on trig_i\n");
    $fwrite(dump_fd, "# o cycle w(hex) word0 .. word%0d(hex), output word\n", NumCh - 1);
    $fwrite(dump_fd, "# u cycle lane ch ver ovf ts(hex), valid lane on tp_o\n");
    $fwrite(dump_fd, "# v cycle ts(hex) mode negative forced width seq, valid record on trig_o\n");
    $fwrite(dump_fd, "# a cycle setup_cycle W|R addr(hex) data(hex) strb(hex) pslverr\n");
    $fwrite(dump_fd, "# r cycle (reset falls)\n");
    $fwrite(dump_fd, "n %0d %0d\n", NumCh, NumTdc);
  endfunction

  function automatic void dump_close();
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;
  endfunction

  function automatic void dump_inputs(longint e);
    $fwrite(dump_fd, "w %0d %0d %012h", e, adc_valid_i, adc_cycle_i);
    for (int ch = 0; ch < int'(NumCh); ch++) $fwrite(dump_fd, " %064h", adc_word_i[ch]);
    $fwrite(dump_fd, "\n");
    for (int lane = 0; lane < int'(NumTdc); lane++) begin
      if (tp_i[lane].valid === 1'b1) begin
        $fwrite(dump_fd, "t %0d %0d %0d %0d %0d %018h\n", e, lane, tp_i[lane].ch, tp_i[lane].ver,
                tp_i[lane].ovf, tp_i[lane].ts);
      end
    end
    if (trig_i.valid === 1'b1) begin
      $fwrite(dump_fd, "g %0d %018h %0d %0d %0d %0d %0d\n", e, trig_i.ts, trig_i.mode,
              trig_i.negative, trig_i.forced, trig_i.width, trig_i.seq);
    end
  endfunction

  // EDGE
  always @(posedge clk_i) begin
    longint                   e;
    bit                       checked;
    ctdc_pkg::tp_lane_t       tp_lanes[MaxTdc];
    ctdc_trig_pkg::word_t     in_words[MaxChAll];
    e = cycle_i;
    if (!rst_ni || e < 0) begin
      if (!first_edge) check_reset_outputs();
    end else begin
      if (dump_fd != 0) dump_inputs(e);
      check_outputs(e);
      model.irq_sample(e);
      if (check_irq && model.irq_expect_high(e) && irq_i !== 1'b1) begin
        fail("irq_o low with an enabled interrupt status bit set");
      end
      if (check_irq && model.irq_expect_low(e) && irq_i !== 1'b0) begin
        fail("irq_o high with no enabled interrupt status bit set");
      end
      model.answer(e, pready_i, pslverr_i, prdata_i, checked);
      if (checked) begin
        responses++;
        if (dump_fd != 0) begin
          $fwrite(dump_fd, "a %0d %0d %s %03h %08h %01h %0d\n", e, model.xfer.setup,
                  model.xfer.write ? "W" : "R", model.xfer.addr,
                  model.xfer.write ? model.xfer.wdata : prdata_i, model.xfer.strb, pslverr_i);
        end
      end
      for (int lane = 0; lane < MaxTdc; lane++) tp_lanes[lane] = (lane < NumTdc) ? tp_i[lane] : '0;
      for (int ch = 0; ch < MaxChAll; ch++) in_words[ch] = (ch < NumCh) ? adc_word_i[ch] : '0;
      if (adc_valid_i === 1'b1 && $isunknown({adc_cycle_i, adc_word_i})) fail("ADC input unknown");
      model.step(e, psel_i, penable_i, pwrite_i, paddr_i, pwdata_i, pstrb_i, adc_valid_i,
                 adc_cycle_i, in_words, tp_lanes, trig_i);
    end
    first_edge = 1'b0;
  end

  // END OF TEST
  function automatic int unsigned end_check();
    if (model.xfer.active) fail($sformatf("transfer to 0x%03h never answered", model.xfer.addr));
    return errors + model.errors;
  endfunction

endmodule
