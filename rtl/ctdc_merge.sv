// Per-cycle sort, offset subtraction, trigger-position bus and stream log.
module ctdc_merge
  import ctdc_pkg::*;
  import ctdc_merge_pkg::*;
#(
    parameter int unsigned NumCh = 8
) (
    input  logic                      clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  frac_lane_t  [  NumCh-1:0] lane_i,
    input  cyc_t                      cnt_i,
    input  rebase_req_t               rebase_req_i,
    output logic                      rebase_applied_o,
    output logic                      rebase_busy_o,
    output logic                      cnt_load_o,
    output cyc_t                      cnt_load_value_o,
    output tp_lane_t    [  NumCh-1:0] tp_o,
    output logic                      axis_tvalid_o,
    input  logic                      axis_tready_i,
    output logic        [StreamW-1:0] axis_tdata_o,
    output logic                      axis_tlast_o,
    output logic        [      ChW:0] drop_events_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned PadStages = pad_stages(NumCh);
  localparam int unsigned HalfW = CycW / 2;
  localparam int unsigned CntLag = Latency + 2;  // tp_o cycle minus the trigger-edge cycle

  typedef logic [HalfW-1:0] half_t;
  typedef logic [CycW:0] run_t;  // count, with a low-half-full flag on top

  // Base after reset, C(1) - CntLag with the counter at 0 in cycle 0.
  localparam cyc_t ResetBase = cyc_t'(1) - cyc_t'(CntLag);
  // What the shadow base minus one adds to V + ~O_int, after a counter load and on a running count.
  localparam cyc_t LoadBias = cyc_t'(1) - cyc_t'(CntLag);
  localparam cyc_t RunBias = cyc_t'(4) - cyc_t'(CntLag);
  localparam half_t HalfNearFull = {{(HalfW - 1) {1'b1}}, 1'b0};

  if (PadStages < 1) begin : gen_bad_pad
    $error("the rebase slot check looks into the last pad stage");
  end

  // RUN COUNTERS
  // The high half adds a carry flagged a cycle early, so a step holds no add wider than 24 bits.
  function automatic run_t run_load(cyc_t value);
    return {&value[HalfW-1:0], value};
  endfunction

  function automatic run_t run_step(run_t run);
    run_t next;
    next[HalfW-1:0]    = run[HalfW-1:0] + half_t'(1);
    next[CycW-1:HalfW] = run[CycW-1:HalfW] + half_t'(run[CycW]);
    next[CycW]         = run[HalfW-1:0] == HalfNearFull;
    return next;
  endfunction

  // Bit 0 of the wide sum only passes the carry in.
  // verilator lint_off UNUSEDSIGNAL
  function automatic half_t add_carry_in(half_t a, half_t b, logic carry);
    logic [HalfW:0] sum;
    sum = {a, 1'b1} + {b, carry};
    return sum[HalfW:1];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // SORT
  frac_lane_t [NumCh-1:0] sorted;

  ctdc_sort #(
      .NumLanes(NumCh)
  ) u_sort (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .lane_i(lane_i),
      .lane_o(sorted)
  );

  // PAD
  frac_lane_t [NumCh-1:0] pad_in[PadStages+1];

  assign pad_in[0] = sorted;

  for (genvar p = 0; p < PadStages; p++) begin : gen_pad
    ctdc_lane_stage #(
        .NumLanes(NumCh)
    ) u_stage (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .lane_i(pad_in[p]),
        .lane_o(pad_in[p+1])
    );
  end

  // Group presented in the next cycle, and whether the cycle after it presents nothing.
  frac_lane_t [NumCh-1:0] last;
  logic                   slot_free;

  assign last = pad_in[PadStages];

  always_comb begin
    slot_free = 1'b1;
    for (int unsigned x = 0; x < NumCh; x++) begin
      slot_free &= ~pad_in[PadStages-1][x].valid;
    end
  end

  // OFFSET SUBTRACTION
  // base_q holds C - CntLag - O_int of the next cycle and base_less_q one less, so a lane needs
  // only its fraction subtract and a select.
  run_t                 base_q;
  run_t                 base_less_q;
  ts_t                  offset_q;
  tp_lane_t [NumCh-1:0] tp_d;
  tp_lane_t [NumCh-1:0] tp_q;
  logic     [    ChW:0] group_size_d;
  logic     [    ChW:0] group_size_q;

  for (genvar x = 0; x < NumCh; x++) begin : gen_lane
    logic [FracW:0] diff;

    assign diff = {1'b0, last[x].frac} - {1'b0, offset_q[FracW-1:0]};

    always_comb begin
      tp_d[x].valid = last[x].valid;
      tp_d[x].ovf   = last[x].ovf;
      tp_d[x].ch    = last[x].ch;
      tp_d[x].ver   = last[x].ver;
      tp_d[x].ts    = {diff[FracW] ? base_less_q[CycW-1:0] : base_q[CycW-1:0], diff[FracW-1:0]};
    end
  end

  always_comb begin
    group_size_d = '0;
    for (int unsigned x = 0; x < NumCh; x++) begin
      group_size_d += (ChW + 1)'(last[x].valid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tp_q         <= '0;
      group_size_q <= '0;
    end else begin
      tp_q         <= tp_d;
      group_size_q <= group_size_d;
    end
  end

  assign tp_o = tp_q;

  // REBASE CONTROL
  rebase_state_e state_q;
  logic          applied_q;
  logic          cnt_load_q;
  logic          busy_q;
  logic          load_q;
  logic          set_q;
  cyc_t          cnt_load_value_q;
  logic          mark_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= RebaseIdle;
      applied_q        <= 1'b0;
      cnt_load_q       <= 1'b0;
      busy_q           <= 1'b0;
      load_q           <= 1'b0;
      set_q            <= 1'b0;
      cnt_load_value_q <= '0;
    end else begin
      applied_q  <= 1'b0;
      cnt_load_q <= 1'b0;
      case (state_q)
        RebaseIdle: begin
          if (rebase_req_i.valid) begin
            state_q          <= RebaseHigh;
            load_q           <= rebase_req_i.load_cnt;
            set_q            <= rebase_req_i.set_offset;
            cnt_load_value_q <= rebase_req_i.cnt;
          end
        end
        RebaseHigh: begin
          state_q <= RebaseArmed;
        end
        RebaseArmed: begin
          if (slot_free) begin
            state_q    <= RebaseApply;
            applied_q  <= 1'b1;
            cnt_load_q <= load_q;
            busy_q     <= 1'b1;
          end
        end
        RebaseApply: begin
          state_q <= RebaseMark;
        end
        RebaseMark, RebaseWait: begin
          if (mark_done) begin
            state_q <= RebaseIdle;
            busy_q  <= 1'b0;
          end else begin
            state_q <= RebaseWait;
          end
        end
        default: begin
          state_q <= RebaseIdle;
        end
      endcase
    end
  end

  assign rebase_applied_o = applied_q;
  assign rebase_busy_o    = busy_q;
  assign cnt_load_o       = cnt_load_q;
  assign cnt_load_value_o = cnt_load_value_q;

  // SHADOW BASE
  // The shadow is what base_q takes if the rebase lands at the coming edge. After a counter load
  // it is the constant L + 1 - CntLag - O_int. Otherwise it runs with the counter, starting
  // from C(R + 4) - CntLag - O_int in R + 2, where R is the request cycle. A carry-save row folds
  // the bias into V + ~O_int, so the sum takes one 24-bit add per half over two cycles.
  ts_t              new_offset;
  cyc_t             add_value;
  cyc_t             add_offset;
  cyc_t             add_bias;
  cyc_t             csa_sum;
  logic  [CycW-2:0] csa_major;  // top carry leaves the 48-bit sum
  logic  [ HalfW:0] low_base;
  logic  [ HalfW:0] low_less;

  ts_t              new_offset_q;
  half_t            high_sum_q;
  half_t            high_carry_q;
  logic             low_carry_base_q;
  logic             low_carry_less_q;
  run_t             next_base_q;
  run_t             next_less_q;

  assign new_offset = rebase_req_i.set_offset ? rebase_req_i.offset : offset_q;
  assign add_value = rebase_req_i.load_cnt ? rebase_req_i.cnt : cnt_i;
  assign add_offset = ~new_offset[TsW-1:FracW];
  assign add_bias = rebase_req_i.load_cnt ? LoadBias : RunBias;
  assign csa_sum = add_value ^ add_offset ^ add_bias;
  assign csa_major  = (add_value[CycW-2:0] & add_offset[CycW-2:0])
                    | (add_value[CycW-2:0] & add_bias[CycW-2:0])
                    | (add_offset[CycW-2:0] & add_bias[CycW-2:0]);

  // The carry row is shifted up, and its empty bit 0 takes the one between the two bases.
  assign low_base = {1'b0, csa_sum[HalfW-1:0]} + {1'b0, csa_major[HalfW-2:0], 1'b1};
  assign low_less = {1'b0, csa_sum[HalfW-1:0]} + {1'b0, csa_major[HalfW-2:0], 1'b0};

  always_ff @(posedge clk_i) begin
    if (state_q == RebaseIdle && rebase_req_i.valid) begin
      new_offset_q           <= new_offset;
      high_sum_q             <= csa_sum[CycW-1:HalfW];
      high_carry_q           <= csa_major[CycW-2:HalfW-1];
      low_carry_base_q       <= low_base[HalfW];
      low_carry_less_q       <= low_less[HalfW];
      next_base_q[HalfW-1:0] <= low_base[HalfW-1:0];
      next_less_q[HalfW-1:0] <= low_less[HalfW-1:0];
    end else if (state_q == RebaseHigh) begin
      next_base_q[CycW-1:HalfW] <= add_carry_in(high_sum_q, high_carry_q, low_carry_base_q);
      next_less_q[CycW-1:HalfW] <= add_carry_in(high_sum_q, high_carry_q, low_carry_less_q);
      next_base_q[CycW]         <= &next_base_q[HalfW-1:0];
      next_less_q[CycW]         <= &next_less_q[HalfW-1:0];
    end else if (state_q == RebaseArmed && !load_q) begin
      next_base_q <= run_step(next_base_q);
      next_less_q <= run_step(next_less_q);
    end
  end

  // TIME BASE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q      <= run_load(ResetBase);
      base_less_q <= run_load(ResetBase - cyc_t'(1));
      offset_q    <= '0;
    end else if (state_q == RebaseApply) begin
      base_q      <= next_base_q;
      base_less_q <= next_less_q;
      offset_q    <= new_offset_q;
    end else begin
      base_q      <= run_step(base_q);
      base_less_q <= run_step(base_less_q);
    end
  end

  // STREAM LOG
  rec_rebase_t mark_rec;

  always_comb begin
    mark_rec            = '0;
    mark_rec.kind       = RecRebase;
    mark_rec.load_cnt   = load_q;
    mark_rec.set_offset = set_q;
    mark_rec.cnt        = cnt_i;
    mark_rec.offset     = offset_q;
  end

  ctdc_stream_fifo #(
      .NumCh(NumCh)
  ) u_fifo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .group_i      (tp_q),
      .group_size_i (group_size_q),
      .mark_i       (state_q == RebaseMark),
      .mark_rec_i   (mark_rec),
      .mark_done_o  (mark_done),
      .drop_events_o(drop_events_o),
      .axis_tvalid_o(axis_tvalid_o),
      .axis_tready_i(axis_tready_i),
      .axis_tdata_o (axis_tdata_o),
      .axis_tlast_o (axis_tlast_o)
  );

  // ASSERTIONS
  // Lane order on the bus: time within the half window ahead modulo 2^72, then channel.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic lane_in_order(tp_lane_t lane, tp_lane_t next);
    ts_t ahead;
    ahead = next.ts - lane.ts;
    return ~ahead[TsW-1] & (ahead != '0 | lane.ch < next.ch);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic tp_empty;

  always_comb begin
    tp_empty = 1'b1;
    for (int unsigned x = 0; x < NumCh; x++) begin
      tp_empty &= ~tp_q[x].valid;
    end
  end

  for (genvar x = 0; x < NumCh; x++) begin : gen_check
    localparam int unsigned Lane = x;

    `CTDC_ASSERT_KNOWN(TpValidKnown_A, tp_q[x].valid)
    if (Lane + 1 < NumCh) begin : gen_pair
      `CTDC_ASSERT(TpPacked_A, tp_q[x+1].valid |-> tp_q[x].valid)
      `CTDC_ASSERT(TpSorted_A, tp_q[x+1].valid |-> lane_in_order(tp_q[x], tp_q[x+1]))
    end
  end

  `CTDC_ASSERT(BaseTracksCount_A,
               base_q[CycW-1:0] == cnt_i + cyc_t'(1) - cyc_t'(CntLag) - offset_q[TsW-1:FracW])
  `CTDC_ASSERT(BaseLessBelow_A, base_less_q[CycW-1:0] == base_q[CycW-1:0] - cyc_t'(1))
  `CTDC_ASSERT(BaseFlags_A,
               base_q[CycW] == &base_q[HalfW-1:0] && base_less_q[CycW] == &base_less_q[HalfW-1:0])
  `CTDC_ASSERT(CountRuns_A, !cnt_load_o |=> cnt_i == $past(cnt_i) + cyc_t'(1))
  `CTDC_ASSERT(CountLoaded_A, cnt_load_o |=> cnt_i == $past(cnt_load_value_o))
  `CTDC_ASSERT(LoadWithApply_A, cnt_load_o |-> rebase_applied_o)
  `CTDC_ASSERT(RequestHeld_A, rebase_req_i.valid && !rebase_applied_o |=> $stable(rebase_req_i))
  `CTDC_ASSERT(NoRequestWhileBusy_A, rebase_busy_o && !rebase_applied_o |-> !rebase_req_i.valid)
  `CTDC_ASSERT(ApplyAfterRequest_A, rebase_applied_o |-> $past(rebase_req_i.valid, 3))
  `CTDC_ASSERT(ApplyInEmptySlot_A, rebase_applied_o |=> tp_empty)
  `CTDC_ASSERT(BusyFromApply_A, rebase_applied_o |-> rebase_busy_o)
  `CTDC_ASSERT_KNOWN(AppliedKnown_A, rebase_applied_o)
  `CTDC_ASSERT_KNOWN(BusyKnown_A, rebase_busy_o)

`ifdef CTDC_ASSERTIONS_ON
  // Shadow base the armed states must hold.
  cyc_t shadow_want;

  assign shadow_want = (load_q ? cnt_load_value_q + cyc_t'(1) : cnt_i + cyc_t'(2))
      - cyc_t'(CntLag) - new_offset_q[TsW-1:FracW];

  `CTDC_ASSERT(
      ShadowReady_A,
      state_q inside {RebaseArmed, RebaseApply} |-> next_base_q[CycW-1:0] == shadow_want && next_less_q[CycW-1:0] == shadow_want - cyc_t'(1) && next_base_q[CycW] == &next_base_q[HalfW-1:0] && next_less_q[CycW] == &next_less_q[HalfW-1:0])

  // Rebases applied whose marker is not yet in the FIFO.
  logic marker_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_owed_q <= 1'b0;
    end else if (rebase_applied_o) begin
      marker_owed_q <= 1'b1;
    end else if (mark_done) begin
      marker_owed_q <= 1'b0;
    end
  end

  `CTDC_ASSERT(OneMarkerPerRebase_A, rebase_applied_o |-> !marker_owed_q && !mark_done)
  `CTDC_ASSERT(MarkerOwed_A, mark_done |-> marker_owed_q)
  `CTDC_ASSERT(BusyUntilMarker_A, marker_owed_q |-> rebase_busy_o)
`endif

  `CTDC_COVER(AllLanes_C, group_size_q == (ChW + 1)'(NumCh))
  `CTDC_COVER(RebaseDeferred_C, state_q == RebaseArmed && !slot_free)
  `CTDC_COVER(RebaseMarkerHeld_C, state_q == RebaseWait)

endmodule
