// APB registers, arming, calibration scheduling and interrupts.
module ctdc_seq
  import ctdc_pkg::*;
#(
    parameter int unsigned NumCh  = 8,
    parameter int unsigned NumEng = 2
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       psel_i,
    input  logic                                       penable_i,
    input  logic                                       pwrite_i,
    input  logic            [  ApbAddrW-1:0]           paddr_i,
    input  logic            [  ApbDataW-1:0]           pwdata_i,
    input  logic            [ApbDataW/8-1:0]           pstrb_i,
    input  logic            [           2:0]           pprot_i,
    output logic            [  ApbDataW-1:0]           prdata_o,
    output logic                                       pready_o,
    output logic                                       pslverr_o,
    output logic                                       irq_o,
    input  logic                                       init_done_i,
    input  cyc_t                                       cnt_i,
    output logic            [     NumCh-1:0]           trig_arm_o,
    output logic            [     NumCh-1:0]           cal_arm_o,
    input  logic            [     NumCh-1:0]           trig_seen_i,
    input  logic            [     NumCh-1:0][AgeW-1:0] trig_age_i,
    input  logic            [     NumCh-1:0]           err_age_i,
    input  logic            [     NumCh-1:0]           err_pend_i,
    input  logic            [     NumCh-1:0]           cal_stray_i,
    output ch_t             [    NumEng-1:0]           eng_ch_o,
    output logic            [    NumEng-1:0]           eng_start_o,
    input  logic            [    NumEng-1:0]           hist_idle_i,
    input  logic            [    NumEng-1:0]           hist_collect_i,
    input  logic            [    NumEng-1:0]           hist_done_i,
    input  logic            [    NumEng-1:0]           hist_abort_i,
    input  logic            [    NumEng-1:0]           hist_excess_i,
    input  cal_result_t     [    NumEng-1:0]           cal_result_i,
    output logic            [        MW-1:0]           cal_m_o,
    output logic            [ BinShiftW-1:0]           bin_shift_o,
    output logic            [  TimeoutW-1:0]           cal_timeout_o,
    output logic            [     SpanW-1:0]           span_min_o,
    output logic            [     SpanW-1:0]           span_max_o,
    output logic            [     NumCh-1:0]           cal_start_o,
    output logic            [     NumCh-1:0]           swap_req_o,
    input  logic            [     NumCh-1:0]           swap_i,
    output logic            [     NumCh-1:0]           shadow_loaded_o,
    input  logic            [     NumCh-1:0]           active_bank_i,
    input  ver_t            [     NumCh-1:0]           version_i,
    input  logic            [     NumCh-1:0]           shadow_valid_i,
    input  logic            [     NumCh-1:0]           check_busy_i,
    input  logic            [     NumCh-1:0]           check_fail_i,
    output lut_window_req_t                            win_req_o,
    input  logic                                       win_ack_i,
    input  lut_word_t                                  win_rdata_i,
    output logic                                       drift_en_o,
    input  gain_t           [     NumCh-1:0]           gain_i,
    input  logic            [     NumCh-1:0]           gain_ready_i,
    input  logic            [     NumCh-1:0]           no_ref_i,
    input  logic            [     NumCh-1:0]           drift_fault_i,
    output vref_write_t                                vref_wr_o,
    input  vref_t           [     NumCh-1:0][     1:0] vref_i,
    output rebase_req_t                                rebase_req_o,
    input  logic                                       rebase_applied_i,
    input  logic                                       rebase_busy_i,
    input  logic            [         ChW:0]           drop_events_i
);
  `include "ctdc_assert.svh"

  logic [NumCh-1:0] trig_en;
  logic [NumCh-1:0] cal_en;
  logic [HoldoffW-1:0] holdoff;
  logic auto_swap;
  logic [NumCh-1:0] swap_cmd;
  logic [NumCh-1:0] load_cmd;
  logic [NumCh-1:0] unload;
  logic [NumCh-1:0] hold;
  logic [NumCh-1:0] cal_quiet;
  logic [NumCh-1:0] collect;
  cal_state_e [NumEng-1:0][NumCh-1:0] eng_cal_state;
  logic [NumEng-1:0][NumCh-1:0] eng_cal_start;
  logic [NumEng-1:0][NumCh-1:0] eng_swap_req;
  cal_state_e [NumCh-1:0] cal_state;
  logic unused_prot;

  assign unused_prot = ^pprot_i;

  // REGISTERS
  ctdc_regs #(
      .NumCh (NumCh),
      .NumEng(NumEng)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .init_done_i     (init_done_i),
      .cnt_i           (cnt_i),
      .err_age_i       (err_age_i),
      .err_pend_i      (err_pend_i),
      .cal_stray_i     (cal_stray_i),
      .hist_excess_i   (hist_excess_i),
      .drop_events_i   (drop_events_i),
      .hist_abort_i    (hist_abort_i),
      .cal_result_i    (cal_result_i),
      .eng_ch_i        (eng_ch_o),
      .cal_state_i     (cal_state),
      .swap_i          (swap_i),
      .swap_req_i      (swap_req_o),
      .active_bank_i   (active_bank_i),
      .version_i       (version_i),
      .shadow_valid_i  (shadow_valid_i),
      .check_busy_i    (check_busy_i),
      .check_fail_i    (check_fail_i),
      .gain_ready_i    (gain_ready_i),
      .no_ref_i        (no_ref_i),
      .drift_fault_i   (drift_fault_i),
      .gain_i          (gain_i),
      .trig_en_o       (trig_en),
      .cal_en_o        (cal_en),
      .holdoff_o       (holdoff),
      .auto_swap_o     (auto_swap),
      .drift_en_o      (drift_en_o),
      .cal_m_o         (cal_m_o),
      .bin_shift_o     (bin_shift_o),
      .cal_timeout_o   (cal_timeout_o),
      .span_min_o      (span_min_o),
      .span_max_o      (span_max_o),
      .swap_cmd_o      (swap_cmd),
      .load_cmd_o      (load_cmd),
      .unload_o        (unload),
      .hold_o          (hold),
      .shadow_loaded_o (shadow_loaded_o),
      .win_req_o       (win_req_o),
      .win_ack_i       (win_ack_i),
      .win_rdata_i     (win_rdata_i),
      .vref_wr_o       (vref_wr_o),
      .vref_i          (vref_i),
      .rebase_req_o    (rebase_req_o),
      .rebase_applied_i(rebase_applied_i),
      .rebase_busy_i   (rebase_busy_i)
  );

  // ARMING
  for (genvar c = 0; c < NumCh; c++) begin : gen_arm
    localparam int unsigned Engine = c % NumEng;

    assign collect[c] = hist_collect_i[Engine] && eng_ch_o[Engine] == ch_t'(c);

    ctdc_arm u_arm (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .init_done_i(init_done_i),
        .trig_en_i  (trig_en[c]),
        .holdoff_i  (holdoff),
        .trig_seen_i(trig_seen_i[c]),
        .trig_age_i (trig_age_i[c]),
        .collect_i  (collect[c]),
        .trig_arm_o (trig_arm_o[c]),
        .cal_arm_o  (cal_arm_o[c]),
        .cal_quiet_o(cal_quiet[c])
    );
  end

  // SCHEDULERS
  for (genvar e = 0; e < NumEng; e++) begin : gen_sched
    ctdc_sched #(
        .NumCh (NumCh),
        .NumEng(NumEng),
        .Engine(e)
    ) u_sched (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .init_done_i   (init_done_i),
        .auto_swap_i   (auto_swap),
        .cal_en_i      (cal_en),
        .hold_i        (hold),
        .load_i        (load_cmd),
        .unload_i      (unload),
        .swap_cmd_i    (swap_cmd),
        .cal_quiet_i   (cal_quiet),
        .shadow_valid_i(shadow_valid_i),
        .check_busy_i  (check_busy_i),
        .check_fail_i  (check_fail_i),
        .gain_ready_i  (gain_ready_i),
        .swap_i        (swap_i),
        .hist_idle_i   (hist_idle_i[e]),
        .hist_done_i   (hist_done_i[e]),
        .hist_abort_i  (hist_abort_i[e]),
        .result_valid_i(cal_result_i[e].valid),
        .result_pass_i (cal_result_i[e].pass),
        .result_ch_i   (cal_result_i[e].ch),
        .eng_ch_o      (eng_ch_o[e]),
        .eng_start_o   (eng_start_o[e]),
        .cal_start_o   (eng_cal_start[e]),
        .swap_req_o    (eng_swap_req[e]),
        .cal_state_o   (eng_cal_state[e])
    );
  end

  // Each channel takes its engine's bits.
  for (genvar c = 0; c < NumCh; c++) begin : gen_channel
    assign cal_start_o[c] = eng_cal_start[c%NumEng][c];
    assign swap_req_o[c]  = eng_swap_req[c%NumEng][c];
    assign cal_state[c]   = eng_cal_state[c%NumEng][c];
  end

  // ASSERTIONS
  `CTDC_ASSERT(ArmsExclusive_A, (trig_arm_o & cal_arm_o) == '0)
  `CTDC_ASSERT(SwapNeedsTable_A, (swap_req_o & ~(shadow_valid_i & gain_ready_i)) == '0)
  `CTDC_ASSERT(NoStartChecking_A, (cal_start_o & check_busy_i) == '0)
  `CTDC_ASSERT(StartPairs_A, $countones(cal_start_o) == $countones(eng_start_o))
  `CTDC_ASSERT_KNOWN(OutputsKnown_A, {trig_arm_o, cal_arm_o, eng_start_o, cal_start_o, swap_req_o,
                                      shadow_loaded_o, win_req_o.valid, vref_wr_o.valid,
                                      rebase_req_o.valid})

endmodule
