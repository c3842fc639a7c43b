// Trigger path from the macro pins to tp_o, ingress to merge, with free table contents and gains.
module ctdc_path_formal
  import ctdc_pkg::*;
#(
    parameter int unsigned NumCh  = 2,
    parameter int unsigned NumEng = 1
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input macro_res_t      [ NumCh-1:0]         macro_res_i,
    input ch_t             [NumEng-1:0]         eng_ch_i,
    input gain_t           [ NumCh-1:0]         gain_i,
    input lut_write_t      [NumEng-1:0]         eng_wr_i,
    input cal_result_t     [NumEng-1:0]         cal_result_i,
    input logic            [ NumCh-1:0]         cal_start_i,
    input logic            [ NumCh-1:0]         swap_req_i,
    input logic            [ NumCh-1:0]         shadow_loaded_i,
    input lut_window_req_t                      win_req_i,
    input logic                                 drift_en_i,
    input logic                                 mon_valid_i,
    input mon_count_t      [ NumCh-1:0]         mon_count_i,
    input logic            [NumEng-1:0]         eng_collect_i,
    input logic            [NumEng-1:0]         eng_hit_i,
    input logic            [NumEng-1:0]         eng_done_i,
    input logic            [NumEng-1:0]         eng_sat_i,
    input logic            [NumEng-1:0]         eng_abort_i,
    input logic            [NumEng-1:0][MW-1:0] eng_m_i,
    input vref_write_t                          vref_wr_i,
    input rebase_req_t                          rebase_req_i,
    input logic                                 axis_tready_i
);
  localparam int unsigned Levels = sort_stages(NumCh);
  localparam int unsigned PadStages = pad_stages(NumCh);
  localparam int unsigned SortFirst = LutStages + GainStages;  // delay index of sort level 0

  // UNITS
  logic                            init_done;
  lookup_req_t    [NumCh-1:0]      lookup;
  cyc_t                            cnt;
  logic                            cnt_load;
  cyc_t                            cnt_load_value;
  interval_lane_t [NumCh-1:0]      interval_lane;
  frac_lane_t     [NumCh-1:0]      frac_lane;
  tp_lane_t       [NumCh-1:0]      tp;
  logic           [NumCh-1:0]      swap;
  logic           [NumCh-1:0]      active_bank;
  ver_t           [NumCh-1:0]      version;
  logic           [NumCh-1:0]      shadow_valid;
  logic           [NumCh-1:0]      check_busy;
  logic           [NumCh-1:0]      check_fail;
  logic                            win_ack;
  lut_word_t                       win_rdata;
  logic                            mon_strobe;
  logic                            win_tick;
  gain_t          [NumCh-1:0]      drift_gain;
  logic           [NumCh-1:0]      gain_ready;
  logic           [NumCh-1:0]      no_ref;
  logic           [NumCh-1:0]      drift_fault;
  vref_t          [NumCh-1:0][1:0] vref;
  logic                            rebase_applied;
  logic                            rebase_busy;
  logic                            axis_tvalid;
  logic           [StreamW-1:0]    axis_tdata;
  logic                            axis_tlast;
  logic           [ChW:0]          drop_events;

  // The ingress harness keeps the release model and proves the release against it.
  ctdc_ingress_formal #(
      .NumCh (NumCh),
      .NumEng(NumEng)
  ) u_ingress (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done),
      .macro_res_i     (macro_res_i),
      .cnt_load_i      (cnt_load),
      .cnt_load_value_i(cnt_load_value),
      .eng_ch_i        (eng_ch_i),
      .lookup_o        (lookup),
      .cnt_o           (cnt)
  );

  ctdc_lut #(
      .NumCh (NumCh),
      .NumEng(NumEng)
  ) u_lut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (init_done),
      .lookup_i       (lookup),
      .gain_i         (gain_i),
      .lane_o         (interval_lane),
      .eng_ch_i       (eng_ch_i),
      .eng_wr_i       (eng_wr_i),
      .cal_result_i   (cal_result_i),
      .cal_start_i    (cal_start_i),
      .swap_req_i     (swap_req_i),
      .swap_o         (swap),
      .shadow_loaded_i(shadow_loaded_i),
      .active_bank_o  (active_bank),
      .version_o      (version),
      .shadow_valid_o (shadow_valid),
      .check_busy_o   (check_busy),
      .check_fail_o   (check_fail),
      .win_req_i      (win_req_i),
      .win_ack_o      (win_ack),
      .win_rdata_o    (win_rdata)
  );

  ctdc_drift #(
      .NumCh (NumCh),
      .NumEng(NumEng)
  ) u_drift (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done),
      .mon_strobe_o  (mon_strobe),
      .win_tick_o    (win_tick),
      .mon_valid_i   (mon_valid_i),
      .mon_count_i   (mon_count_i),
      .drift_en_i    (drift_en_i),
      .lane_i        (interval_lane),
      .lane_o        (frac_lane),
      .gain_o        (drift_gain),
      .active_bank_i (active_bank),
      .shadow_valid_i(shadow_valid),
      .swap_i        (swap),
      .eng_ch_i      (eng_ch_i),
      .eng_collect_i (eng_collect_i),
      .eng_hit_i     (eng_hit_i),
      .eng_done_i    (eng_done_i),
      .eng_sat_i     (eng_sat_i),
      .eng_abort_i   (eng_abort_i),
      .eng_m_i       (eng_m_i),
      .gain_ready_o  (gain_ready),
      .no_ref_o      (no_ref),
      .drift_fault_o (drift_fault),
      .vref_wr_i     (vref_wr_i),
      .vref_o        (vref)
  );

  ctdc_merge #(
      .NumCh(NumCh)
  ) u_merge (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lane_i          (frac_lane),
      .cnt_i           (cnt),
      .rebase_req_i    (rebase_req_i),
      .rebase_applied_o(rebase_applied),
      .rebase_busy_o   (rebase_busy),
      .cnt_load_o      (cnt_load),
      .cnt_load_value_o(cnt_load_value),
      .tp_o            (tp),
      .axis_tvalid_o   (axis_tvalid),
      .axis_tready_i   (axis_tready_i),
      .axis_tdata_o    (axis_tdata),
      .axis_tlast_o    (axis_tlast),
      .drop_events_o   (drop_events)
  );

  // PROPERTIES
  // The output checks and their release rows are the ones bound into the top level in simulation.
  ctdc_path_checks #(
      .NumCh(NumCh)
  ) u_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .lookup_i (lookup),
      .version_i(version),
      .tp_o     (tp)
  );

  // INDUCTION SUPPORT
  // Each stage holds the triggers released the matching number of cycles ago.
  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    always_comb begin
      if (rst_ni) begin
        assert (u_lut.gen_ch[c].u_channel.read_valid_q == u_check.release_q[0][c]);
        assert (u_lut.gen_ch[c].u_channel.mul_valid_q == u_check.release_q[1][c]);
        assert (u_lut.gen_ch[c].u_channel.lane_q.valid == u_check.release_q[2][c]);
        assert (u_drift.gen_lane[c].u_gain_mul.valid1_q == u_check.release_q[3][c]);
        assert (u_drift.gen_lane[c].u_gain_mul.valid2_q == u_check.release_q[4][c]);
        assert (u_drift.gen_lane[c].u_gain_mul.valid3_q == u_check.release_q[5][c]);
        assert (u_drift.gen_lane[c].u_gain_mul.valid4_q == u_check.release_q[6][c]);
        if (u_check.release_q[0][c]) begin
          assert (u_lut.gen_ch[c].u_channel.read_ovf_q == u_check.release_ovf_q[0][c]);
          assert (u_lut.gen_ch[c].u_channel.read_version_q == u_check.release_ver_q[0][c]);
        end
        if (u_check.release_q[1][c]) begin
          assert (u_lut.gen_ch[c].u_channel.mul_ovf_q == u_check.release_ovf_q[1][c]);
          assert (u_lut.gen_ch[c].u_channel.mul_version_q == u_check.release_ver_q[1][c]);
        end
        if (u_check.release_q[2][c]) begin
          assert (u_lut.gen_ch[c].u_channel.lane_q.ch == ch_t'(c));
          assert (u_lut.gen_ch[c].u_channel.lane_q.ovf == u_check.release_ovf_q[2][c]);
          assert (u_lut.gen_ch[c].u_channel.lane_q.ver == u_check.release_ver_q[2][c]);
        end
        if (u_check.release_q[3][c]) begin
          assert (u_drift.gen_lane[c].u_gain_mul.tag1_q.ch == ch_t'(c));
          assert (u_drift.gen_lane[c].u_gain_mul.tag1_q.ovf == u_check.release_ovf_q[3][c]);
          assert (u_drift.gen_lane[c].u_gain_mul.tag1_q.ver == u_check.release_ver_q[3][c]);
        end
        if (u_check.release_q[4][c]) begin
          assert (u_drift.gen_lane[c].u_gain_mul.tag2_q.ch == ch_t'(c));
          assert (u_drift.gen_lane[c].u_gain_mul.tag2_q.ovf == u_check.release_ovf_q[4][c]);
          assert (u_drift.gen_lane[c].u_gain_mul.tag2_q.ver == u_check.release_ver_q[4][c]);
        end
        if (u_check.release_q[5][c]) begin
          assert (u_drift.gen_lane[c].u_gain_mul.tag3_q.ch == ch_t'(c));
          assert (u_drift.gen_lane[c].u_gain_mul.tag3_q.ovf == u_check.release_ovf_q[5][c]);
          assert (u_drift.gen_lane[c].u_gain_mul.tag3_q.ver == u_check.release_ver_q[5][c]);
        end
        if (u_check.release_q[6][c]) begin
          assert (u_drift.gen_lane[c].u_gain_mul.tag4_q.ch == ch_t'(c));
          assert (u_drift.gen_lane[c].u_gain_mul.tag4_q.ovf == u_check.release_ovf_q[6][c]);
          assert (u_drift.gen_lane[c].u_gain_mul.tag4_q.ver == u_check.release_ver_q[6][c]);
        end
      end
    end
  end

  // Sort levels and pad stages hold the releases of the matching cycle.
  for (genvar l = 0; l < Levels + PadStages; l++) begin : gen_stage
    localparam int unsigned Row = SortFirst + l;

    frac_lane_t [NumCh-1:0] lanes;
    logic       [NumCh-1:0] once;
    logic       [NumCh-1:0] match;

    if (l < Levels) begin : gen_sort
      assign lanes = u_merge.u_sort.level_in[l+1];
    end else begin : gen_pad
      assign lanes = u_merge.pad_in[l-Levels+1];
    end

    ctdc_lane_expect #(
        .NumCh (NumCh),
        .lane_t(frac_lane_t)
    ) u_expect (
        .lanes_i     (lanes),
        .expect_i    (u_check.release_q[Row]),
        .expect_ovf_i(u_check.release_ovf_q[Row]),
        .expect_ver_i(u_check.release_ver_q[Row]),
        .once_o      (once),
        .match_o     (match)
    );

    always_comb begin
      if (rst_ni) begin
        assert (&once);
        assert (&match);
      end
    end
  end

endmodule
