// Macro capture, cycle counter, stop-cycle tagging and trigger release.
module ctdc_ingress
  import ctdc_pkg::*;
#(
    parameter int unsigned NumCh  = 8,
    parameter int unsigned NumEng = 2
) (
    input  logic                               clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic                               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                               init_done_i,
    input  macro_res_t  [ NumCh-1:0]           macro_res_i,
    output tag_t                               tag_o,
    input  logic                               cnt_load_i,
    input  cyc_t                               cnt_load_value_i,
    output cyc_t                               cnt_o,
    output lookup_req_t [ NumCh-1:0]           lookup_o,
    output logic        [ NumCh-1:0]           trig_seen_o,
    output logic        [ NumCh-1:0][AgeW-1:0] trig_age_o,
    input  ch_t         [NumEng-1:0]           eng_ch_i,
    output cal_hit_t    [NumEng-1:0]           cal_hit_o,
    output logic        [ NumCh-1:0]           err_age_o,
    output logic        [ NumCh-1:0]           err_pend_o,
    output logic        [ NumCh-1:0]           cal_stray_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned NumTags = 1 << TagW;
  localparam int unsigned HalfW = CycW / 2;
  localparam int unsigned WaitW = $clog2(MaxAge);  // holds 0 to MaxAge - 2
  localparam int unsigned LastWaitAge = MaxAge - 1;  // oldest result that still waits a cycle

  typedef logic [HalfW-1:0] half_t;
  typedef logic [WaitW-1:0] wait_t;

  // TAG COUNTERS
  tag_t tag_q;
  tag_t release_tag_q;  // stop tag of the results due for release this cycle

  // The release tag runs ReleaseAge behind the tag, so the bypass select is a plain
  // compare on the input register rather than an age subtract ahead of the RAM address.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q         <= '0;
      release_tag_q <= tag_t'(NumTags - ReleaseAge);
    end else begin
      tag_q         <= tag_q + tag_t'(1);
      release_tag_q <= release_tag_q + tag_t'(1);
    end
  end

  assign tag_o = tag_q;

  // CYCLE COUNTER
  // The high half adds the carry flagged a cycle early, so each half holds one 24-bit add.
  half_t cnt_lo_q;
  half_t cnt_hi_q;
  logic  cnt_lo_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_lo_q      <= '0;
      cnt_hi_q      <= '0;
      cnt_lo_full_q <= 1'b0;
    end else if (cnt_load_i) begin
      cnt_lo_q      <= cnt_load_value_i[HalfW-1:0];
      cnt_hi_q      <= cnt_load_value_i[CycW-1:HalfW];
      cnt_lo_full_q <= &cnt_load_value_i[HalfW-1:0];
    end else begin
      cnt_lo_q      <= cnt_lo_q + half_t'(1);
      cnt_hi_q      <= cnt_hi_q + half_t'(cnt_lo_full_q);
      cnt_lo_full_q <= cnt_lo_q == {{(HalfW - 1) {1'b1}}, 1'b0};
    end
  end

  assign cnt_o = {cnt_hi_q, cnt_lo_q};

  // INPUT REGISTERS
  macro_res_t [NumCh-1:0] res_d;
  macro_res_t [NumCh-1:0] res_q;

  // Results are ignored until initialization is done.
  always_comb begin
    res_d = macro_res_i;
    for (int unsigned c = 0; c < NumCh; c++) begin
      res_d[c].valid = macro_res_i[c].valid & init_done_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_q <= '0;
    end else begin
      res_q <= res_d;
    end
  end

  // TRIGGER PATH
  lookup_req_t [NumCh-1:0] pend_q;
  logic        [NumCh-1:0] pend_due_q;
  logic        [NumCh-1:0] pend_load;
  logic        [NumCh-1:0] bypass;

  for (genvar c = 0; c < NumCh; c++) begin : gen_trig
    tag_t        age;
    logic        trig;
    logic        age_ok;
    logic        age_last;
    logic        pend_free;
    lookup_req_t pend_d;
    logic        pend_due_d;
    wait_t       pend_wait_q;
    wait_t       pend_wait_d;

    // The input register is a cycle behind the tag, so age = tag - 1 - stop tag.
    assign age            = tag_q + ~res_q[c].tag;
    assign trig           = res_q[c].valid & ~res_q[c].cal;
    assign age_ok         = (age != '0) && (age <= tag_t'(MaxAge));
    assign age_last       = res_q[c].tag == release_tag_q;

    // A result that meets a waiting trigger is dropped even in the release cycle, because it
    // arrived while the other was still waiting.
    assign pend_free      = ~pend_q[c].valid;
    assign pend_load[c]   = trig & age_ok & ~age_last & pend_free;
    assign bypass[c]      = trig & age_last & ~pend_q[c].valid;

    assign trig_seen_o[c] = trig;
    assign trig_age_o[c]  = age;
    assign err_age_o[c]   = trig & ~age_ok;
    assign err_pend_o[c]  = trig & age_ok & ~pend_load[c] & ~bypass[c];

    // Pending register
    always_comb begin
      pend_d      = pend_q[c];
      pend_due_d  = 1'b0;
      pend_wait_d = pend_wait_q;
      if (pend_load[c]) begin
        pend_d.valid = 1'b1;
        pend_d.ovf   = res_q[c].ovf;
        pend_d.code  = res_q[c].code;
        pend_wait_d  = wait_t'(tag_t'(LastWaitAge) - age);
        pend_due_d   = age == tag_t'(LastWaitAge);
      end else if (pend_due_q[c]) begin
        pend_d.valid = 1'b0;
      end else if (pend_q[c].valid) begin
        pend_wait_d = pend_wait_q - wait_t'(1);
        pend_due_d  = pend_wait_q == wait_t'(1);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_q[c]     <= '0;
        pend_due_q[c] <= 1'b0;
        pend_wait_q   <= '0;
      end else begin
        pend_q[c]     <= pend_d;
        pend_due_q[c] <= pend_due_d;
        pend_wait_q   <= pend_wait_d;
      end
    end

    // Lookup request
    always_comb begin
      if (pend_due_q[c]) begin
        lookup_o[c] = pend_q[c];
      end else begin
        lookup_o[c].valid = bypass[c];
        lookup_o[c].ovf   = res_q[c].ovf;
        lookup_o[c].code  = res_q[c].code;
      end
    end

    // ASSERTIONS
    `CTDC_ASSERT(PendNoOverwrite_A, pend_q[c].valid |-> !pend_load[c])
    `CTDC_ASSERT(PendDueValid_A, pend_due_q[c] |-> pend_q[c].valid)
    `CTDC_ASSERT(PendDueAtZero_A, pend_q[c].valid |-> pend_due_q[c] == (pend_wait_q == '0))
    `CTDC_ASSERT(OneRelease_A, !(pend_due_q[c] && bypass[c]))
    `CTDC_ASSERT(BypassAge_A, bypass[c] |-> age == tag_t'(MaxAge))
    `CTDC_ASSERT(LookupAtRelease_A, lookup_o[c].valid == (pend_due_q[c] || bypass[c]))
    `CTDC_ASSERT(OneOutcome_A,
                 trig |-> $onehot({pend_load[c], bypass[c], err_age_o[c], err_pend_o[c]}))
    `CTDC_ASSERT(PendReleased_A, pend_due_q[c] |=> !pend_q[c].valid)
    `CTDC_ASSERT_KNOWN(LookupValidKnown_A, lookup_o[c].valid)
    `CTDC_ASSERT_KNOWN(ResValidKnown_A, res_q[c].valid)

    `CTDC_COVER(Bypass_C, bypass[c])
    `CTDC_COVER(Collision_C, err_pend_o[c])
    `CTDC_COVER(DropOnRelease_C, trig && pend_due_q[c] && err_pend_o[c])
    `CTDC_COVER(LoadDue_C, pend_load[c] && age == tag_t'(LastWaitAge))
    `CTDC_COVER(AgeError_C, err_age_o[c])

`ifdef CTDC_ASSERTIONS_ON
    // Stop tag of the waiting trigger, kept for checking only.
    tag_t pend_stop_tag_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_stop_tag_q <= '0;
      end else if (pend_load[c]) begin
        pend_stop_tag_q <= res_q[c].tag;
      end
    end

    `CTDC_ASSERT(
        ReleaseOnTime_A,
        pend_q[c].valid |-> pend_due_q[c] == (tag_q == pend_stop_tag_q + tag_t'(ReleaseAge)))
    `CTDC_ASSERT(BypassOnTime_A, bypass[c] |-> tag_q == res_q[c].tag + tag_t'(ReleaseAge))
`endif
  end

  // CALIBRATION ROUTING
  logic     [ NumCh-1:0] cal_take;
  cal_hit_t [NumEng-1:0] cal_hit_d;
  cal_hit_t [NumEng-1:0] cal_hit_q;

  for (genvar c = 0; c < NumCh; c++) begin : gen_cal
    localparam int unsigned Eng = c % NumEng;

    logic cal;

    assign cal            = res_q[c].valid & res_q[c].cal;
    assign cal_take[c]    = cal & ~res_q[c].ovf & (eng_ch_i[Eng] == ch_t'(c));
    assign cal_stray_o[c] = cal & ~cal_take[c];
  end

  always_comb begin
    cal_hit_d = '0;
    for (int unsigned c = 0; c < NumCh; c++) begin
      if (cal_take[c]) begin
        cal_hit_d[c%NumEng].valid = 1'b1;
        cal_hit_d[c%NumEng].code  = res_q[c].code;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_hit_q <= '0;
    end else begin
      cal_hit_q <= cal_hit_d;
    end
  end

  assign cal_hit_o = cal_hit_q;

  for (genvar e = 0; e < NumEng; e++) begin : gen_eng_check
    logic [NumCh-1:0] eng_take;
    logic [NumCh-1:0] eng_cal;

    for (genvar c = 0; c < NumCh; c++) begin : gen_mask
      if (c % NumEng == e) begin : gen_own
        assign eng_take[c] = cal_take[c];
        assign eng_cal[c]  = res_q[c].valid & res_q[c].cal;
      end else begin : gen_other
        assign eng_take[c] = 1'b0;
        assign eng_cal[c]  = 1'b0;
      end
    end

    `CTDC_ASSERT(OneHitPerEngine_A, $onehot0(eng_take))
    `CTDC_ASSERT(EngChOwned_A,
                 |eng_cal |-> (32'(eng_ch_i[e]) < NumCh) && (32'(eng_ch_i[e]) % NumEng == e))
    `CTDC_ASSERT_KNOWN(CalHitValidKnown_A, cal_hit_o[e].valid)
    `CTDC_COVER(CalHit_C, cal_hit_o[e].valid)
  end

  // COUNTER ASSERTIONS
  `CTDC_ASSERT(TagStep_A, 1'b1 |=> tag_o == $past(tag_o) + 1'b1)
  `CTDC_ASSERT(ReleaseTag_A, release_tag_q == tag_q - tag_t'(ReleaseAge))
  `CTDC_ASSERT(CntLowFull_A, cnt_lo_full_q == (&cnt_lo_q))
  `CTDC_ASSERT(CntLoad_A, cnt_load_i |=> cnt_o == $past(cnt_load_value_i))
  `CTDC_ASSERT(CntStep_A, !cnt_load_i |=> cnt_o == $past(cnt_o) + 1'b1)
  `CTDC_ASSERT_KNOWN(CntKnown_A, cnt_o)
  `CTDC_ASSERT_KNOWN(CntLoadKnown_A, cnt_load_i)

  `CTDC_COVER(CntWrap_C, &cnt_o ##1 cnt_o == '0)
  `CTDC_COVER(CntLowWrap_C, cnt_lo_full_q && !cnt_load_i)

endmodule
