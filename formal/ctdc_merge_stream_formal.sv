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
    ResetFirst_M : assume (rst_ni == started_q);
  end

  // INPUT CONTRACT
  // Lanes are fed by one channel each. An epoch ends before the 48-bit cycle count runs out, and
  // a gap marker counts fewer than 2^31 events, so neither the relative time nor the lost count
  // wraps or saturates.
  always_comb begin
    for (int unsigned x = 0; x < NumCh; x++) begin
      for (int unsigned y = x + 1; y < NumCh; y++) begin
        LaneOwnChannel_M :
        assume (!(lane_i[x].valid && lane_i[y].valid && lane_i[x].ch == lane_i[y].ch));
      end
    end
    if (rst_ni) begin
      EpochShort_M : assume (u_check.cycles_q != '1);
      LostUnsaturated_M :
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
            PadPacked_A : assert (u_dut.pad_in[p][x-1].valid);
            PadOrdered_A : assert (u_dut.pad_in[p][x-1].frac <= u_dut.pad_in[p][x].frac);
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
      GroupSizeCount_A : assert (u_dut.group_size_q == tp_count);
      BaseLessBelow_A :
      assert (u_dut.base_less_q[CycW-1:0] == u_dut.base_q[CycW-1:0] - cyc_t'(1));
      BaseFlag_A : assert (u_dut.base_q[CycW] == &u_dut.base_q[HalfW-1:0]);
      BaseLessFlag_A : assert (u_dut.base_less_q[CycW] == &u_dut.base_less_q[HalfW-1:0]);
      if (u_dut.state_q == RebaseHigh) begin
        ShadowLowStep_A : assert (low_base == low_less + (HalfW + 1)'(1));
      end
      if (u_dut.state_q inside {RebaseArmed, RebaseApply}) begin
        ShadowLessBelow_A :
        assert (u_dut.next_less_q[CycW-1:0] == u_dut.next_base_q[CycW-1:0] - cyc_t'(1));
        ShadowFlag_A : assert (u_dut.next_base_q[CycW] == &u_dut.next_base_q[HalfW-1:0]);
        ShadowLessFlag_A : assert (u_dut.next_less_q[CycW] == &u_dut.next_less_q[HalfW-1:0]);
      end
      if (u_dut.state_q == RebaseApply) begin
        ApplySlotEmpty_A : assert (!u_dut.last[0].valid);
      end
      if (u_dut.u_fifo.rebase_valid_q) begin
        RebaseSlotKind_A : assert (u_dut.u_fifo.rebase_q.kind == RecRebase);
      end
      StateKnown_A :
      assert (u_dut.state_q inside {RebaseIdle, RebaseHigh, RebaseArmed, RebaseApply, RebaseMark,
                                    RebaseWait});
    end
  end

endmodule
