// Trigger release of the ingress against the model kept from the macro pins and tag_o.
module ctdc_ingress_formal
  import ctdc_pkg::*;
#(
    parameter int unsigned NumCh  = 2,
    parameter int unsigned NumEng = 1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     init_done_i,
    input macro_res_t [ NumCh-1:0]  macro_res_i,
    input logic                     cnt_load_i,
    input cyc_t                     cnt_load_value_i,
    input ch_t        [NumEng-1:0]  eng_ch_i,
    output lookup_req_t [NumCh-1:0] lookup_o,
    output cyc_t                    cnt_o
);
  localparam int unsigned DueW = MaxAge;  // release due in 0 to MaxAge - 1 cycles

  tag_t                              tag;
  cyc_t                              cnt;
  lookup_req_t [NumCh-1:0]           lookup;
  logic        [NumCh-1:0]           trig_seen;
  logic        [NumCh-1:0][AgeW-1:0] trig_age;
  cal_hit_t    [NumEng-1:0]          cal_hit;
  logic        [NumCh-1:0]           err_age;
  logic        [NumCh-1:0]           err_pend;
  logic        [NumCh-1:0]           cal_stray;

  ctdc_ingress #(
      .NumCh (NumCh),
      .NumEng(NumEng)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .macro_res_i     (macro_res_i),
      .tag_o           (tag),
      .cnt_load_i      (cnt_load_i),
      .cnt_load_value_i(cnt_load_value_i),
      .cnt_o           (cnt),
      .lookup_o        (lookup),
      .trig_seen_o     (trig_seen),
      .trig_age_o      (trig_age),
      .eng_ch_i        (eng_ch_i),
      .cal_hit_o       (cal_hit),
      .err_age_o       (err_age),
      .err_pend_o      (err_pend),
      .cal_stray_o     (cal_stray)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // TAG
  tag_t tag_q;
  logic tag_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q       <= '0;
      tag_valid_q <= 1'b0;
    end else begin
      tag_q       <= tag;
      tag_valid_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      TagSteps_A: assert (!tag_valid_q || tag == tag_q + 1'b1);
    end
  end

  // RELEASE MODEL
  // The release model and its checks are the ones bound into the ingress in simulation.
  ctdc_ingress_checks #(
      .NumCh(NumCh)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .macro_res_i(macro_res_i),
      .tag_o      (tag),
      .lookup_o   (lookup),
      .trig_seen_o(trig_seen),
      .err_age_o  (err_age),
      .err_pend_o (err_pend)
  );

  // INDUCTION SUPPORT
  always_comb begin
    if (rst_ni) begin
      assert (!tag_valid_q || u_check.shown_tag_q == tag_q);
      assert (u_dut.release_tag_q == tag - tag_t'(ReleaseAge));
    end
  end

  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    always_comb begin
      if (rst_ni) begin
        assert (u_dut.res_q[c] == u_check.gen_ch[c].res_q);
        assert (u_dut.pend_q[c].valid == (u_check.gen_ch[c].due_q != '0));
        assert (u_dut.pend_due_q[c] == u_check.gen_ch[c].due_q[0]);
        if (u_check.gen_ch[c].due_q != '0) begin
          assert (u_check.gen_ch[c].due_q == DueW'(1) << u_dut.gen_trig[c].pend_wait_q);
          assert (u_dut.pend_q[c].ovf == u_check.gen_ch[c].ovf_q);
          assert (u_dut.pend_q[c].code == u_check.gen_ch[c].code_q);
        end
      end
    end
  end

  assign lookup_o = lookup;
  assign cnt_o    = cnt;

endmodule
