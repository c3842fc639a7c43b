// Port-level scoreboard of the trigger engine: records, APB responses and irq_o.
module ctdc_trig_scoreboard
  import ctdc_trig_ref_pkg::*;
#(
    parameter int unsigned NumCh = 4
) (
    input logic   clk_i,
    input logic   rst_ni,
    input longint cycle_i, // cycle ending at this edge

    // ADC WORDS
    input logic                              adc_valid_i,
    input logic                       [47:0] adc_cycle_i,
    input ctdc_trig_pkg::word_t [NumCh-1:0]  adc_word_i,

    // OUTPUTS
    input ctdc_trig_pkg::trig_rec_t trig_i,
    input logic                     irq_i,

    // APB
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [11:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [ 3:0] pstrb_i,
    input logic [31:0] prdata_i,
    input logic        pready_i,
    input logic        pslverr_i
);

  timeunit 1fs; timeprecision 1fs;

  trig_model       model;
  int unsigned     errors = 0;
  longint unsigned records = 0;  // records compared bit for bit
  longint unsigned forced_records = 0;
  longint unsigned responses = 0;  // APB responses compared
  longint unsigned resets = 0;
  bit              irq_expect = 1'b0;
  bit              check_irq = 1'b1;
  int              trg_fd = 0;  // record dump for the NumPy check
  bit              dump_model = 1'b0;  // dump the predicted records instead of the seen ones
  longint unsigned applies_logged = 0;
  timed_rec_t      seen_log[$];  // every record seen, for tests
  bit              first_edge = 1'b1;

  initial begin
    model = new(NumCh);
    dump_model = $test$plusargs("DUMP_MODEL");
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR %m cycle %0d: %s", cycle_i, msg);
  endfunction

  function automatic rec_t port_rec();
    rec_t r;
    r.valid = trig_i.valid;
    r.ts = trig_i.ts;
    r.mode = trig_i.mode;
    r.negative = trig_i.negative;
    r.forced = trig_i.forced;
    r.width = trig_i.width;
    r.seq = trig_i.seq;
    return r;
  endfunction

  // RESET
  // Nothing predicted before a reset may appear after it.
  always @(negedge rst_ni) begin
    model.reset();
    irq_expect = 1'b0;
    resets++;
  end

  // CHECKS OF CYCLE e
  function automatic void check_records(longint e);
    rec_t       seen;
    timed_rec_t expected;
    seen = port_rec();
    while (model.expect_q.size() != 0 && model.expect_q[0].cycle < e) begin
      expected = model.expect_q.pop_front();
      fail($sformatf("record due in cycle %0d never seen: %s", expected.cycle,
                     rec_text(expected.rec)));
    end
    if ($isunknown(seen)) fail($sformatf("trig_o unknown: %h", seen));
    if (model.expect_q.size() != 0 && model.expect_q[0].cycle == e) begin
      expected = model.expect_q.pop_front();
      if (dump_model && trg_fd != 0) dump_record(e, expected.rec);
      if (seen.valid !== 1'b1) begin
        fail($sformatf("record missing: %s", rec_text(expected.rec)));
      end else if (seen !== expected.rec) begin
        fail($sformatf("record %s, expected %s", rec_text(seen), rec_text(expected.rec)));
      end else begin
        records++;
        if (seen.forced) forced_records++;
      end
    end else if (seen.valid === 1'b1) begin
      fail($sformatf("record not predicted: %s", rec_text(seen)));
    end else if (seen !== '0) begin
      fail($sformatf("fields set with valid low: %h", seen));
    end
    if (seen.valid === 1'b1) begin
      seen_log.push_back('{cycle: e, rec: seen});
      if (!dump_model && trg_fd != 0) dump_record(e, seen);
    end
  endfunction

  function automatic void dump_record(longint e, rec_t r);
    $fwrite(trg_fd, "rec %0d %0d %018h %0d %0d %0d %0d\n", e, r.seq, r.ts, r.mode, r.negative,
            r.forced, r.width);
  endfunction

  function automatic void check_apb(longint e);
    bit due;
    due = model.xfer.active && model.xfer.decoded && model.xfer.ready == e;
    if ($isunknown(pready_i)) begin
      fail("pready_o unknown");
      return;
    end
    if (pready_i) begin
      if (!due) begin
        if (model.xfer.active) begin
          fail($sformatf("PREADY for 0x%03h set up in cycle %0d, expected in cycle %0d",
                         model.xfer.addr, model.xfer.setup, model.xfer.ready));
        end else begin
          fail("PREADY with no transfer");
        end
        model.xfer_done();
        return;
      end
      responses++;
      if (pslverr_i !== model.xfer.err) begin
        fail($sformatf("%s 0x%03h: PSLVERR %b, expected %0d", model.xfer.write ? "write" : "read",
                       model.xfer.addr, pslverr_i, model.xfer.err));
      end
      if ((!model.xfer.write || model.xfer.err) && prdata_i !== model.xfer.rdata) begin
        fail($sformatf("read 0x%03h = 0x%08h, expected 0x%08h", model.xfer.addr, prdata_i,
                       model.xfer.rdata));
      end
      model.xfer_done();
    end else if (due) begin
      fail($sformatf("no PREADY for 0x%03h set up in cycle %0d", model.xfer.addr,
                     model.xfer.setup));
      model.xfer_done();
    end
  endfunction

  function automatic void check_reset_outputs();
    if (trig_i !== '0) fail($sformatf("trig_o %h in reset", trig_i));
    if (pready_i !== 1'b0 || pslverr_i !== 1'b0 || prdata_i !== '0) fail("APB outputs set in reset");
    if (irq_i !== 1'b0) fail("irq_o set in reset");
  endfunction

  // EDGE
  always @(posedge clk_i) begin
    chan_words_t words;
    longint      e;
    e = cycle_i;
    // Flops start from random values and those behind the reset synchronizer see the reset
    // level only at the first edge when the synchronized reset starts low, so that edge is not
    // checked.
    if (!rst_ni || e < 0) begin
      if (!first_edge) check_reset_outputs();
    end else begin
      check_records(e);
      check_apb(e);
      if (check_irq && irq_i !== irq_expect) begin
        fail($sformatf("irq_o %b, expected %0d", irq_i, irq_expect));
      end
      for (int ch = 0; ch < MaxCh; ch++) begin
        words[ch] = (ch < NumCh) ? adc_word_i[ch] : '0;
      end
      model.step(e, psel_i, penable_i, pwrite_i, paddr_i, pwdata_i, pstrb_i, adc_valid_i,
                 adc_cycle_i, words);
      irq_expect = model.irq_next;
      if (trg_fd != 0) begin
        while (model.enable_log.size() != 0) begin
          $fwrite(trg_fd, "enable %0d\n", model.enable_log.pop_front());
        end
        while (model.apply_log.size() != 0) begin
          $fwrite(trg_fd, "cfg %0d %s\n", model.apply_log[0].cycle,
                  set_text(model.apply_log[0].cfg));
          void'(model.apply_log.pop_front());
        end
      end else begin
        model.enable_log.delete();
        model.apply_log.delete();
      end
    end
    first_edge = 1'b0;
  end

  // END OF TEST
  function automatic int unsigned end_check();
    foreach (model.expect_q[i]) begin
      fail($sformatf("record due in cycle %0d never seen: %s", model.expect_q[i].cycle,
                     rec_text(model.expect_q[i].rec)));
    end
    model.expect_q.delete();
    if (model.xfer.active) fail($sformatf("transfer to 0x%03h never answered", model.xfer.addr));
    return errors + model.errors;
  endfunction

endmodule
