// Top-level testbench of the digital trigger engine.
module tb_ctdc_trig
  import ctdc_trig_ref_pkg::*;
#(
    parameter int unsigned NumCh = 4
);

  timeunit 1fs; timeprecision 1fs;

  localparam longint DefaultMaxCycles = 400_000;
  localparam longint SampleFs = TRefFs / Lanes;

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

  // DUT
  logic                                  adc_valid;
  ctdc_pkg::cyc_t                        adc_cycle;
  ctdc_trig_pkg::word_t      [NumCh-1:0] adc_word;
  ctdc_trig_pkg::trig_rec_t              trig;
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

  ctdc_trig_top #(
      .NumCh(NumCh)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .adc_valid_i(adc_valid),
      .adc_cycle_i(adc_cycle),
      .adc_word_i (adc_word),
      .trig_o     (trig),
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

  // MODELS
  ctdc_trig_adc_bfm #(
      .NumCh(NumCh)
  ) u_adc (
      .clk_i      (clk),
      .adc_valid_o(adc_valid),
      .adc_cycle_o(adc_cycle),
      .adc_word_o (adc_word)
  );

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

  ctdc_trig_scoreboard #(
      .NumCh(NumCh)
  ) u_sb (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cycle_i    (cyc),
      .adc_valid_i(adc_valid),
      .adc_cycle_i(adc_cycle),
      .adc_word_i (adc_word),
      .trig_i     (trig),
      .irq_i      (irq),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .pstrb_i    (pstrb),
      .prdata_i   (prdata),
      .pready_i   (pready),
      .pslverr_i  (pslverr)
  );

  // TEST SUPPORT
  `include "ctdc_tb_support.svh"

  localparam longint unsigned CycleMask = (64'd1 << 48) - 1;
  longint          align_cycle = 0;  // testbench cycle that presents align_base
  longint unsigned align_base = 0;
  longint unsigned start_base = 0;  // adc cycle of the first word of the stream
  bit              adc_running = 1'b0;
  string       dump_dir;
  int unsigned min_records = 1;  // records the test must see checked
  bit          numpy_check = 1'b0;
  string       dump_stem = "";

  function automatic void tb_reset_begin();
    apb_rules();
  endfunction

  // The stream runs on through the reset and the cycle count restarts, so the next word drawn is
  // presented in cycle 0.
  function automatic void tb_reset_end();
    if (adc_running) begin
      align_cycle = 0;
      align_base  = next_adc_cycle();
    end
  endfunction

  // An accepted APPLY holds its access phase for eight wait states.
  function automatic void apb_rules();
    u_apb.clear_wait_rules();
    u_apb.add_wait_rule(AddrApply, AddrApply, 1, 8);
  endfunction

  // REGISTER ACCESS
  task automatic reg_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = '1,
                           bit expect_err = 1'b0);
    u_apb.write(addr, data, strb, expect_err);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data, input bit expect_err = 1'b0);
    u_apb.read(addr, data, expect_err);
  endtask

  task automatic set_mode(int unsigned mode, int unsigned edge_slope = 0,
                          int unsigned polarity = 0, int unsigned cond = 0, bit runt_width = 0,
                          int unsigned arming = 0, bit clock_fall = 0);
    logic [31:0] value;
    value = '0;
    value[1:0] = 2'(mode);
    value[5:4] = 2'(edge_slope);
    value[7:6] = 2'(polarity);
    value[9:8] = 2'(cond);
    value[10] = runt_width;
    value[13:12] = 2'(arming);
    value[14] = clock_fall;
    reg_write(AddrMode, value);
  endtask

  task automatic set_level(int level, int unsigned thresh, int unsigned hyst);
    logic [11:0] addr;
    addr = (level == 0) ? AddrLevelA : (level == 1) ? AddrLevelB : AddrLevelC;
    reg_write(addr, {16'd0, 8'(hyst), 8'(thresh)});
  endtask

  task automatic set_source(int unsigned primary, int unsigned clock);
    reg_write(AddrSource, {16'd0, 8'(clock), 8'(primary)});
  endtask

  task automatic set_widths(longint unsigned lo, longint unsigned hi);
    reg_write(AddrWidthLo, 32'(lo));
    reg_write(AddrWidthHi, 32'(hi));
  endtask

  task automatic set_pattern(logic [63:0] pattern, logic [63:0] mask);
    reg_write(AddrPatternLo, pattern[31:0]);
    reg_write(AddrPatternHi, pattern[63:32]);
    reg_write(AddrMaskLo, mask[31:0]);
    reg_write(AddrMaskHi, mask[63:32]);
  endtask

  // An accepted APPLY is answered 9 cycles after its setup phase, a refused one after 2.
  task automatic apply(bit expect_ok = 1'b1);
    longint taken;
    reg_write(AddrApply, 32'h1, '1, !expect_ok);
    taken = u_apb.last_ready_cycle - u_apb.last_setup_cycle;
    if (taken != (expect_ok ? ApplyReadyCycles : ReadyCycles)) begin
      tb_error($sformatf("APPLY set up in cycle %0d answered in cycle %0d", u_apb.last_setup_cycle,
                         u_apb.last_ready_cycle));
    end
  endtask

  task automatic enable(bit on);
    reg_write(AddrCtrl, {31'd0, on});
  endtask

  task automatic command(bit arm, bit force_trigger);
    reg_write(AddrCmd, {30'd0, force_trigger, arm});
  endtask

  // ADC STREAM

  // The word presented in the cycle after start() carries the base cycle. The stream runs on
  // through resets and is started once per run.
  task automatic adc_start(longint unsigned base, real level = 0.0);
    if (adc_running) begin
      tb_error("ADC stream started twice");
      return;
    end
    adc_running = 1'b1;
    @(posedge clk);
    for (int ch = 0; ch < NumCh; ch++) u_adc.hold(ch, level);
    u_adc.start(base);
    @(negedge clk);
    align_cycle = cyc;
    align_base  = base & CycleMask;
    start_base  = align_base;
    if (u_sb.trg_fd != 0) $fwrite(u_sb.trg_fd, "align %0d %012h\n", cyc, align_base);
  endtask

  // Testbench cycle in which the word of an adc cycle is presented
  function automatic longint present_cycle(longint unsigned adc_cycle_value);
    return align_cycle + longint'((adc_cycle_value - align_base) & CycleMask);
  endfunction

  // Adc cycle of the next word to be presented
  function automatic longint unsigned next_adc_cycle();
    return (start_base + longint'(u_adc.now_fs() / TRefFs)) & CycleMask;
  endfunction

  // Sets a channel to v from the sample at time t on, leaving the sample before it as it was.
  function automatic void step_at(int ch, longint t, real v);
    u_adc.ramp(ch, t - SampleFs / 2, v, SampleFs / 2);
  endfunction

  task automatic wait_records(int unsigned count, int limit = 20000);
    int waited;
    waited = 0;
    while (u_sb.seen_log.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (u_sb.seen_log.size() < count) begin
      tb_error($sformatf("%0d records seen after %0d cycles, expected %0d", u_sb.seen_log.size(),
                         limit, count));
    end
  endtask

  function automatic longint now_fs();
    return u_adc.now_fs();
  endfunction

  // DUMPS FOR THE NUMPY CHECK
  function automatic void dump_open(string name);
    if (!$value$plusargs("DUMPDIR=%s", dump_dir)) dump_dir = "build/trig_dump";
    void'($system({"mkdir -p ", dump_dir}));
    dump_stem = $sformatf("%s/%s_%0d_%0d", dump_dir, name, NumCh, seed);
    u_adc.dump_open({dump_stem, ".adc"});
    u_sb.trg_fd = $fopen({dump_stem, ".trg"}, "w");
    if (u_sb.trg_fd == 0) tb_error($sformatf("cannot open %s.trg", dump_stem));
    numpy_check = 1'b1;
  endfunction

  function automatic void dump_close();
    if (u_sb.trg_fd != 0) begin
      $fwrite(u_sb.trg_fd, "end %0d\n", cyc);
      $fclose(u_sb.trg_fd);
      u_sb.trg_fd = 0;
    end
    u_adc.dump_close();
  endfunction

  task automatic dump_check();
    string script;
    int    status;
    if (!$value$plusargs("CHECK_SCRIPT=%s", script)) script = "dv/scripts/ctdc_trig_check.py";
    status = $system({"python3 ", script, " ", dump_stem});
    if (status != 0) tb_error($sformatf("%s %s failed or could not run (%0d)", script, dump_stem,
                                        status));
    else tb_info($sformatf("%s %s agrees", script, dump_stem));
  endtask

  // Lets every predicted record leave.
  task automatic drain(int cycles = 20);
    wait_cycles(cycles);
  endtask

  // TESTS
  `include "ctdc_trig_tests_modes.svh"
  `include "ctdc_trig_tests_accept.svh"
  `include "ctdc_trig_tests_corner.svh"
  `include "ctdc_trig_tests_review.svh"
  `include "ctdc_trig_tests_regs.svh"
  `include "ctdc_trig_tests_random.svh"

  function automatic void tb_finish();
    int unsigned total;
    total = tb_errors + u_sb.end_check() + u_apb.errors;
    if (u_sb.responses == 0) begin
      total++;
      $display("ERROR: no APB response was checked");
    end
    if (u_sb.records < min_records) begin
      total++;
      $display("ERROR: %0d records checked, the test needs at least %0d", u_sb.records,
               min_records);
    end
    $display(
        "%s: %0d cycles, %0d records checked (%0d forced), %0d predicted, %0d APB responses, %0d APPLY",
        test_name, edge_count, u_sb.records, u_sb.forced_records, u_sb.model.predicted,
        u_sb.responses, u_sb.model.applies);
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", total);
      $fatal(1, "%s failed", test_name);
    end
  endfunction

  // ENABLE is cleared first, so that every record predicted by then has left after the drain.
  task automatic finish_test();
    if (numpy_check) begin
      drain();
      dump_close();
    end
    if (rst_n && cyc >= 0) enable(1'b0);
    drain();
    if (numpy_check) dump_check();
    tb_finish();
  endtask

  initial begin
    bit found;
    tb_plusargs("trig_edge");
    $display("test %s, seed %0d, NumCh %0d", test_name, seed, NumCh);
    found = 1'b0;
    run_modes_test(test_name, found);
    if (!found) run_accept_test(test_name, found);
    if (!found) run_corner_test(test_name, found);
    if (!found) run_review_test(test_name, found);
    if (!found) run_regs_test(test_name, found);
    if (!found) run_random_test(test_name, found);
    if (!found) tb_error($sformatf("unknown test %s", test_name));
    finish_test();
  end

endmodule
