// Top-level testbench of the acquisition decimator.
module tb_ctdc_dec
  import ctdc_dec_ref_pkg::*;
#(
    parameter int unsigned NumCh  = 4,
    parameter int unsigned NumTdc = 8
);

  timeunit 1fs; timeprecision 1fs;

  localparam longint DefaultMaxCycles = 1_000_000;
  localparam longint TRefFs = 2_222_222;

  // CLOCK, RESET AND CYCLE NUMBER
  logic   clk;
  logic   rst_n;
  longint cyc;  // cycle ending at the current edge, -1 in reset

  ctdc_tb_clock #(
      .PeriodFs(TRefFs)
  ) u_clock (
      .clk_o  (clk),
      .rst_no (rst_n),
      .cycle_o(cyc)
  );

  // ADC WORDS
  // The ADC model gives the valid flags, cycles, gaps and jumps. The samples are its pattern
  // or one of the fills below, chosen by the test.
  typedef enum int {
    FillPattern,
    FillRamp,
    FillConst,
    FillRandom,
    FillStep
  } fill_e;

  logic                                  bfm_valid;
  ctdc_pkg::cyc_t                        bfm_cycle;
  ctdc_trig_pkg::word_t      [NumCh-1:0] bfm_word;
  logic                                  adc_valid;
  ctdc_pkg::cyc_t                        adc_cycle;
  ctdc_trig_pkg::word_t      [NumCh-1:0] adc_word;

  fill_e                                 fill = FillPattern;
  logic                      [      7:0] fill_low = 8'd0;  // constant, or the step's first level
  logic                      [      7:0] fill_high = 8'd255;  // the step's second level
  longint unsigned                       fill_at = 0;  // first sample of the step's second level
  int unsigned                           ramp_shift = 0;  // ramp rises by one every 2^shift samples
  int unsigned                           fill_seed = 0;

  ctdc_trig_adc_bfm #(
      .NumCh(NumCh)
  ) u_adc (
      .clk_i      (clk),
      .adc_valid_o(bfm_valid),
      .adc_cycle_o(bfm_cycle),
      .adc_word_o (bfm_word)
  );

  function automatic logic [7:0] random_sample(longint unsigned index, int unsigned ch);
    longint unsigned z;
    z = (index << 4) + longint'(ch) + (longint'(fill_seed) << 40) + 64'h2545_F491_4F6C_DD1D;
    z = (z ^ (z >> 31)) * 64'h7FB5_D329_728E_A185;
    z = (z ^ (z >> 27)) * 64'h81DA_DEF4_BC2D_D44D;
    return 8'(z ^ (z >> 33));
  endfunction

  function automatic logic [7:0] fill_sample(longint unsigned index, int unsigned ch);
    case (fill)
      FillRamp: return 8'((index >> ramp_shift) + 37 * ch);
      FillConst: return fill_low;
      FillRandom: return random_sample(index, ch);
      FillStep: return (index >= fill_at) ? fill_high : fill_low;
      default: return 8'd0;
    endcase
  endfunction

  always_comb begin
    adc_valid = bfm_valid;
    adc_cycle = bfm_cycle;
    adc_word  = bfm_word;
    if (fill != FillPattern) begin
      for (int ch = 0; ch < int'(NumCh); ch++) begin
        for (int lane = 0; lane < 32; lane++) begin
          adc_word[ch][lane] = fill_sample(({16'd0, bfm_cycle} << 5) + longint'(lane), ch);
        end
      end
    end
  end

  // TRIGGER MODELS
  ctdc_pkg::tp_lane_t       [NumTdc-1:0] tp;
  ctdc_trig_pkg::trig_rec_t              eng_trig;

  ctdc_acq_tdc_bfm #(
      .NumTdc(NumTdc)
  ) u_tdc (
      .clk_i  (clk),
      .cycle_i(cyc),
      .tp_o   (tp)
  );

  ctdc_acq_trig_bfm u_trig (
      .clk_i  (clk),
      .cycle_i(cyc),
      .trig_o (eng_trig)
  );

  // DUT
  logic                                  dec_valid;
  ctdc_pkg::cyc_t                        dec_cycle;
  ctdc_trig_pkg::word_t      [NumCh-1:0] dec_word;
  ctdc_pkg::tp_lane_t        [NumTdc-1:0] dec_tp;
  ctdc_trig_pkg::trig_rec_t              dec_trig;
  logic                                  psel;
  logic                                  penable;
  logic                                  pwrite;
  logic                      [     11:0] paddr;
  logic                      [     31:0] pwdata;
  logic                      [      3:0] pstrb;
  logic                      [      2:0] pprot;
  logic                      [     31:0] prdata;
  logic                                  pready;
  logic                                  pslverr;
  logic                                  irq;

  ctdc_dec_top #(
      .NumCh (NumCh),
      .NumTdc(NumTdc)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .adc_valid_i(adc_valid),
      .adc_cycle_i(adc_cycle),
      .adc_word_i (adc_word),
      .tp_i       (tp),
      .trig_i     (eng_trig),
      .adc_valid_o(dec_valid),
      .adc_cycle_o(dec_cycle),
      .adc_word_o (dec_word),
      .tp_o       (dec_tp),
      .trig_o     (dec_trig),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .pstrb_i    (pstrb),
      .pprot_i    (pprot),
      .prdata_o   (prdata),
      .pready_o   (pready),
      .pslverr_o  (pslverr),
      .irq_o      (irq)
  );

  // APB AND SCOREBOARD
  ctdc_apb_bfm u_apb (
      .clk_i    (clk),
      .cycle_i  (cyc),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  ctdc_dec_scoreboard #(
      .NumCh (NumCh),
      .NumTdc(NumTdc)
  ) u_sb (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cycle_i    (cyc),
      .adc_valid_i(adc_valid),
      .adc_cycle_i(adc_cycle),
      .adc_word_i (adc_word),
      .tp_i       (tp),
      .trig_i     (eng_trig),
      .adc_valid_o(dec_valid),
      .adc_cycle_o(dec_cycle),
      .adc_word_o (dec_word),
      .tp_o       (dec_tp),
      .trig_o     (dec_trig),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .pstrb_i    (pstrb),
      .prdata_i   (prdata),
      .pready_i   (pready),
      .pslverr_i  (pslverr),
      .irq_i      (irq)
  );

  // TEST SUPPORT
  `include "ctdc_tb_support.svh"

  longint          align_cycle = 0;  // testbench cycle that presents align_base
  longint unsigned align_base = 0;
  bit              adc_running = 1'b0;
  longint unsigned min_words = 1;  // output words the test must see checked
  longint unsigned min_lanes = 0;  // converted lanes and records the test must see checked
  int unsigned     min_responses = 1;

  // The trigger models lose what they hold in reset, and the stream runs on with cycle 0
  // presenting the next word.
  function automatic void tb_reset_begin();
    u_tdc.flush();
    u_trig.flush();
  endfunction

  function automatic void tb_reset_end();
    if (adc_running) begin
      align_cycle = 0;
      align_base  = u_adc.next_cycle();
    end
  endfunction

  // REGISTER ACCESS
  task automatic reg_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = '1,
                           bit expect_err = 1'b0);
    u_apb.write(addr, data, strb, expect_err);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data, input bit expect_err = 1'b0);
    u_apb.read(addr, data, expect_err);
  endtask

  task automatic read_expect(string what, logic [11:0] addr, logic [31:0] expected,
                             logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      tb_error($sformatf("%s: 0x%03h = 0x%08h, expected 0x%08h under 0x%08h", what, addr, data,
                         expected, mask));
    end
  endtask

  // A transfer whose PSLVERR and read data only the model checks
  task automatic reg_access(bit write, logic [11:0] addr, logic [31:0] data = '0,
                            logic [3:0] strb = '1);
    logic [31:0] rdata;
    bit          err;
    u_apb.xfer(write, addr, data, write ? strb : 4'd0, rdata, err);
  endtask

  task automatic set_dec(ctdc_dec_pkg::dec_mode_e mode, int unsigned k);
    if (u_sb.verbose) tb_info($sformatf("MODE %0d K %0d, fill %0d", mode, k, fill));
    reg_write(AddrMode, 32'(mode));
    reg_write(AddrK, 32'(k));
  endtask

  task automatic enable(bit on, bit expect_err = 1'b0);
    reg_write(AddrCtrl, {31'd0, on}, '1, expect_err);
  endtask

  task automatic read_counters();
    for (int i = 0; i < NumCnt; i++) reg_access(1'b0, AddrCounters + 12'(4 * i));
  endtask

  task automatic read_status();
    reg_access(1'b0, AddrStatus);
    reg_access(1'b0, AddrIrqStatus);
  endtask

  // ADC STREAM
  // The word presented in the cycle after start() carries the base cycle. The stream is started
  // once per run and runs on through resets.
  task automatic adc_start(longint unsigned base);
    if (adc_running) begin
      tb_error("ADC stream started twice");
      return;
    end
    adc_running = 1'b1;
    @(posedge clk);
    u_adc.pattern(1'b1);
    u_adc.start(base);
    @(negedge clk);
    align_cycle = cyc;
    align_base  = base & CycMask;
  endtask

  // Words of ADC cycles first to first + count - 1 are presented invalid.
  function automatic void adc_gap(longint unsigned first, int unsigned count);
    u_adc.gap(first, count);
  endfunction

  // The word presented in testbench cycle n carries new_cycle, and the words after it count on.
  task automatic adc_jump_at(longint n, longint unsigned new_cycle);
    at_cycle(n);
    #(TRefFs / 8);
    u_adc.jump(new_cycle);
    align_cycle = n;
    align_base  = new_cycle & CycMask;
  endtask

  // Testbench cycle presenting the ADC cycle c, on the present alignment
  function automatic longint present_cycle(longint unsigned c);
    return align_cycle + longint'((c - align_base) & CycMask);
  endfunction

  // ADC cycle of the word presented in testbench cycle n, on the present alignment
  function automatic longint unsigned word_at(longint n);
    return (align_base + longint'(n - align_cycle)) & CycMask;
  endfunction

  // Waits for the edge that starts the cycle presenting ADC cycle c.
  task automatic at_word(longint unsigned c);
    at_cycle(present_cycle(c));
  endtask

  // TRIGGERS
  // Timestamp of an input sample with a phase below it
  function automatic logic [71:0] ts_of(longint unsigned sample, logic [18:0] below);
    return {48'(sample >> 5), 5'(sample), below};
  endfunction

  function automatic void tdc_add(longint p, int unsigned ch, logic [71:0] ts,
                                  logic [7:0] ver = '0, bit ovf = 1'b0);
    u_tdc.add(p, ch, ts, ver, ovf);
  endfunction

  function automatic void eng_add(longint p, logic [71:0] ts, logic [1:0] mode = '0,
                                  bit negative = 1'b0, bit forced = 1'b0,
                                  logic [23:0] width = '0);
    u_trig.add(p, ts, mode, negative, forced, width);
  endfunction

  // Converted timestamp of the trigger presented in cycle p on a lane (-1 for the record)
  function automatic bit conv_of(longint p, int lane, output logic [71:0] ts_out);
    for (int i = u_sb.model.conv_log.size() - 1; i >= 0; i--) begin
      if (u_sb.model.conv_log[i].p == p && u_sb.model.conv_log[i].lane == lane) begin
        ts_out = u_sb.model.conv_log[i].ts_out;
        return 1'b1;
      end
    end
    ts_out = '0;
    return 1'b0;
  endfunction

  // Trigger sample and phase of a converted timestamp
  function automatic longint unsigned ts_sample(logic [71:0] ts);
    return ({16'd0, ts[71:24]} << 5) | longint'(ts[23:19]);
  endfunction

  // Sent or dropped interval of word number w, -1 when none
  function automatic int sent_index(logic [47:0] w);
    for (int i = u_sb.model.sent_log.size() - 1; i >= 0; i--) begin
      if (u_sb.model.sent_log[i].w == w) return i;
    end
    return -1;
  endfunction

  function automatic void expect_sent(logic [47:0] w, bit dropped, string what);
    int i;
    i = sent_index(w);
    if (i < 0) tb_error($sformatf("%s: interval w %0d never completed", what, w));
    else if (u_sb.model.sent_log[i].dropped != dropped) begin
      tb_error($sformatf("%s: interval w %0d %s, built to be %s", what, w,
                         u_sb.model.sent_log[i].dropped ? "dropped" : "sent",
                         dropped ? "dropped" : "sent"));
    end
  endfunction

  function automatic void expect_unsent(logic [47:0] w, string what);
    if (sent_index(w) >= 0) tb_error($sformatf("%s: interval w %0d completed", what, w));
  endfunction

  // DUMP AND NUMPY CHECK
  // A test that calls dump_start() dumps its run, to +DUMP or to +DUMPDIR, and dump_check()
  // runs the NumPy rebuild on it at the end.
  string dump_file = "";

  task automatic dump_start(string name);
    string dir;
    if (u_sb.dump_fd != 0) return;
    if (!$value$plusargs("DUMP=%s", dump_file)) begin
      if (!$value$plusargs("DUMPDIR=%s", dir)) dir = "build/dec_dump";
      void'($system({"mkdir -p ", dir}));
      dump_file = $sformatf("%s/%s_%0d_%0d.dump", dir, name, NumCh, seed);
    end
    u_sb.dump_open(dump_file);
  endtask

  task automatic dump_check();
    string script;
    int    status;
    if (dump_file == "") begin
      tb_error("NumPy check called without a dump");
      return;
    end
    u_sb.dump_close();
    if (!$value$plusargs("CHECK_SCRIPT=%s", script)) script = "dv/scripts/ctdc_dec_check.py";
    status = $system({"python3 ", script, " ", dump_file});
    if (status != 0) begin
      tb_error($sformatf("%s %s failed or could not run (%0d)", script, dump_file, status));
    end else begin
      tb_info($sformatf("%s %s agrees", script, dump_file));
    end
  endtask

  // TESTS
  `include "ctdc_dec_tests_basic.svh"
  `include "ctdc_dec_tests_stream.svh"
  `include "ctdc_dec_tests_regs.svh"
  `include "ctdc_dec_tests_random.svh"
  `include "ctdc_dec_tests_review.svh"

  function automatic void tb_finish();
    int unsigned total;
    u_sb.dump_close();
    total = tb_errors + u_sb.end_check() + u_apb.errors + u_tdc.errors + u_trig.errors;
    if (u_sb.responses < min_responses) begin
      total++;
      $display("ERROR: %0d APB responses checked, the test needs at least %0d", u_sb.responses,
               min_responses);
    end
    if (u_sb.words < min_words) begin
      total++;
      $display("ERROR: %0d output words checked, the test needs at least %0d", u_sb.words,
               min_words);
    end
    if (u_sb.lanes < min_lanes) begin
      total++;
      $display("ERROR: %0d converted triggers checked, the test needs at least %0d", u_sb.lanes,
               min_lanes);
    end
    $display("%s: %0d cycles, %0d words and %0d held cycles checked, %0d triggers converted, %0d APB responses, %0d resets",
             test_name, edge_count, u_sb.words, u_sb.held_cycles, u_sb.lanes, u_sb.responses,
             u_sb.resets);
    $display("%s: %0d sent, %0d dropped, %0d discarded, %0d orphaned words, %0d abandoned",
             test_name, u_sb.model.words_sent, u_sb.model.drops, u_sb.model.discards,
             u_sb.model.orphans, u_sb.model.abandons);
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", total);
      $fatal(1, "%s failed", test_name);
    end
  endfunction

  initial begin
    bit    found;
    string dump_path;
    tb_plusargs("dec_smoke");
    if ($value$plusargs("DUMP=%s", dump_path)) begin
      dump_file = dump_path;
      u_sb.dump_open(dump_path);
    end
    u_sb.verbose = $test$plusargs("VERBOSE");
    fill_seed = seed;
    $display("test %s, seed %0d, NumCh %0d, NumTdc %0d", test_name, seed, NumCh, NumTdc);
    found = 1'b0;
    run_basic_test(test_name, found);
    if (!found) run_stream_test(test_name, found);
    if (!found) run_regs_test(test_name, found);
    if (!found) run_random_test(test_name, found);
    if (!found) run_review_test(test_name, found);
    if (!found) tb_error($sformatf("unknown test %s", test_name));

    // Counters, STATUS and IRQ_STATUS once the last words and triggers have left
    wait_cycles(WordLag + 4);
    read_status();
    read_counters();
    wait_cycles(3);
    tb_finish();
  end

endmodule
