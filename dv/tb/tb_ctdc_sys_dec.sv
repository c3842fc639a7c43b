// System testbench of Crescent-TDC and the trigger engine through the decimator to the controller.
module tb_ctdc_sys_dec
  import ctdc_acq_ref_pkg::*;
#(
    parameter int unsigned NumCh  = 8,  // TDC channels, NumTdc of the decimator and the controller
    parameter int unsigned NumEng = 2,
    parameter int unsigned AcqCh  = 4   // ADC channels
);

  timeunit 1fs; timeprecision 1fs;

  localparam longint DefaultMaxCycles = 1_500_000;
  localparam int unsigned FrontLatency = 64;  // La, ADC word after its cycle on the TDC count
  localparam longint InsertionFs = 5_555_555;  // 2.5 core cycles, exact in the 48.24 format
  localparam ctdc_pkg::ts_t InsertionTs = {48'd2, 24'h80_0000};
  localparam int unsigned TdcLag = 74 + 3;  // Lt: 74 plus the insertion offset rounded up
  localparam int unsigned TdcDelay = TdcLag - FrontLatency + 5;
  localparam int unsigned EngDelay = EngineLag + 5;
  localparam int unsigned FifoRecords = ctdc_ref_pkg::ref_fifo_depth(NumCh);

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

  // CRESCENT-TDC
  logic                 [NumCh-1:0] trig_arm;
  logic                 [NumCh-1:0] cal_arm;
  ctdc_pkg::tag_t                   tag;
  logic                             mon_strobe;
  ctdc_pkg::macro_res_t [NumCh-1:0] macro_res;
  ctdc_ref_pkg::truth_t [NumCh-1:0] truth;
  logic                             mon_valid;
  ctdc_pkg::mon_count_t [NumCh-1:0] mon_count;
  ctdc_pkg::tp_lane_t   [NumCh-1:0] tp;
  ctdc_pkg::cyc_t                   cycle_cnt;
  logic                             tdc_tvalid;
  logic                             tdc_tready;
  logic                 [    127:0] tdc_tdata;
  logic                             tdc_tlast;
  logic                             tdc_psel;
  logic                             tdc_penable;
  logic                             tdc_pwrite;
  logic                 [     11:0] tdc_paddr;
  logic                 [     31:0] tdc_pwdata;
  logic                 [      3:0] tdc_pstrb;
  logic                 [      2:0] tdc_pprot;
  logic                 [     31:0] tdc_prdata;
  logic                             tdc_pready;
  logic                             tdc_pslverr;
  logic                             tdc_irq;

  ctdc_top #(
      .NumCh (NumCh),
      .NumEng(NumEng)
  ) u_tdc (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .trig_arm_o   (trig_arm),
      .cal_arm_o    (cal_arm),
      .tag_o        (tag),
      .mon_strobe_o (mon_strobe),
      .macro_res_i  (macro_res),
      .mon_valid_i  (mon_valid),
      .mon_count_i  (mon_count),
      .tp_o         (tp),
      .cycle_o      (cycle_cnt),
      .axis_tvalid_o(tdc_tvalid),
      .axis_tready_i(tdc_tready),
      .axis_tdata_o (tdc_tdata),
      .axis_tlast_o (tdc_tlast),
      .psel_i       (tdc_psel),
      .penable_i    (tdc_penable),
      .pwrite_i     (tdc_pwrite),
      .paddr_i      (tdc_paddr),
      .pwdata_i     (tdc_pwdata),
      .pstrb_i      (tdc_pstrb),
      .pprot_i      (tdc_pprot),
      .prdata_o     (tdc_prdata),
      .pready_o     (tdc_pready),
      .pslverr_o    (tdc_pslverr),
      .irq_o        (tdc_irq)
  );

  ctdc_macro_bfm #(
      .NumCh(NumCh)
  ) u_macro (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cycle_i     (cyc),
      .trig_arm_i  (trig_arm),
      .cal_arm_i   (cal_arm),
      .tag_i       (tag),
      .mon_strobe_i(mon_strobe),
      .macro_res_o (macro_res),
      .truth_o     (truth),
      .mon_valid_o (mon_valid),
      .mon_count_o (mon_count)
  );

  ctdc_apb_bfm u_tdc_apb (
      .clk_i    (clk),
      .cycle_i  (cyc),
      .psel_o   (tdc_psel),
      .penable_o(tdc_penable),
      .pwrite_o (tdc_pwrite),
      .paddr_o  (tdc_paddr),
      .pwdata_o (tdc_pwdata),
      .pstrb_o  (tdc_pstrb),
      .pprot_o  (tdc_pprot),
      .prdata_i (tdc_prdata),
      .pready_i (tdc_pready),
      .pslverr_i(tdc_pslverr)
  );

  ctdc_axis_sink u_tdc_axis (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycle_i (cyc),
      .tvalid_i(tdc_tvalid),
      .tready_o(tdc_tready),
      .tdata_i (tdc_tdata),
      .tlast_i (tdc_tlast)
  );

  ctdc_scoreboard #(
      .NumCh    (NumCh),
      .FifoDepth(FifoRecords)
  ) u_tdc_sb (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cycle_i      (cyc),
      .macro_res_i  (macro_res),
      .truth_i      (truth),
      .trig_arm_i   (trig_arm),
      .cal_arm_i    (cal_arm),
      .tag_i        (tag),
      .mon_strobe_i (mon_strobe),
      .tp_i         (tp),
      .cycle_cnt_i  (cycle_cnt),
      .axis_tvalid_i(tdc_tvalid),
      .axis_tready_i(tdc_tready),
      .axis_tdata_i (tdc_tdata),
      .axis_tlast_i (tdc_tlast),
      .irq_i        (tdc_irq),
      .psel_i       (tdc_psel),
      .penable_i    (tdc_penable),
      .pwrite_i     (tdc_pwrite),
      .paddr_i      (tdc_paddr),
      .pwdata_i     (tdc_pwdata),
      .pstrb_i      (tdc_pstrb),
      .prdata_i     (tdc_prdata),
      .pready_i     (tdc_pready),
      .pslverr_i    (tdc_pslverr)
  );

  // FULL-RATE ADC WORDS
  logic                             adc_valid;
  ctdc_pkg::cyc_t                   adc_cycle;
  ctdc_trig_pkg::word_t [AcqCh-1:0] adc_word;

  ctdc_sys_adc #(
      .NumCh       (AcqCh),
      .NumTdc      (NumCh),
      .FrontLatency(FrontLatency)
  ) u_adc (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cycle_i    (cyc),
      .cnt_i      (cycle_cnt),
      .res_i      (macro_res),
      .truth_i    (truth),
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
      .NumCh(AcqCh)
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

  // An accepted APPLY is answered once its marked word has been judged.
  initial u_eng_apb.add_wait_rule(ctdc_trig_pkg::RegApply, ctdc_trig_pkg::RegApply, 1, 8);

  // ACQUISITION DECIMATOR
  logic                             dec_valid;
  ctdc_pkg::cyc_t                   dec_cycle;
  ctdc_trig_pkg::word_t [AcqCh-1:0] dec_word;
  ctdc_pkg::tp_lane_t   [NumCh-1:0] dec_tp;
  ctdc_trig_pkg::trig_rec_t         dec_trig;
  logic                             dec_psel;
  logic                             dec_penable;
  logic                             dec_pwrite;
  logic                 [     11:0] dec_paddr;
  logic                 [     31:0] dec_pwdata;
  logic                 [      3:0] dec_pstrb;
  logic                 [      2:0] dec_pprot;
  logic                 [     31:0] dec_prdata;
  logic                             dec_pready;
  logic                             dec_pslverr;
  logic                             dec_irq;

  ctdc_dec_top #(
      .NumCh (AcqCh),
      .NumTdc(NumCh)
  ) u_dec (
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
      .psel_i     (dec_psel),
      .penable_i  (dec_penable),
      .pwrite_i   (dec_pwrite),
      .paddr_i    (dec_paddr),
      .pwdata_i   (dec_pwdata),
      .pstrb_i    (dec_pstrb),
      .pprot_i    (dec_pprot),
      .prdata_o   (dec_prdata),
      .pready_o   (dec_pready),
      .pslverr_o  (dec_pslverr),
      .irq_o      (dec_irq)
  );

  ctdc_apb_bfm u_dec_apb (
      .clk_i    (clk),
      .cycle_i  (cyc),
      .psel_o   (dec_psel),
      .penable_o(dec_penable),
      .pwrite_o (dec_pwrite),
      .paddr_o  (dec_paddr),
      .pwdata_o (dec_pwdata),
      .pstrb_o  (dec_pstrb),
      .pprot_o  (dec_pprot),
      .prdata_i (dec_prdata),
      .pready_i (dec_pready),
      .pslverr_i(dec_pslverr)
  );

  ctdc_dec_scoreboard #(
      .NumCh (AcqCh),
      .NumTdc(NumCh)
  ) u_dec_sb (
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
      .psel_i     (dec_psel),
      .penable_i  (dec_penable),
      .pwrite_i   (dec_pwrite),
      .paddr_i    (dec_paddr),
      .pwdata_i   (dec_pwdata),
      .pstrb_i    (dec_pstrb),
      .prdata_i   (dec_prdata),
      .pready_i   (dec_pready),
      .pslverr_i  (dec_pslverr),
      .irq_i      (dec_irq)
  );

  // ACQUISITION CONTROLLER
  logic                    axis_tvalid;
  logic                    axis_tready;
  logic     [TdataW-1:0]   axis_tdata;
  logic     [TuserW-1:0]   axis_tuser;
  logic                    axis_tlast;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic     [      11:0]   paddr;
  logic     [      31:0]   pwdata;
  logic     [       3:0]   pstrb;
  logic     [       2:0]   pprot;
  logic     [      31:0]   prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;

  ctdc_acq_top #(
      .NumCh (AcqCh),
      .NumTdc(NumCh)
  ) u_acq (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .adc_valid_i  (dec_valid),
      .adc_cycle_i  (dec_cycle),
      .adc_word_i   (dec_word),
      .tp_i         (dec_tp),
      .trig_i       (dec_trig),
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
      .NumCh (AcqCh),
      .NumTdc(NumCh)
  ) u_sb (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cycle_i    (cyc),
      .adc_valid_i(dec_valid),
      .adc_cycle_i(dec_cycle),
      .adc_word_i (dec_word),
      .tp_i       (dec_tp),
      .trig_i     (dec_trig),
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

  int unsigned min_records = 1;  // packets the test must see checked

  function automatic void tb_reset_begin();
    u_adc.stop();
  endfunction

  // The ADC words start again from the test, after reset.
  function automatic void tb_reset_end();
  endfunction

  // TESTS
  `include "ctdc_sys_dec_tests.svh"

  function automatic void tb_finish();
    int unsigned total;
    string       outcomes;
    u_tdc_sb.end_check();
    total = tb_errors + u_tdc_sb.errors + u_sb.end_check() + u_dec_sb.end_check() + u_apb.errors
        + u_tdc_apb.errors + u_eng_apb.errors + u_dec_apb.errors + u_axis.errors
        + u_tdc_axis.errors + u_adc.errors;
    if (sd_checked < min_records) begin
      total++;
      $display("ERROR: %0d packets checked against the full-rate samples, the test needs %0d",
               sd_checked, min_records);
    end
    outcomes = "";
    for (int i = 0; i < NumOut; i++) begin
      outcomes = {outcomes, $sformatf(" %s %0d", outcome_name(outcome_e'(i)),
                                      u_sb.model.outcome_count[i])};
    end
    $display("%s: %0d cycles, %0d TDC events checked, %0d decimated words checked, %0d lanes converted, %0d packets (%0d beats) checked",
             test_name, edge_count, u_tdc_sb.events, u_dec_sb.words, sd_lanes, u_sb.records,
             u_sb.beats);
    $display("%s: judged%s; %0d closed, %0d abandoned, %0d aborted", test_name, outcomes,
             u_sb.model.closes, u_sb.model.abandons, u_sb.model.aborts);
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", total);
      $fatal(1, "%s failed", test_name);
    end
  endfunction

  initial begin
    bit found;
    tb_plusargs("sys_dec_sample");
    // The words reach the controller decimated, so its model takes the samples as presented.
    u_sb.pattern_check = 1'b0;
    u_sb.verbose = $test$plusargs("VERBOSE");
    $display("test %s, seed %0d, TDC NumCh %0d NumEng %0d, ADC channels %0d", test_name, seed,
             NumCh, NumEng, AcqCh);
    found = 1'b0;
    run_sys_dec_test(test_name, found);
    if (!found) tb_error($sformatf("unknown test %s", test_name));
    wait_cycles(3);
    tb_finish();
  end

endmodule
