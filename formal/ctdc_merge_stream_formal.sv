// Stream log order and gap accounting of the records written into the stream FIFO of the merge.
// Immediate in proofs, so that the induction assumes each check in its own step.
`ifdef SYNTHESIS
`define CTDC_STREAM_CHECK(name, expr) always_comb if (rst_ni) name : assert (expr);
`else
`define CTDC_STREAM_CHECK(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) expr);
`endif

module ctdc_merge_stream_check
  import ctdc_pkg::*;
  import ctdc_merge_pkg::*;
#(
    parameter int unsigned NumCh = 8,
    parameter bit CheckOrder = 1'b0,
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
    `CTDC_STREAM_CHECK(StreamWriteOrder_A, in_order)
  end
  `CTDC_STREAM_CHECK(GapNotEmpty_A, gap_counted)
  `CTDC_STREAM_CHECK(DropsLogged_A, owed_q == pending)
  `CTDC_STREAM_CHECK(DropsNotOverLogged_A, !owed_q[OwedW-1])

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

  `CTDC_STREAM_CHECK(GroupInBase_A, group_ok)
  `CTDC_STREAM_CHECK(EpochWithMarker_A,
                     old_epoch_q == (state_i inside {RebaseMark, RebaseWait}))
  `CTDC_STREAM_CHECK(RebasePendingWait_A, rebase_valid_i == (state_i == RebaseWait))
  `CTDC_STREAM_CHECK(MarkSlotEmpty_A, state_i != RebaseMark || !group_i[0].valid)
  `CTDC_STREAM_CHECK(PostWithRebase_A, !post_valid_i || rebase_valid_i)
  if (CheckOrder) begin : gen_order_support
    `CTDC_STREAM_CHECK(LastBeforeBase_A,
                       !last_valid_q || old_epoch_q || before_base(last_rel_q, cycles_q, 2))
    `CTDC_STREAM_CHECK(PreBeforeBase_A,
                       !pre_valid_i || old_epoch_q
                       || before_base(pre_ts_i - cur_start, cycles_q, 2))
    `CTDC_STREAM_CHECK(PreAfterLast_A,
                       !pre_valid_i || !last_valid_q || pre_ts_i - write_start >= last_rel_q)
    `CTDC_STREAM_CHECK(PostBeforeBase_A,
                       !post_valid_i || before_base(post_ts_i - cur_start, cycles_q, 2))
  end
  `CTDC_STREAM_CHECK(PendingNotEmpty_A,
                     (!pre_valid_i || pre_lost_i != '0) && (!post_valid_i || post_lost_i != '0))

endmodule

// Merge at NumCh = 2 with free events, counter, rebase requests and stream ready.
module ctdc_merge_stream_formal
  import ctdc_pkg::*;
  import ctdc_merge_pkg::*;
#(
    parameter int unsigned NumCh = 2
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input frac_lane_t  [NumCh-1:0] lane_i,
    input cyc_t                    cnt_i,
    input rebase_req_t             rebase_req_i,
    input logic                    axis_tready_i
);
  localparam int unsigned PadStages = pad_stages(NumCh);
  localparam int unsigned HalfW = CycW / 2;

  logic                    rebase_applied;
  logic                    rebase_busy;
  logic                    cnt_load;
  cyc_t                    cnt_load_value;
  tp_lane_t  [NumCh-1:0]   tp;
  logic                    tvalid;
  record_t                 tdata;
  logic                    tlast;
  logic      [    ChW:0]   drop_events;

  ctdc_merge #(
      .NumCh(NumCh)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lane_i          (lane_i),
      .cnt_i           (cnt_i),
      .rebase_req_i    (rebase_req_i),
      .rebase_applied_o(rebase_applied),
      .rebase_busy_o   (rebase_busy),
      .cnt_load_o      (cnt_load),
      .cnt_load_value_o(cnt_load_value),
      .tp_o            (tp),
      .axis_tvalid_o   (tvalid),
      .axis_tready_i   (axis_tready_i),
      .axis_tdata_o    (tdata),
      .axis_tlast_o    (tlast),
      .drop_events_o   (drop_events)
  );

  ctdc_merge_stream_check #(
      .NumCh     (NumCh),
      .CheckOrder(1'b0)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .state_i       (u_dut.state_q),
      .base_i        (u_dut.base_q[CycW-1:0]),
      .offset_i      (u_dut.offset_q),
      .group_i       (u_dut.tp_q),
      .record_i      (u_dut.u_fifo.list),
      .written_i     (u_dut.u_fifo.num_written),
      .drop_events_i (drop_events),
      .pre_valid_i   (u_dut.u_fifo.pre_valid_q),
      .pre_lost_i    (u_dut.u_fifo.pre_lost_q),
      .pre_ts_i      (u_dut.u_fifo.pre_ts_q),
      .post_valid_i  (u_dut.u_fifo.post_valid_q),
      .post_lost_i   (u_dut.u_fifo.post_lost_q),
      .post_ts_i     (u_dut.u_fifo.post_ts_q),
      .rebase_valid_i(u_dut.u_fifo.rebase_valid_q),
      .mark_done_i   (u_dut.u_fifo.mark_done_o)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // INPUT CONTRACT
  // Lanes are fed by one channel each. An epoch ends before the 48-bit cycle count runs out, and
  // a gap marker counts fewer than 2^31 events, so neither the relative time nor the lost count
  // wraps or saturates.
  always_comb begin
    for (int unsigned x = 0; x < NumCh; x++) begin
      for (int unsigned y = x + 1; y < NumCh; y++) begin
        assume (!(lane_i[x].valid && lane_i[y].valid && lane_i[x].ch == lane_i[y].ch));
      end
    end
    if (rst_ni) begin
      assume (u_check.cycles_q != '1);
      assume (!u_dut.u_fifo.pre_lost_q[LostW-1] && !u_dut.u_fifo.post_lost_q[LostW-1]);
    end
  end

  // INDUCTION SUPPORT
  // Every pad stage holds a packed group in fraction order.
  for (genvar p = 0; p <= PadStages; p++) begin : gen_pad
    always_comb begin
      if (rst_ni) begin
        for (int unsigned x = 1; x < NumCh; x++) begin
          if (u_dut.pad_in[p][x].valid) begin
            assert (u_dut.pad_in[p][x-1].valid);
            assert (u_dut.pad_in[p][x-1].frac <= u_dut.pad_in[p][x].frac);
          end
        end
      end
    end
  end

  logic [ChW:0] tp_count;

  always_comb begin
    tp_count = '0;
    for (int unsigned x = 0; x < NumCh; x++) begin
      tp_count += (ChW + 1)'(u_dut.tp_q[x].valid);
    end
  end

  // Time base and shadow base, as the merge's own assertions state them.
  logic [HalfW:0] low_base;
  logic [HalfW:0] low_less;

  assign low_base = {u_dut.low_carry_base_q, u_dut.next_base_q[HalfW-1:0]};
  assign low_less = {u_dut.low_carry_less_q, u_dut.next_less_q[HalfW-1:0]};

  always_comb begin
    if (rst_ni) begin
      assert (u_dut.group_size_q == tp_count);
      assert (u_dut.base_less_q[CycW-1:0] == u_dut.base_q[CycW-1:0] - cyc_t'(1));
      assert (u_dut.base_q[CycW] == &u_dut.base_q[HalfW-1:0]);
      assert (u_dut.base_less_q[CycW] == &u_dut.base_less_q[HalfW-1:0]);
      if (u_dut.state_q == RebaseHigh) begin
        assert (low_base == low_less + (HalfW + 1)'(1));
      end
      if (u_dut.state_q inside {RebaseArmed, RebaseApply}) begin
        assert (u_dut.next_less_q[CycW-1:0] == u_dut.next_base_q[CycW-1:0] - cyc_t'(1));
        assert (u_dut.next_base_q[CycW] == &u_dut.next_base_q[HalfW-1:0]);
        assert (u_dut.next_less_q[CycW] == &u_dut.next_less_q[HalfW-1:0]);
      end
      if (u_dut.state_q == RebaseApply) begin
        assert (!u_dut.last[0].valid);
      end
      if (u_dut.u_fifo.rebase_valid_q) begin
        assert (u_dut.u_fifo.rebase_q.kind == RecRebase);
      end
      assert (u_dut.state_q inside {RebaseIdle, RebaseHigh, RebaseArmed, RebaseApply, RebaseMark,
                                    RebaseWait});
    end
  end

endmodule
