// Crescent-TDC trigger interpolator, top level.
module ctdc_top
  import ctdc_pkg::*;
#(
  parameter int unsigned NumCh  = 8,
  parameter int unsigned NumEng = 2
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // MACRO
  output logic           [NumCh-1:0]        trig_arm_o,
  output logic           [NumCh-1:0]        cal_arm_o,
  output tag_t                              tag_o,
  output logic                              mon_strobe_o,
  input  macro_res_t     [NumCh-1:0]        macro_res_i,
  input  logic                              mon_valid_i,
  input  mon_count_t     [NumCh-1:0]        mon_count_i,

  // TRIGGER POSITION
  output tp_lane_t       [NumCh-1:0]        tp_o,
  output cyc_t                              cycle_o,

  // STREAM LOG
  output logic                              axis_tvalid_o,
  input  logic                              axis_tready_i,
  output logic           [StreamW-1:0]      axis_tdata_o,
  output logic                              axis_tlast_o,

  // APB4
  input  logic                              psel_i,
  input  logic                              penable_i,
  input  logic                              pwrite_i,
  input  logic           [ApbAddrW-1:0]     paddr_i,
  input  logic           [ApbDataW-1:0]     pwdata_i,
  input  logic           [ApbDataW/8-1:0]   pstrb_i,
  input  logic           [2:0]              pprot_i,
  output logic           [ApbDataW-1:0]     prdata_o,
  output logic                              pready_o,
  output logic                              pslverr_o,
  output logic                              irq_o
);

  `include "ctdc_assert.svh"

  // BUILD CHECKS
  if (NumCh != 2 && NumCh != 4 && NumCh != 8) begin : gen_bad_ch
    $error("NumCh must be 2, 4 or 8");
  end
  if (NumEng < 1 || NumEng > MaxEng || NumEng > NumCh) begin : gen_bad_eng
    $error("NumEng must be 1 or 2 and no more than NumCh");
  end
  if (path_latency(NumCh) != Latency) begin : gen_bad_latency
    $error("trigger path does not total 72 cycles from capture");
  end

  // RESET
  logic rst_n;

  ctdc_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // INTERCONNECT
  logic                          init_done;
  logic                          lut_init_done;
  cyc_t                          cnt;
  logic                          cnt_load;
  cyc_t                          cnt_load_value;

  lookup_req_t  [NumCh-1:0]      lookup;
  interval_lane_t [NumCh-1:0]    interval_lane;
  frac_lane_t   [NumCh-1:0]      frac_lane;

  logic         [NumCh-1:0]      trig_seen;
  logic         [NumCh-1:0][AgeW-1:0] trig_age;
  logic         [NumCh-1:0]      err_age;
  logic         [NumCh-1:0]      err_pend;
  logic         [NumCh-1:0]      cal_stray;

  ch_t          [NumEng-1:0]     eng_ch;
  logic         [NumEng-1:0]     eng_start;
  cal_hit_t     [NumEng-1:0]     cal_hit;
  logic         [NumEng-1:0]     hist_idle;
  logic         [NumEng-1:0]     hist_clear_done;
  logic         [NumEng-1:0]     hist_collect;
  logic         [NumEng-1:0]     hist_hit;
  logic         [NumEng-1:0]     hist_done;
  logic         [NumEng-1:0]     hist_sat;
  logic         [NumEng-1:0]     hist_abort;
  logic         [NumEng-1:0]     hist_excess;
  logic         [NumEng-1:0][MW-1:0] hist_m;
  hist_bin_t    [NumEng-1:0]     hist_bin;
  lut_write_t   [NumEng-1:0]     eng_wr;
  cal_result_t  [NumEng-1:0]     cal_result;

  logic         [MW-1:0]         cal_m;
  logic         [BinShiftW-1:0]  bin_shift;
  logic         [TimeoutW-1:0]   cal_timeout;
  logic         [SpanW-1:0]      span_min;
  logic         [SpanW-1:0]      span_max;
  logic                          win_tick;
  logic                          drift_en;

  gain_t        [NumCh-1:0]      gain;
  logic         [NumCh-1:0]      gain_ready;
  logic         [NumCh-1:0]      no_ref;
  logic         [NumCh-1:0]      drift_fault;
  vref_write_t                   vref_wr;
  vref_t        [NumCh-1:0][1:0] vref;

  logic         [NumCh-1:0]      cal_start;
  logic         [NumCh-1:0]      swap_req;
  logic         [NumCh-1:0]      swap;
  logic         [NumCh-1:0]      shadow_loaded;
  logic         [NumCh-1:0]      active_bank;
  ver_t         [NumCh-1:0]      version;
  logic         [NumCh-1:0]      shadow_valid;
  logic         [NumCh-1:0]      check_busy;
  logic         [NumCh-1:0]      check_fail;
  lut_window_req_t               win_req;
  logic                          win_ack;
  lut_word_t                     win_rdata;

  rebase_req_t                   rebase_req;
  logic                          rebase_applied;
  logic                          rebase_busy;
  logic         [ChW:0]          drop_events;

  // Initialization ends when the nominal fill and every histogram clear pass are done.
  assign init_done = lut_init_done & (&hist_clear_done);

  // UNITS
  ctdc_ingress #(
    .NumCh (NumCh),
    .NumEng(NumEng)
  ) u_ingress (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .init_done_i     (init_done),
    .macro_res_i     (macro_res_i),
    .tag_o           (tag_o),
    .cnt_load_i      (cnt_load),
    .cnt_load_value_i(cnt_load_value),
    .cnt_o           (cnt),
    .lookup_o        (lookup),
    .trig_seen_o     (trig_seen),
    .trig_age_o      (trig_age),
    .eng_ch_i        (eng_ch),
    .cal_hit_o       (cal_hit),
    .err_age_o       (err_age),
    .err_pend_o      (err_pend),
    .cal_stray_o     (cal_stray)
  );

  ctdc_lut #(
    .NumCh (NumCh),
    .NumEng(NumEng)
  ) u_lut (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .init_done_o    (lut_init_done),
    .lookup_i       (lookup),
    .gain_i         (gain),
    .lane_o         (interval_lane),
    .eng_ch_i       (eng_ch),
    .eng_wr_i       (eng_wr),
    .cal_result_i   (cal_result),
    .cal_start_i    (cal_start),
    .swap_req_i     (swap_req),
    .swap_o         (swap),
    .shadow_loaded_i(shadow_loaded),
    .active_bank_o  (active_bank),
    .version_o      (version),
    .shadow_valid_o (shadow_valid),
    .check_busy_o   (check_busy),
    .check_fail_o   (check_fail),
    .win_req_i      (win_req),
    .win_ack_o      (win_ack),
    .win_rdata_o    (win_rdata)
  );

  ctdc_drift #(
    .NumCh (NumCh),
    .NumEng(NumEng)
  ) u_drift (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .init_done_i   (init_done),
    .mon_strobe_o  (mon_strobe_o),
    .win_tick_o    (win_tick),
    .mon_valid_i   (mon_valid_i),
    .mon_count_i   (mon_count_i),
    .drift_en_i    (drift_en),
    .lane_i        (interval_lane),
    .lane_o        (frac_lane),
    .gain_o        (gain),
    .active_bank_i (active_bank),
    .shadow_valid_i(shadow_valid),
    .swap_i        (swap),
    .eng_ch_i      (eng_ch),
    .eng_collect_i (hist_collect),
    .eng_hit_i     (hist_hit),
    .eng_done_i    (hist_done),
    .eng_sat_i     (hist_sat),
    .eng_abort_i   (hist_abort),
    .eng_m_i       (hist_m),
    .gain_ready_o  (gain_ready),
    .no_ref_o      (no_ref),
    .drift_fault_o (drift_fault),
    .vref_wr_i     (vref_wr),
    .vref_o        (vref)
  );

  ctdc_merge #(
    .NumCh(NumCh)
  ) u_merge (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .lane_i          (frac_lane),
    .cnt_i           (cnt),
    .rebase_req_i    (rebase_req),
    .rebase_applied_o(rebase_applied),
    .rebase_busy_o   (rebase_busy),
    .cnt_load_o      (cnt_load),
    .cnt_load_value_o(cnt_load_value),
    .tp_o            (tp_o),
    .axis_tvalid_o   (axis_tvalid_o),
    .axis_tready_i   (axis_tready_i),
    .axis_tdata_o    (axis_tdata_o),
    .axis_tlast_o    (axis_tlast_o),
    .drop_events_o   (drop_events)
  );

  for (genvar e = 0; e < NumEng; e++) begin : gen_engine
    ctdc_hist u_hist (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_done_o(hist_clear_done[e]),
      .idle_o      (hist_idle[e]),
      .start_i     (eng_start[e]),
      .m_i         (cal_m),
      .bin_shift_i (bin_shift),
      .timeout_i   (cal_timeout),
      .win_tick_i  (win_tick),
      .hit_i       (cal_hit[e]),
      .collect_o   (hist_collect[e]),
      .hit_o       (hist_hit[e]),
      .done_o      (hist_done[e]),
      .sat_o       (hist_sat[e]),
      .abort_o     (hist_abort[e]),
      .excess_o    (hist_excess[e]),
      .m_o         (hist_m[e]),
      .bin_o       (hist_bin[e])
    );

    ctdc_cdf u_cdf (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .m_i       (hist_m[e]),
      .ch_i      (eng_ch[e]),
      .sat_i     (hist_sat[e]),
      .span_min_i(span_min),
      .span_max_i(span_max),
      .bin_i     (hist_bin[e]),
      .lut_wr_o  (eng_wr[e]),
      .result_o  (cal_result[e])
    );
  end

  ctdc_seq #(
    .NumCh (NumCh),
    .NumEng(NumEng)
  ) u_seq (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pwrite_i         (pwrite_i),
    .paddr_i          (paddr_i),
    .pwdata_i         (pwdata_i),
    .pstrb_i          (pstrb_i),
    .pprot_i          (pprot_i),
    .prdata_o         (prdata_o),
    .pready_o         (pready_o),
    .pslverr_o        (pslverr_o),
    .irq_o            (irq_o),
    .init_done_i      (init_done),
    .cnt_i            (cnt),
    .trig_arm_o       (trig_arm_o),
    .cal_arm_o        (cal_arm_o),
    .trig_seen_i      (trig_seen),
    .trig_age_i       (trig_age),
    .err_age_i        (err_age),
    .err_pend_i       (err_pend),
    .cal_stray_i      (cal_stray),
    .eng_ch_o         (eng_ch),
    .eng_start_o      (eng_start),
    .hist_idle_i      (hist_idle),
    .hist_collect_i   (hist_collect),
    .hist_done_i      (hist_done),
    .hist_abort_i     (hist_abort),
    .hist_excess_i    (hist_excess),
    .cal_result_i     (cal_result),
    .cal_m_o          (cal_m),
    .bin_shift_o      (bin_shift),
    .cal_timeout_o    (cal_timeout),
    .span_min_o       (span_min),
    .span_max_o       (span_max),
    .cal_start_o      (cal_start),
    .swap_req_o       (swap_req),
    .swap_i           (swap),
    .shadow_loaded_o  (shadow_loaded),
    .active_bank_i    (active_bank),
    .version_i        (version),
    .shadow_valid_i   (shadow_valid),
    .check_busy_i     (check_busy),
    .check_fail_i     (check_fail),
    .win_req_o        (win_req),
    .win_ack_i        (win_ack),
    .win_rdata_i      (win_rdata),
    .drift_en_o       (drift_en),
    .gain_i           (gain),
    .gain_ready_i     (gain_ready),
    .no_ref_i         (no_ref),
    .drift_fault_i    (drift_fault),
    .vref_wr_o        (vref_wr),
    .vref_i           (vref),
    .rebase_req_o     (rebase_req),
    .rebase_applied_i (rebase_applied),
    .rebase_busy_i    (rebase_busy),
    .drop_events_i    (drop_events)
  );

  assign cycle_o = cnt;

endmodule
