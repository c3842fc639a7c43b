// Top-level testbench of Crescent-TDC.
module tb_ctdc
  import ctdc_pkg::*;
  import ctdc_ref_pkg::*;
#(
    parameter int unsigned NumCh  = 8,
    parameter int unsigned NumEng = 2
);

  timeunit 1fs; timeprecision 1fs;

  localparam int unsigned FifoRecords = ref_fifo_depth(NumCh);
  localparam int unsigned FifoDepth = FifoRecords / FifoConfigUnit;  // as CONFIG reports it
  localparam longint DefaultMaxCycles = 2_000_000;
  localparam logic [31:0] SpecId = 32'h4354_0100;  // ID: block code "CT", version 1.0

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
  logic       [     NumCh-1:0] trig_arm;
  logic       [     NumCh-1:0] cal_arm;
  tag_t                        tag;
  logic                        mon_strobe;
  macro_res_t [     NumCh-1:0] macro_res;
  truth_t     [     NumCh-1:0] truth;
  logic                        mon_valid;
  mon_count_t [     NumCh-1:0] mon_count;
  tp_lane_t   [     NumCh-1:0] tp;
  cyc_t                        cycle_cnt;
  logic                        axis_tvalid;
  logic                        axis_tready;
  logic       [   StreamW-1:0] axis_tdata;
  logic                        axis_tlast;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic       [  ApbAddrW-1:0] paddr;
  logic       [  ApbDataW-1:0] pwdata;
  logic       [ApbDataW/8-1:0] pstrb;
  logic       [           2:0] pprot;
  logic       [  ApbDataW-1:0] prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        irq;

  ctdc_top #(
      .NumCh (NumCh),
      .NumEng(NumEng)
  ) u_dut (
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
      .axis_tvalid_o(axis_tvalid),
      .axis_tready_i(axis_tready),
      .axis_tdata_o (axis_tdata),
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

  // MODELS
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

  // LUT_DATA and the edge registers wait for the window.
  initial begin
    u_apb.add_wait_rule(RegLutData, RegLutData, 2, u_apb.max_wait);
    u_apb.add_wait_rule(RegEdgeKLo, RegEdgeStep, 2, u_apb.max_wait);
  end

  ctdc_axis_sink u_axis (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycle_i (cyc),
      .tvalid_i(axis_tvalid),
      .tready_o(axis_tready),
      .tdata_i (axis_tdata),
      .tlast_i (axis_tlast)
  );

  ctdc_scoreboard #(
      .NumCh    (NumCh),
      .FifoDepth(FifoRecords)
  ) u_sb (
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
      .axis_tvalid_i(axis_tvalid),
      .axis_tready_i(axis_tready),
      .axis_tdata_i (axis_tdata),
      .axis_tlast_i (axis_tlast),
      .irq_i        (irq),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .prdata_i     (prdata),
      .pready_i     (pready),
      .pslverr_i    (pslverr)
  );

  // TEST SUPPORT
  `include "ctdc_tb_support.svh"

  // The models follow rst_n themselves.
  function automatic void tb_reset_begin();
  endfunction

  function automatic void tb_reset_end();
  endfunction

  task automatic wait_init(int limit = 3 * InitCycles);
    logic   [31:0] status;
    longint        start;
    start = cyc;
    do begin
      u_apb.read(RegStatus, status);
      if (cyc - start > limit) begin
        tb_error("STATUS.INIT_DONE never set");
        break;
      end
    end while (!status[StatusInitDone]);
  endtask

  task automatic tb_start(logic [NumCh-1:0] trig_mask);
    tb_reset();
    wait_init();
    u_apb.write(RegTrigEn, 32'(trig_mask));
  endtask

  // Waits until every accepted trigger has been presented and the stream has emptied. A result
  // leaves the macro model one edge before the scoreboard sees it, so the quiet state must hold
  // for two edges in a row.
  function automatic bit quiet();
    return u_macro.idle() && u_sb.in_flight() == 0 && u_sb.stream.expect_q.size() == 0;
  endfunction

  task automatic drain(int limit = 4000);
    int waited;
    int quiet_edges;
    waited = 0;
    quiet_edges = 0;
    while (quiet_edges < 2 && waited < limit) begin
      @(posedge clk);
      waited++;
      quiet_edges = quiet() ? quiet_edges + 1 : 0;
    end
    if (waited >= limit) begin
      tb_error($sformatf(
               "not drained after %0d cycles: %0d events in flight, %0d groups unlogged",
               limit,
               u_sb.in_flight(),
               u_sb.stream.expect_q.size()
               ));
    end
  endtask

  // TESTS
  `include "ctdc_tests_trigger.svh"
  `include "ctdc_tests_cal.svh"
  `include "ctdc_tests_stream.svh"
  `include "ctdc_tests_regs.svh"
  `include "ctdc_tests_cover.svh"
  `include "ctdc_tests_review.svh"
  `include "ctdc_tests_load.svh"

  function automatic void tb_finish();
    int unsigned total;
    u_sb.end_check();
    total = tb_errors + u_sb.errors + u_apb.errors + u_axis.errors;
    $display("%s: %0d cycles, %0d triggers accepted, %0d events checked, latency 72 on %0d",
             test_name, edge_count, u_sb.accepted, u_sb.events, u_sb.latency_hist[Latency]);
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
    tb_plusargs("latency");
    $display("test %s, seed %0d, NumCh %0d, NumEng %0d", test_name, seed, NumCh, NumEng);
    found = 1'b0;
    run_trigger_test(test_name, found);
    if (!found) run_cal_test(test_name, found);
    if (!found) run_stream_test(test_name, found);
    if (!found) run_regs_test(test_name, found);
    if (!found) run_cover_test(test_name, found);
    if (!found) run_review_test(test_name, found);
    if (!found) run_load_test(test_name, found);
    if (!found) tb_error($sformatf("unknown test %s", test_name));
    tb_finish();
  end

endmodule
