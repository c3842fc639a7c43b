// Trigger release of the ingress against a model kept from the macro pins and tag_o.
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
    output cyc_t                    cnt_o,
    output logic        [NumCh-1:0] expect_o,  // model releases a trigger in this cycle
    output logic        [NumCh-1:0] expect_ovf_o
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
      tag_steps: assert (!tag_valid_q || tag == tag_q + 1'b1);
    end
  end

  // RELEASE MODEL
  // Each result is judged a cycle after it is presented. Age is counted from its stop cycle
  // to the cycle it was presented, from the tag seen on tag_o in that cycle.
  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    macro_res_t           res_q;
    tag_t                 shown_tag_q;  // tag_o in the cycle the result was presented
    logic      [DueW-1:0] due_q;  // bit i: release due i cycles from now
    logic      [DueW-1:0] due_d;
    logic                 ovf_q;
    code_t                code_q;
    tag_t                 age;
    logic                 trig;
    logic                 age_ok;
    logic                 pend_busy;
    logic                 accept;
    logic                 bypass;
    tag_t                 wait_cycles;  // cycles from now to the release

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        res_q       <= '0;
        shown_tag_q <= '0;
      end else begin
        res_q       <= macro_res_i[c];
        res_q.valid <= macro_res_i[c].valid && init_done_i;
        shown_tag_q <= tag;
      end
    end

    assign age         = shown_tag_q - res_q.tag;
    assign trig        = res_q.valid && !res_q.cal;
    assign age_ok      = age >= tag_t'(1) && age <= tag_t'(MaxAge);
    assign wait_cycles = tag_t'(MaxAge) - age;  // release in S + 57, now is A + 1

    // A result in the input register during the release cycle arrived while the other waited.
    assign pend_busy   = due_q != '0;
    assign accept      = trig && age_ok && !pend_busy;
    assign bypass      = accept && wait_cycles == '0;

    always_comb begin
      due_d = {1'b0, due_q[DueW-1:1]};
      if (accept && !bypass) begin
        due_d[wait_cycles-1] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        due_q  <= '0;
        ovf_q  <= 1'b0;
        code_q <= '0;
      end else begin
        due_q <= due_d;
        if (accept) begin
          ovf_q  <= res_q.ovf;
          code_q <= res_q.code;
        end
      end
    end

    assign expect_o[c]     = due_q[0] || bypass;
    assign expect_ovf_o[c] = bypass ? res_q.ovf : ovf_q;

    // PROPERTIES
    always_comb begin
      if (rst_ni) begin
        seen_is_trigger: assert (trig_seen[c] == trig);
        age_error: assert (err_age[c] == (trig && !age_ok));
        pend_error: assert (err_pend[c] == (trig && age_ok && !accept));
        release_on_time: assert (lookup[c].valid == (due_q[0] || bypass));
        if (bypass) begin
          bypass_data: assert (lookup[c].ovf == res_q.ovf && lookup[c].code == res_q.code);
        end
        if (due_q[0]) begin
          release_data: assert (lookup[c].ovf == ovf_q && lookup[c].code == code_q);
        end
      end
    end

    // INDUCTION SUPPORT
    always_comb begin
      if (rst_ni) begin
        assert (u_dut.res_q[c] == res_q);
        assert (!tag_valid_q || shown_tag_q == tag_q);
        assert (u_dut.pend_q[c].valid == (due_q != '0));
        assert (u_dut.pend_due_q[c] == due_q[0]);
        if (due_q != '0) begin
          assert (due_q == DueW'(1) << u_dut.gen_trig[c].pend_wait_q);
          assert (u_dut.pend_q[c].ovf == ovf_q && u_dut.pend_q[c].code == code_q);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (u_dut.release_tag_q == tag - tag_t'(ReleaseAge));
    end
  end

  assign lookup_o = lookup;
  assign cnt_o    = cnt;

endmodule
