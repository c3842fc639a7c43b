// Checkers bound into the units in simulation, and the models they share with the proofs.

// SHARED CHECKS
// A check that a proof also reads is an immediate assertion there, so that the induction assumes
// each one in its own step.
`ifdef CTDC_CHECK_HELD
// A proof split by property also assumes every check as it was one cycle back.
`define CTDC_CHECK(name, expr) \
  always_comb if (rst_ni) name : assert (expr); \
  if (1'b1) begin : gen_``name \
    logic held_q; \
    always_ff @(posedge clk_i) held_q <= !rst_ni || (expr); \
    always_comb if (rst_ni) Held_M : assume (held_q); \
  end
`elsif SYNTHESIS
`define CTDC_CHECK(name, expr) always_comb if (rst_ni) name : assert (expr);
`else
`define CTDC_CHECK(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: %s failed", `"name`");
`endif

// A proof that cuts a checked signal takes the check as given, so it becomes an assumption.
`ifdef SYNTHESIS
`define CTDC_GIVEN(name, expr) always_comb if (rst_ni) name : assume (expr);
`else
`define CTDC_GIVEN(name, expr) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (expr));
`endif

// HOLDOFF REFERENCE
// Cycles left until the latest S + HOLDOFF, from the trigger results seen by one arm.
module ctdc_holdoff_model
  import ctdc_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [HoldoffW-1:0] holdoff_i,
    input  logic                trig_seen_i,
    input  logic [    AgeW-1:0] trig_age_i,
    output logic [HoldoffW-1:0] holdoff_left_o
);
  logic [HoldoffW-1:0] holdoff_left_q;
  logic [HoldoffW-1:0] holdoff_left_d;
  logic [HoldoffW-1:0] result_left;
  logic                age_in_range;

  // A result reaches the arm a cycle after the macro presents it, in A + 1, so S + HOLDOFF
  // lies holdoff - age - 1 cycles ahead and is counted from the next cycle.
  assign age_in_range = trig_age_i >= AgeW'(1) && trig_age_i <= AgeW'(MaxAge);
  assign result_left  = holdoff_i - HoldoffW'(age_in_range ? trig_age_i : '0) - HoldoffW'(2);

  always_comb begin
    holdoff_left_d = (holdoff_left_q != '0) ? holdoff_left_q - HoldoffW'(1) : '0;
    if (trig_seen_i && result_left > holdoff_left_d) begin
      holdoff_left_d = result_left;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holdoff_left_q <= '0;
    end else begin
      holdoff_left_q <= holdoff_left_d;
    end
  end

  assign holdoff_left_o = holdoff_left_q;
endmodule

// LANE EXPECTATION
// Lanes of each channel against the triggers expected, and the flag and version of every lane.
module ctdc_lane_expect
  import ctdc_pkg::*;
#(
    parameter int unsigned NumCh  = 8,
    parameter type         lane_t = tp_lane_t
) (
    input  lane_t [NumCh-1:0] lanes_i,
    input  logic  [NumCh-1:0] expect_i,
    input  logic  [NumCh-1:0] expect_ovf_i,
    input  ver_t  [NumCh-1:0] expect_ver_i,
    output logic  [NumCh-1:0] once_o,  // bit c: channel c has a lane exactly when expected
    output logic  [NumCh-1:0] match_o  // bit x: lane x is empty or carries what its channel expects
);
  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    logic [ChW:0] count;

    always_comb begin
      count = '0;
      for (int unsigned x = 0; x < NumCh; x++) begin
        count += (ChW + 1)'(lanes_i[x].valid && lanes_i[x].ch == ch_t'(c));
      end
    end

    assign once_o[c] = count == (ChW + 1)'(expect_i[c]);
  end

  for (genvar x = 0; x < NumCh; x++) begin : gen_lane
    always_comb begin
      match_o[x] = !lanes_i[x].valid || 32'(lanes_i[x].ch) < NumCh;
      for (int unsigned c = 0; c < NumCh; c++) begin
        if (lanes_i[x].valid && 32'(lanes_i[x].ch) == c) begin
          match_o[x] &= lanes_i[x].ovf == expect_ovf_i[c] && lanes_i[x].ver == expect_ver_i[c];
        end
      end
    end
  end
endmodule

// TRIGGER PATH
module ctdc_path_checks
  import ctdc_pkg::*;
#(
    parameter int unsigned NumCh = 8
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input lookup_req_t [NumCh-1:0] lookup_i,
    input ver_t        [NumCh-1:0] version_i,
    input tp_lane_t    [NumCh-1:0] tp_o
);
  localparam int unsigned Delay = Latency - ReleaseAge;

  // Row k holds the releases of k + 1 cycles ago, with their flag and table version.
  logic [NumCh-1:0] release_q    [Delay];
  logic [NumCh-1:0] release_ovf_q[Delay];
  ver_t [NumCh-1:0] release_ver_q[Delay];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < Delay; k++) begin
        release_q[k]     <= '0;
        release_ovf_q[k] <= '0;
        release_ver_q[k] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NumCh; c++) begin
        release_q[0][c]     <= lookup_i[c].valid;
        release_ovf_q[0][c] <= lookup_i[c].ovf;
      end
      release_ver_q[0] <= version_i;
      for (int unsigned k = 1; k < Delay; k++) begin
        release_q[k]     <= release_q[k-1];
        release_ovf_q[k] <= release_ovf_q[k-1];
        release_ver_q[k] <= release_ver_q[k-1];
      end
    end
  end

  logic [NumCh-1:0] once;
  logic [NumCh-1:0] match;

  ctdc_lane_expect #(
      .NumCh (NumCh),
      .lane_t(tp_lane_t)
  ) u_output (
      .lanes_i     (tp_o),
      .expect_i    (release_q[Delay-1]),
      .expect_ovf_i(release_ovf_q[Delay-1]),
      .expect_ver_i(release_ver_q[Delay-1]),
      .once_o      (once),
      .match_o     (match)
  );

  // Every release leaves on tp_o exactly once, Delay cycles later, with its flag and version.
  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    `CTDC_CHECK(OutputOnce_A, once[c])
  end

  for (genvar x = 0; x < NumCh; x++) begin : gen_lane
    `CTDC_CHECK(OutputChannel_A, !tp_o[x].valid || 32'(tp_o[x].ch) < NumCh)
    `CTDC_CHECK(OutputPayload_A, match[x])
  end
endmodule

// LOOKUP ORDER
module ctdc_lut_order_checks
  import ctdc_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input lookup_req_t    lookup_i,
    input interval_lane_t lane_o
);
  `include "ctdc_assert.svh"

  code_t     code_q[LutStages];
  logic      last_valid_q;
  code_t     last_code_q;
  ver_t      last_ver_q;
  interval_t last_x_q;

  always_ff @(posedge clk_i) begin
    code_q[0] <= lookup_i.code;
    for (int unsigned s = 1; s < LutStages; s++) begin
      code_q[s] <= code_q[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_code_q  <= '0;
      last_ver_q   <= '0;
      last_x_q     <= '0;
    end else if (lane_o.valid && !lane_o.ovf) begin
      last_valid_q <= 1'b1;
      last_code_q  <= code_q[LutStages-1];
      last_ver_q   <= lane_o.ver;
      last_x_q     <= lane_o.x;
    end
  end

  // Two lookups of one table version give intervals in the order of their codes.
  `CTDC_ASSERT(IntervalOrder_A,
               lane_o.valid && !lane_o.ovf && last_valid_q && lane_o.ver == last_ver_q
               |-> (code_q[LutStages-1] < last_code_q || lane_o.x >= last_x_q)
               && (code_q[LutStages-1] > last_code_q || lane_o.x <= last_x_q))
endmodule

// NOMINAL FILL
module ctdc_lut_fill_checks
  import ctdc_pkg::*;
#(
    parameter lut_edge_t Edge = '0
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      init_done_q,
    input code_t     fill_addr_q,
    input lut_word_t fill_data
);
  `include "ctdc_assert.svh"

  code_t     prev_addr_q;
  lut_word_t prev_data_q;

  always_ff @(posedge clk_i) begin
    prev_addr_q <= fill_addr_q;
    prev_data_q <= fill_data;
  end

  `CTDC_ASSERT(FillOrder_A, !init_done_q && fill_addr_q != '0
               |-> fill_addr_q == prev_addr_q + 1'b1 && fill_data >= prev_data_q)
  `CTDC_ASSERT(FillEdges_A, !init_done_q
               |-> (fill_addr_q != Edge.k_lo || fill_data == Edge.l_lo)
               && (fill_addr_q != Edge.k_hi || fill_data == Edge.l_hi))
endmodule

// CHECK OF A LOADED TABLE
module ctdc_lut_check_checks
  import ctdc_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      start_i,
    input lut_edge_t edge_i,
    input logic      read_o,
    input code_t     addr_o,
    input lut_word_t rdata_i,
    input logic      pass_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned WideW = LutW + 2;

  logic      read_q;
  code_t     addr_q;
  logic      any_q;
  lut_word_t prev_q;
  logic      bad_q;
  logic      bad_word;

  assign bad_word = (addr_q == edge_i.k_lo
                     && WideW'(edge_i.l_lo) > WideW'(rdata_i) + WideW'(edge_i.step))
      || (addr_q == edge_i.k_hi && WideW'(rdata_i) > WideW'(edge_i.l_hi) + WideW'(edge_i.step))
      || (any_q && rdata_i < prev_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      addr_q <= '0;
      any_q  <= 1'b0;
      prev_q <= '0;
      bad_q  <= 1'b0;
    end else begin
      read_q <= read_o;
      addr_q <= addr_o;
      if (start_i) begin
        any_q <= 1'b0;
        bad_q <= 1'b0;
      end else if (read_q) begin
        any_q  <= 1'b1;
        prev_q <= rdata_i;
        bad_q  <= bad_q || bad_word;
      end
    end
  end

  // A passing table has its span in order, its words in order and both extensions joined.
  `CTDC_ASSERT(CheckPassMeansValid_A, pass_o |-> edge_i.k_lo <= edge_i.k_hi && !bad_q)
endmodule

// ARMING
module ctdc_arm_checks
  import ctdc_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [HoldoffW-1:0] holdoff_i,
    input logic                trig_seen_i,
    input logic [    AgeW-1:0] trig_age_i,
    input logic                trig_arm_o,
    input logic                cal_arm_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned GapW = $clog2(ArmGap + 1);

  logic [GapW-1:0]     trig_low_q;
  logic                trig_arm_q;
  logic                cal_arm_q;
  logic                result_fall_q;
  logic [HoldoffW-1:0] holdoff_left;

  ctdc_holdoff_model u_holdoff (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .holdoff_i     (holdoff_i),
      .trig_seen_i   (trig_seen_i),
      .trig_age_i    (trig_age_i),
      .holdoff_left_o(holdoff_left)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_low_q    <= '0;
      trig_arm_q    <= 1'b0;
      cal_arm_q     <= 1'b0;
      result_fall_q <= 1'b0;
    end else begin
      trig_low_q <= trig_arm_o ? '0 : (trig_low_q == GapW'(ArmGap) ? trig_low_q : trig_low_q + 1'b1);
      trig_arm_q <= trig_arm_o;
      cal_arm_q  <= cal_arm_o;
      if (trig_arm_o) begin
        result_fall_q <= trig_seen_i;
      end
    end
  end

  `CTDC_ASSERT(HoldoffFromStop_A, trig_arm_o |-> holdoff_left == '0)
  `CTDC_ASSERT(CalRiseGap_A, cal_arm_o && !cal_arm_q |-> result_fall_q || trig_low_q == GapW'(ArmGap))
  `CTDC_ASSERT(TrigRiseGap_A,
               trig_arm_o && !trig_arm_q |-> result_fall_q || trig_low_q == GapW'(ArmGap))
endmodule

// TRIGGER RELEASE
// Each result is judged a cycle after it is presented. Age is counted from its stop cycle to the
// cycle it was presented, from the tag seen on tag_o in that cycle.
module ctdc_ingress_checks
  import ctdc_pkg::*;
#(
    parameter int unsigned NumCh = 8
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    init_done_i,
    input macro_res_t  [NumCh-1:0] macro_res_i,
    input tag_t                    tag_o,
    input lookup_req_t [NumCh-1:0] lookup_o,
    input logic        [NumCh-1:0] trig_seen_o,
    input logic        [NumCh-1:0] err_age_o,
    input logic        [NumCh-1:0] err_pend_o
);
  localparam int unsigned DueW = MaxAge;  // release due in 0 to MaxAge - 1 cycles

  tag_t shown_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_tag_q <= '0;
    end else begin
      shown_tag_q <= tag_o;
    end
  end

  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    macro_res_t            res_q;
    logic       [DueW-1:0] due_q;  // bit i: release due i cycles from now
    logic       [DueW-1:0] due_d;
    logic                  ovf_q;
    code_t                 code_q;
    tag_t                  age;
    tag_t                  wait_cycles;  // cycles from now to the release
    logic                  trig;
    logic                  age_ok;
    logic                  pend_busy;
    logic                  accept;
    logic                  bypass;
    logic                  release_due;
    logic                  release_ovf;
    code_t                 release_code;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        res_q <= '0;
      end else begin
        res_q       <= macro_res_i[c];
        res_q.valid <= macro_res_i[c].valid && init_done_i;
      end
    end

    assign age         = shown_tag_q - res_q.tag;
    assign wait_cycles = tag_t'(MaxAge) - age;  // release in S + 57, now is A + 1
    assign trig        = res_q.valid && !res_q.cal;
    assign age_ok      = age >= tag_t'(1) && age <= tag_t'(MaxAge);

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

    assign release_due  = due_q[0] || bypass;
    assign release_ovf  = bypass ? res_q.ovf : ovf_q;
    assign release_code = bypass ? res_q.code : code_q;

    `CTDC_CHECK(SeenIsTrigger_A, trig_seen_o[c] == trig)
    `CTDC_CHECK(AgeRefused_A, err_age_o[c] == (trig && !age_ok))
    `CTDC_CHECK(PendRefused_A, err_pend_o[c] == (trig && age_ok && pend_busy))
    `CTDC_CHECK(ReleaseOnce_A, lookup_o[c].valid == release_due)
    `CTDC_CHECK(ReleaseData_A, !release_due
                || (lookup_o[c].ovf == release_ovf && lookup_o[c].code == release_code))
  end
endmodule

// SORT
module ctdc_sort_checks
  import ctdc_pkg::*;
#(
    parameter int unsigned NumLanes = 8
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input frac_lane_t [NumLanes-1:0] lane_i,
    input frac_lane_t [NumLanes-1:0] lane_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned Levels = sort_stages(NumLanes);

  function automatic int unsigned count_matches(frac_lane_t [NumLanes-1:0] lanes, frac_lane_t lane);
    int unsigned count;
    count = 0;
    for (int unsigned x = 0; x < NumLanes; x++) begin
      count += int'(lanes[x].valid && lanes[x].ovf == lane.ovf && lanes[x].ch == lane.ch
                    && lanes[x].ver == lane.ver && lanes[x].frac == lane.frac);
    end
    return count;
  endfunction

  frac_lane_t [NumLanes-1:0] in_q[Levels];
  int unsigned               filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= 0;
    end else if (filled_q < Levels) begin
      filled_q <= filled_q + 1;
    end
  end

  always_ff @(posedge clk_i) begin
    in_q[0] <= lane_i;
    for (int unsigned l = 1; l < Levels; l++) begin
      in_q[l] <= in_q[l-1];
    end
  end

  // Every valid output lane came in Levels cycles earlier, as often as it leaves.
  for (genvar x = 0; x < NumLanes; x++) begin : gen_lane
    `CTDC_ASSERT(LaneKept_A, filled_q == Levels && lane_o[x].valid
                 |-> count_matches(in_q[Levels-1], lane_o[x]) == count_matches(lane_o, lane_o[x]))
  end
endmodule

// STREAM LOG ORDER AND GAPS
module ctdc_merge_stream_check
  import ctdc_pkg::*;
  import ctdc_merge_pkg::*;
#(
    parameter int unsigned NumCh = 8,
    parameter bit CheckOrder = 1'b0,
    parameter bit GroupGiven = 1'b0,
    localparam int unsigned NumBanks = NumCh + 1,
    localparam int unsigned SlotW = $clog2(MaxMarks + NumCh + 1)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input rebase_state_e              state_i,
    input cyc_t                       base_i,
    input ts_t                        offset_i,
    input tp_lane_t    [   NumCh-1:0] group_i,
    input record_t                    record_i     [NumBanks],
    input logic        [   SlotW-1:0] written_i,
    input logic        [       ChW:0] drop_events_i,
    input logic                       pre_valid_i,
    input lost_t                      pre_lost_i,
    input ts_t                        pre_ts_i,
    input logic                       post_valid_i,
    input lost_t                      post_lost_i,
    input ts_t                        post_ts_i,
    input logic                       rebase_valid_i,
    input logic                       mark_done_i
);
  localparam int unsigned OwedW = LostW + 2;

  typedef logic [OwedW-1:0] owed_t;

  function automatic rec_kind_e kind_of(record_t rec);
    return rec_kind_e'(rec[StreamW-1-:2]);
  endfunction

  function automatic ts_t ts_of(record_t rec);
    return rec[TsW-1:0];
  endfunction

  function automatic lost_t lost_of(record_t rec);
    rec_gap_t gap;
    gap = rec_gap_t'(rec);
    return gap.lost;
  endfunction

  // TIME BASE EPOCHS
  // Times are taken relative to the start of their time base, the value ts would have for frac 0
  // in the cycle the base was loaded, so one epoch is ordered by a plain 72-bit compare. The
  // written records keep the old epoch from the rebase until its marker is written.
  cyc_t cycles_q;  // cycles since the base was loaded
  ts_t  cur_start;
  ts_t  old_start_q;
  logic old_epoch_q;  // written records still in the epoch before the rebase
  ts_t  write_start;

  assign cur_start   = {base_i - cycles_q, FracW'(0)} - TsW'(offset_i[FracW-1:0]);
  assign write_start = old_epoch_q ? old_start_q : cur_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q    <= '0;
      old_start_q <= '0;
      old_epoch_q <= 1'b0;
    end else begin
      cycles_q <= (state_i == RebaseApply) ? '0 : cycles_q + cyc_t'(1);
      if (state_i == RebaseApply) begin
        old_start_q <= cur_start;
        old_epoch_q <= 1'b1;
      end else if (mark_done_i) begin
        old_epoch_q <= 1'b0;
      end
    end
  end

  // WRITE ORDER
  // Walk the records written this cycle in stream order. Every event and gap record must be at or
  // after the last one since the latest rebase marker.
  logic                   last_valid_q;
  ts_t                    last_rel_q;
  logic                   last_valid;
  ts_t                    last_rel;
  logic                   in_order;
  logic                   gap_counted;
  logic [LostW+SlotW-1:0] logged_sum;

  always_comb begin
    logic after_rebase;
    ts_t  rel;
    last_valid   = last_valid_q;
    last_rel     = last_rel_q;
    in_order     = 1'b1;
    gap_counted  = 1'b1;
    logged_sum   = '0;
    after_rebase = 1'b0;
    rel          = '0;
    for (int unsigned j = 0; j < NumBanks; j++) begin
      if (SlotW'(j) < written_i) begin
        rel = ts_of(record_i[j]) - (after_rebase ? cur_start : write_start);
        if (kind_of(record_i[j]) == RecRebase) begin
          after_rebase = 1'b1;
          last_valid   = 1'b0;
        end else begin
          in_order &= ~last_valid | (rel >= last_rel);
          last_valid = 1'b1;
          last_rel   = rel;
        end
        if (kind_of(record_i[j]) == RecGap) begin
          gap_counted &= lost_of(record_i[j]) != '0;
          logged_sum += (LostW + SlotW)'(lost_of(record_i[j]));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_rel_q   <= '0;
    end else begin
      last_valid_q <= last_valid;
      last_rel_q   <= last_rel;
    end
  end

  // GAP ACCOUNTING
  // Events dropped less events logged in written gap markers, against the pending markers.
  owed_t owed_q;
  owed_t pending;

  assign pending = (pre_valid_i ? OwedW'(pre_lost_i) : '0)
                 + (post_valid_i ? OwedW'(post_lost_i) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OwedW'(drop_events_i) - OwedW'(logged_sum);
    end
  end

  if (CheckOrder) begin : gen_order
    `CTDC_CHECK(StreamWriteOrder_A, in_order)
  end
  `CTDC_CHECK(GapNotEmpty_A, gap_counted)
  `CTDC_CHECK(DropsLogged_A, owed_q == pending)
  `CTDC_CHECK(DropsNotOverLogged_A, !owed_q[OwedW-1])

  // INDUCTION SUPPORT
  // Group events sit in the cycle before the base, written and pending ones at least two back.
  function automatic logic before_base(ts_t rel, cyc_t cycles, int unsigned back);
    return {1'b0, rel[TsW-1:FracW]} + (CycW + 1)'(back) <= {1'b0, cycles};
  endfunction

  logic group_ok;

  always_comb begin
    group_ok = 1'b1;
    for (int unsigned x = 0; x < NumCh; x++) begin
      if (group_i[x].valid) begin
        group_ok &= (group_i[x].ts - cur_start) >> FracW == TsW'(cycles_q - cyc_t'(1));
        if (x > 0) begin
          group_ok &= group_i[x-1].valid
              && (group_i[x].ts - cur_start) >= (group_i[x-1].ts - cur_start);
        end
      end
    end
  end

  // The epoch start only moves when a rebase lands, and cycles_q restarts from 0 there.
  ts_t  prev_start_q;
  logic start_held;

  always_ff @(posedge clk_i) begin
    prev_start_q <= cur_start;
  end

  assign start_held = cycles_q == '0 || cur_start == prev_start_q;

  if (GroupGiven) begin : gen_group_given
    `CTDC_GIVEN(GroupInBase_M, group_ok)
    `CTDC_GIVEN(MarkSlotEmpty_M, state_i != RebaseMark || !group_i[0].valid)
    `CTDC_GIVEN(EpochStartHeld_M, start_held)
  end else begin : gen_group_check
    `CTDC_CHECK(GroupInBase_A, group_ok)
    `CTDC_CHECK(MarkSlotEmpty_A, state_i != RebaseMark || !group_i[0].valid)
    `CTDC_CHECK(EpochStartHeld_A, start_held)
  end
  `CTDC_CHECK(EpochWithMarker_A, old_epoch_q == (state_i inside {RebaseMark, RebaseWait}))
  `CTDC_CHECK(RebasePendingWait_A, rebase_valid_i == (state_i == RebaseWait))
  `CTDC_CHECK(PostWithRebase_A, !post_valid_i || rebase_valid_i)
  if (CheckOrder) begin : gen_order_support
    `CTDC_CHECK(LastBeforeBase_A,
                !last_valid_q || old_epoch_q || before_base(last_rel_q, cycles_q, 2))
    `CTDC_CHECK(PreBeforeBase_A,
                !pre_valid_i || old_epoch_q
                || before_base(pre_ts_i - cur_start, cycles_q, 2))
    `CTDC_CHECK(PreAfterLast_A,
                !pre_valid_i || !last_valid_q || pre_ts_i - write_start >= last_rel_q)
    `CTDC_CHECK(PostBeforeBase_A,
                !post_valid_i || before_base(post_ts_i - cur_start, cycles_q, 2))
  end
  `CTDC_CHECK(PendingNotEmpty_A,
              (!pre_valid_i || pre_lost_i != '0) && (!post_valid_i || post_lost_i != '0))

endmodule

// STREAM FIFO
module ctdc_stream_fifo_checks
  import ctdc_pkg::*;
#(
    parameter int unsigned NumCh    = 8,
    parameter int unsigned NumBanks = NumCh + 1,
    parameter int unsigned SlotW    = 4
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [  SlotW-1:0] num_written,
    input logic [StreamW-1:0] list         [NumBanks],
    input logic               axis_tvalid_o,
    input logic               axis_tready_i,
    input logic [StreamW-1:0] axis_tdata_o
);
  `include "ctdc_assert.svh"

  logic [StreamW-1:0] queue[$];
  logic               order_ok;

  // Records leave in the order they were written, each once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue.delete();
      order_ok <= 1'b1;
    end else begin
      if (axis_tvalid_o && axis_tready_i) begin
        order_ok <= queue.size() != 0 && queue[0] == axis_tdata_o;
        if (queue.size() != 0) begin
          void'(queue.pop_front());
        end
      end else begin
        order_ok <= 1'b1;
      end
      for (int unsigned j = 0; j < NumBanks; j++) begin
        if (j < 32'(num_written)) begin
          queue.push_back(list[j]);
        end
      end
    end
  end

  `CTDC_ASSERT(RecordOrder_A, order_ok)
endmodule

// HISTOGRAM
module ctdc_hist_checks
  import ctdc_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      start_i,
    input cal_hit_t  hit_i,
    input logic      collect_o,
    input hist_bin_t bin_o
);
  `include "ctdc_assert.svh"

  logic [HitCntW-1:0] hits_q[NumBins];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < NumBins; k++) begin
        hits_q[k] <= '0;
      end
    end else if (start_i) begin
      for (int unsigned k = 0; k < NumBins; k++) begin
        hits_q[k] <= '0;
      end
    end else if (hit_i.valid && collect_o) begin
      hits_q[hit_i.code] <= hits_q[hit_i.code] + 1'b1;
    end
  end

  `CTDC_ASSERT(BinCount_A, bin_o.valid |-> HitCntW'(bin_o.count) == hits_q[bin_o.bin])
endmodule

// CUMULATIVE SCAN
module ctdc_cdf_checks
  import ctdc_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input lut_write_t lut_wr_o
);
  `include "ctdc_assert.svh"

  code_t prev_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_addr_q <= '1;
    end else if (lut_wr_o.valid) begin
      prev_addr_q <= lut_wr_o.addr;
    end
  end

  `CTDC_ASSERT(TableAddrOrder_A, lut_wr_o.valid && lut_wr_o.addr != '0 |-> lut_wr_o.addr == prev_addr_q + 1'b1)
endmodule

// BINDINGS
// Proofs instantiate the checkers they need, so the bindings are for simulation only.
`ifndef SYNTHESIS
bind ctdc_arm ctdc_arm_checks u_arm_checks (.*);
bind ctdc_ingress ctdc_ingress_checks #(.NumCh(NumCh)) u_ingress_checks (.*);
bind ctdc_stream_fifo ctdc_stream_fifo_checks #(
    .NumCh   (NumCh),
    .NumBanks(NumBanks),
    .SlotW   (SlotW)
) u_stream_fifo_checks (.*);
bind ctdc_merge ctdc_merge_stream_check #(
    .NumCh     (NumCh),
    .CheckOrder(1'b1)
) u_merge_stream_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .state_i       (state_q),
    .base_i        (base_q[CycW-1:0]),
    .offset_i      (offset_q),
    .group_i       (tp_q),
    .record_i      (u_fifo.list),
    .written_i     (u_fifo.num_written),
    .drop_events_i (drop_events_o),
    .pre_valid_i   (u_fifo.pre_valid_q),
    .pre_lost_i    (u_fifo.pre_lost_q),
    .pre_ts_i      (u_fifo.pre_ts_q),
    .post_valid_i  (u_fifo.post_valid_q),
    .post_lost_i   (u_fifo.post_lost_q),
    .post_ts_i     (u_fifo.post_ts_q),
    .rebase_valid_i(u_fifo.rebase_valid_q),
    .mark_done_i   (mark_done)
);
bind ctdc_sort ctdc_sort_checks #(.NumLanes(NumLanes)) u_sort_checks (.*);
bind ctdc_hist ctdc_hist_checks u_hist_checks (.*);
bind ctdc_cdf ctdc_cdf_checks u_cdf_checks (.*);
bind ctdc_lut_channel ctdc_lut_order_checks u_lut_order_checks (.*);
bind ctdc_lut ctdc_lut_fill_checks #(.Edge(NomEdge)) u_lut_fill_checks (.*);
bind ctdc_lut_check ctdc_lut_check_checks u_lut_check_checks (.*);
bind ctdc_top ctdc_path_checks #(.NumCh(NumCh)) u_path_checks (
    .clk_i    (clk_i),
    .rst_ni   (rst_n),
    .lookup_i (lookup),
    .version_i(version),
    .tp_o     (tp_o)
);
`endif
