// Stream write order of the merge at NumCh = 2, with the group and time base cut and given.
module ctdc_merge_order_formal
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
  logic                 rebase_applied;
  logic                 rebase_busy;
  logic                 cnt_load;
  cyc_t                 cnt_load_value;
  tp_lane_t [NumCh-1:0] tp;
  logic                 tvalid;
  record_t              tdata;
  logic                 tlast;
  logic     [    ChW:0] drop_events;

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
      .CheckOrder(1'b1),
      .GroupGiven(1'b1)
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
  // Same contract as the merge stream proof, which proves what is given here about the group.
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

  // GIVEN GROUP
  // The script cuts tp_q, group_size_q, base_q and offset_q, so they are free in every cycle.
  // What the merge stream proof asserts of them is assumed instead, the group size here and the
  // group times, the empty marker slot and the held epoch start in the checker.
  logic [ChW:0] tp_count;

  always_comb begin
    tp_count = '0;
    for (int unsigned x = 0; x < NumCh; x++) begin
      tp_count += (ChW + 1)'(u_dut.tp_q[x].valid);
    end
  end

  always_comb begin
    if (rst_ni) begin
      GroupSizeCount_M : assume (u_dut.group_size_q == tp_count);
    end
  end

  // INDUCTION SUPPORT
  // CTDC_CHECK comes from ctdc_checks.sv, which the script reads ahead of this file in one unit.
  `CTDC_CHECK(RebaseSlotKind_A,
              !u_dut.u_fifo.rebase_valid_q || u_dut.u_fifo.rebase_q.kind == RecRebase)
  `CTDC_CHECK(StateKnown_A, u_dut.state_q inside {RebaseIdle, RebaseHigh, RebaseArmed,
                                                  RebaseApply, RebaseMark, RebaseWait})

endmodule
