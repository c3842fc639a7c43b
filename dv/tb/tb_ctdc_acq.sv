// Top-level testbench of the acquisition-memory controller.
module tb_ctdc_acq
  import ctdc_acq_ref_pkg::*;
#(
    parameter int unsigned NumCh  = 4,
    parameter int unsigned NumTdc = 8
);

  timeunit 1fs; timeprecision 1fs;

  localparam longint DefaultMaxCycles = 1_000_000;
  localparam int unsigned EngLag = 15;  // engine record after the presentation of its word
  localparam int unsigned TdcLag = 80;  // TDC timestamp after the word of its edge

  // Trigger engine registers
  localparam logic [11:0] EngCtrl = 12'h008;
  localparam logic [11:0] EngApply = 12'h010;
  localparam logic [11:0] EngLevelA = 12'h028;
  localparam logic [11:0] EngHoldoff = 12'h03C;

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
  logic                                  adc_valid;
  ctdc_pkg::cyc_t                        adc_cycle;
  ctdc_trig_pkg::word_t      [NumCh-1:0] adc_word;

  ctdc_trig_adc_bfm #(
      .NumCh(NumCh)
  ) u_adc (
      .clk_i      (clk),
      .adc_valid_o(adc_valid),
      .adc_cycle_o(adc_cycle),
      .adc_word_o (adc_word)
  );

  // TRIGGER ENGINE
  ctdc_trig_pkg::trig_rec_t eng_trig;
  logic                     eng_psel;
  logic                     eng_penable;
  logic                     eng_pwrite;
  logic [11:0]              eng_paddr;
  logic [31:0]              eng_pwdata;
  logic [ 3:0]              eng_pstrb;
  logic [ 2:0]              eng_pprot;
  logic [31:0]              eng_prdata;
  logic                     eng_pready;
  logic                     eng_pslverr;
  logic                     eng_irq;

  ctdc_trig_top #(
      .NumCh(NumCh)
  ) u_eng (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .adc_valid_i(adc_valid),
      .adc_cycle_i(adc_cycle),
      .adc_word_i (adc_word),
      .trig_o     (eng_trig),
      .psel_i     (eng_psel),
      .penable_i  (eng_penable),
      .pwrite_i   (eng_pwrite),
      .paddr_i    (eng_paddr),
      .pwdata_i   (eng_pwdata),
      .pstrb_i    (eng_pstrb),
      .pprot_i    (eng_pprot),
      .prdata_o   (eng_prdata),
      .pready_o   (eng_pready),
      .pslverr_o  (eng_pslverr),
      .irq_o      (eng_irq)
  );

  ctdc_apb_bfm u_eng_apb (
      .clk_i    (clk),
      .cycle_i  (cyc),
      .psel_o   (eng_psel),
      .penable_o(eng_penable),
      .pwrite_o (eng_pwrite),
      .paddr_o  (eng_paddr),
      .pwdata_o (eng_pwdata),
      .pstrb_o  (eng_pstrb),
      .pprot_o  (eng_pprot),
      .prdata_i (eng_prdata),
      .pready_i (eng_pready),
      .pslverr_i(eng_pslverr)
  );

  // TRIGGER MODELS AND SOURCE SWITCH
  ctdc_pkg::tp_lane_t       [NumTdc-1:0] tp;
  ctdc_trig_pkg::trig_rec_t              bfm_trig;
  ctdc_trig_pkg::trig_rec_t              acq_trig;
  bit                                    use_engine = 1'b0;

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
      .trig_o (bfm_trig)
  );

  assign acq_trig = use_engine ? eng_trig : bfm_trig;

  // DUT
  logic                  axis_tvalid;
  logic                  axis_tready;
  logic [    TdataW-1:0] axis_tdata;
  logic [    TuserW-1:0] axis_tuser;
  logic                  axis_tlast;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [          11:0] paddr;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  ctdc_acq_top #(
      .NumCh (NumCh),
      .NumTdc(NumTdc)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .adc_valid_i  (adc_valid),
      .adc_cycle_i  (adc_cycle),
      .adc_word_i   (adc_word),
      .tp_i         (tp),
      .trig_i       (acq_trig),
      .axis_tvalid_o(axis_tvalid),
      .axis_tready_i(axis_tready),
      .axis_tdata_o (axis_tdata),
      .axis_tuser_o (axis_tuser),
      .axis_tlast_o (axis_tlast),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .irq_o        (irq)
  );

  // APB, STREAM AND SCOREBOARD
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

  ctdc_axis_sink #(
      .DataW        (TdataW),
      .UserW        (TuserW),
      .LastEveryBeat(1'b0)
  ) u_axis (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycle_i (cyc),
      .tvalid_i(axis_tvalid),
      .tready_o(axis_tready),
      .tdata_i (axis_tdata),
      .tuser_i (axis_tuser),
      .tlast_i (axis_tlast)
  );

  ctdc_acq_scoreboard #(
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
      .trig_i     (acq_trig),
      .tvalid_i   (axis_tvalid),
      .tready_i   (axis_tready),
      .tdata_i    (axis_tdata),
      .tuser_i    (axis_tuser),
      .tlast_i    (axis_tlast),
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

  localparam longint unsigned CycleMask = (64'd1 << 48) - 1;
  longint          align_cycle = 0;  // testbench cycle that presents align_base
  longint unsigned align_base = 0;
  bit              adc_running = 1'b0;
  int unsigned     adc_every = 1;  // cycles from one word to the next
  int unsigned     adc_pauses[longint unsigned];  // further cycles before a word, as given to u_adc
  int unsigned     min_records = 1;  // packets the test must see checked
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

  function automatic void apb_rules();
    u_apb.clear_wait_rules();
    u_eng_apb.clear_wait_rules();
    u_eng_apb.add_wait_rule(EngApply, EngApply, 1, 8);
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

  task automatic set_layout(int unsigned seg_log2, int unsigned pre, int unsigned rec,
                            longint unsigned rec_count, int unsigned delay, bit tdc = 1'b0,
                            int unsigned ch = 0);
    reg_write(AddrSegLog2, 32'(seg_log2));
    reg_write(AddrPre, 32'(pre));
    reg_write(AddrRec, 32'(rec));
    reg_write(AddrRecCount, 32'(rec_count));
    reg_write(AddrDelay, 32'(delay));
    reg_write(AddrTrigSrc, {21'd0, 3'(ch), 7'd0, tdc});
    reg_write(AddrCmd, 32'h1);
  endtask

  task automatic ctrl(bit enable, bit rd_enable, bit expect_err = 1'b0);
    reg_write(AddrCtrl, {30'd0, rd_enable, enable}, '1, expect_err);
  endtask

  task automatic clear(bit expect_err = 1'b0);
    reg_write(AddrCmd, 32'h1, '1, expect_err);
  endtask

  task automatic read_counters();
    for (int i = 0; i < NumCnt; i++) reg_access(1'b0, AddrCounters + 12'(4 * i));
  endtask

  task automatic read_status();
    reg_access(1'b0, AddrStatus);
    reg_access(1'b0, AddrIrqStatus);
  endtask

  // ENGINE
  task automatic engine_setup(int unsigned holdoff, int unsigned threshold = 128);
    u_eng_apb.write(EngLevelA, {16'd0, 8'd0, 8'(threshold)});
    u_eng_apb.write(EngHoldoff, 32'(holdoff));
    u_eng_apb.write(EngApply, 32'h1);
  endtask

  task automatic engine_enable(bit on);
    u_eng_apb.write(EngCtrl, {31'd0, on});
  endtask

  // ADC STREAM
  // The word presented in the cycle after start() carries the base cycle. The stream runs in
  // pattern mode through resets and is started once per run.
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
    align_base  = base & CycleMask;
  endtask

  // Words of cycles first to first + count - 1 are presented invalid.
  function automatic void adc_gap(longint unsigned first, int unsigned count);
    u_adc.gap(first, count);
  endfunction

  // The next word presented carries new_cycle. Pauses not yet taken are dropped.
  task automatic adc_jump(longint unsigned new_cycle);
    @(posedge clk);
    #(TRefFs / 8);
    u_adc.pause_clear();
    adc_pauses.delete();
    u_adc.jump(new_cycle);
    align_cycle = cyc + longint'(u_adc.next_wait());
    align_base  = new_cycle & CycleMask;
  endtask

  // PAUSED WORDS
  // From the word presented in the coming cycle on, one word every `every` cycles.
  task automatic adc_pace(int unsigned every);
    @(posedge clk);
    #(TRefFs / 8);
    u_adc.pace(every);
    adc_pauses.delete();
    adc_every   = (every == 0) ? 1 : every;
    align_cycle = cyc;
    align_base  = u_adc.next_cycle();
  endtask

  // The word with this cycle, not yet presented, comes that many cycles after its pace.
  function automatic void adc_pause(longint unsigned word, int unsigned cycles);
    if (cycles == 0) return;
    adc_pauses[word & CycleMask] = cycles;
    u_adc.pause(word, cycles);
  endfunction

  function automatic longint present_cycle(longint unsigned adc_cycle_value);
    longint offset;
    longint q;
    if (adc_every == 1 && adc_pauses.size() == 0) begin
      return align_cycle + longint'((adc_cycle_value - align_base) & CycleMask);
    end
    offset = signed_cyc(adc_cycle_value - align_base);
    q = align_cycle + offset * adc_every;
    foreach (adc_pauses[word]) begin
      longint at;
      at = signed_cyc(word - align_base);
      if (at > 0 && at <= offset) q += adc_pauses[word];
    end
    return q;
  endfunction

  // Adc cycle of the word presented in testbench cycle c, or with paused words of the first
  // word presented in cycle c or later
  function automatic longint unsigned word_at(longint c);
    longint offset;
    if (adc_every == 1 && adc_pauses.size() == 0) begin
      return (align_base + longint'(c - align_cycle)) & CycleMask;
    end
    offset = (c - align_cycle + adc_every - 1) / adc_every;
    if (c < align_cycle) offset = -((align_cycle - c) / adc_every);
    while (present_cycle(align_base + offset - 1) >= c) offset--;
    return (align_base + offset) & CycleMask;
  endfunction

  // Newest word presented in cycle c or before
  function automatic longint unsigned word_by(longint c);
    longint unsigned word;
    word = word_at(c);
    if (present_cycle(word) > c) word = (word - 1) & CycleMask;
    return word;
  endfunction

  // Adc cycle of a word not yet presented, whether or not the edge that starts the current
  // cycle has updated cyc
  function automatic longint unsigned next_word();
    return word_at(cyc + 2);
  endfunction

  // TRIGGERS
  // Returns the presentation cycle.
  function automatic longint trig_at(longint unsigned sample, int lag);
    longint q;
    q = present_cycle((sample >> 5) & CycleMask);
    u_trig.place(q, lag, sample & IndexMask);
    return q + lag;
  endfunction

  function automatic longint tdc_at(longint unsigned sample, int lag, int unsigned ch,
                                    logic [7:0] ver = '0, bit ovf = 1'b0);
    longint q;
    q = present_cycle((sample >> 5) & CycleMask);
    u_tdc.place(q, lag, sample & IndexMask, ch, ver, ovf);
    return q + lag;
  endfunction

  function automatic void tdc_other(longint cycle, int unsigned ch);
    u_tdc.add(cycle, ch, {$urandom, $urandom, 8'($urandom)}, 8'($urandom), 1'($urandom % 8 == 0));
  endfunction

  // Outcome of the trigger presented in cycle p, -1 when not judged
  function automatic int outcome_of(longint p);
    for (int i = u_sb.model.judge_log.size() - 1; i >= 0; i--) begin
      if (u_sb.model.judge_log[i].p == p) return int'(u_sb.model.judge_log[i].outcome);
    end
    return -1;
  endfunction

  // The model's judgement against the outcome the test built the trigger for
  function automatic void expect_outcome(longint p, outcome_e outcome, string what);
    int seen;
    seen = outcome_of(p);
    if (seen < 0) tb_error($sformatf("%s: trigger of cycle %0d not judged", what, p));
    else if (seen != int'(outcome)) begin
      tb_error($sformatf("%s: trigger of cycle %0d judged %s, built for %s", what, p,
                         outcome_name(outcome_e'(seen)), outcome_name(outcome)));
    end
  endfunction

  // STREAM
  task automatic set_ready(int pct);
    u_axis.ready_hold = (pct >= 100);
    u_axis.ready_pct  = (pct < 0) ? 0 : 32'(pct);
  endtask

  task automatic wait_records(longint unsigned count, int limit = 50000);
    int waited;
    waited = 0;
    while (u_sb.records < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (u_sb.records < count) begin
      tb_error($sformatf("%0d packets after %0d cycles, expected %0d", u_sb.records, limit, count));
    end
  endtask

  // Waits until every complete record has been sent, when RD_ENABLE is set.
  task automatic drain(int limit = 50000);
    int waited;
    waited = 0;
    while ((u_sb.in_pkt || (u_sb.model.rd_enable && u_sb.model.complete() != 0)) && waited < limit)
    begin
      @(posedge clk);
      waited++;
    end
    if (u_sb.in_pkt || (u_sb.model.rd_enable && u_sb.model.complete() != 0)) begin
      tb_error($sformatf("readout not drained after %0d cycles", limit));
    end
    wait_cycles(8);
  endtask

  // TESTS
  `include "ctdc_acq_tests_basic.svh"
  `include "ctdc_acq_tests_regs.svh"
  `include "ctdc_acq_tests_stream.svh"
  `include "ctdc_acq_tests_random.svh"
  `include "ctdc_acq_tests_corner.svh"
  `include "ctdc_acq_tests_review.svh"
  `include "ctdc_acq_tests_system.svh"
  `include "ctdc_acq_tests_dec.svh"

  function automatic void tb_finish();
    int unsigned total;
    string       outcomes;
    u_sb.dump_close();
    total = tb_errors + u_sb.end_check() + u_apb.errors + u_eng_apb.errors + u_axis.errors +
        u_tdc.errors + u_trig.errors;
    if (u_sb.responses < min_responses) begin
      total++;
      $display("ERROR: %0d APB responses checked, the test needs at least %0d", u_sb.responses,
               min_responses);
    end
    if (u_sb.records < min_records) begin
      total++;
      $display("ERROR: %0d packets checked, the test needs at least %0d", u_sb.records,
               min_records);
    end
    outcomes = "";
    for (int i = 0; i < NumOut; i++) begin
      outcomes = {outcomes, $sformatf(" %s %0d", outcome_name(outcome_e'(i)),
                                      u_sb.model.outcome_count[i])};
    end
    $display("%s: %0d cycles, %0d packets (%0d beats) checked, %0d APB responses, %0d resets",
             test_name, edge_count, u_sb.records, u_sb.beats, u_sb.responses, u_sb.resets);
    $display("%s: judged%s; %0d closed, %0d abandoned, %0d aborted, %0d CLEAR", test_name,
             outcomes, u_sb.model.closes, u_sb.model.abandons, u_sb.model.aborts,
             u_sb.model.clears);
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
    tb_plusargs("acq_smoke");
    if ($value$plusargs("DUMP=%s", dump_path)) u_sb.dump_open(dump_path);
    u_sb.verbose = $test$plusargs("VERBOSE");
    apb_rules();
    $display("test %s, seed %0d, NumCh %0d, NumTdc %0d", test_name, seed, NumCh, NumTdc);
    found = 1'b0;
    run_basic_test(test_name, found);
    if (!found) run_regs_test(test_name, found);
    if (!found) run_stream_test(test_name, found);
    if (!found) run_random_test(test_name, found);
`ifdef CTDC_ACQ_CORNER_TESTS
    if (!found) run_corner_test(test_name, found);
`endif
`ifdef CTDC_ACQ_REVIEW_TESTS
    if (!found) run_review_test(test_name, found);
`endif
`ifdef CTDC_ACQ_SYSTEM_TESTS
    if (!found) run_system_test(test_name, found);
`endif
`ifdef CTDC_ACQ_DEC_TESTS
    if (!found) run_dec_test(test_name, found);
`endif
    if (!found) tb_error($sformatf("unknown test %s", test_name));
    wait_cycles(3);
    tb_finish();
  end

endmodule
