// Stream FIFO storage order, room and AXI4-Stream hold, following one written record chosen freely.
module ctdc_stream_fifo_formal
  import ctdc_pkg::*;
#(
    parameter int unsigned NumCh = 1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input tp_lane_t    [NumCh-1:0]  group_i,
    input logic        [    ChW:0]  group_size_i,
    input logic                     mark_i,
    input rec_rebase_t              mark_rec_i,
    input logic                     axis_tready_i,
    input logic                     pick_i,
    input logic        [    ChW:0]  pick_slot_i
);
  localparam int unsigned NumBanks = NumCh + 1;
  localparam int unsigned BankDepth = FifoBankDepth;
  localparam int unsigned Depth = NumBanks * BankDepth;
  localparam int unsigned PlaceW = $clog2(Depth);
  localparam int unsigned RowW = $clog2(BankDepth);
  localparam int unsigned HeldW = $clog2(Depth + 1);

  typedef logic [StreamW-1:0] record_t;
  typedef logic [PlaceW-1:0] place_t;
  typedef logic [HeldW-1:0] held_t;

  logic               mark_done;
  logic [ChW:0]       drop_events;
  logic               tvalid;
  record_t            tdata;
  logic               tlast;

  ctdc_stream_fifo #(
      .NumCh(NumCh)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .group_i      (group_i),
      .group_size_i (group_size_i),
      .mark_i       (mark_i),
      .mark_rec_i   (mark_rec_i),
      .mark_done_o  (mark_done),
      .drop_events_o(drop_events),
      .axis_tvalid_o(tvalid),
      .axis_tready_i(axis_tready_i),
      .axis_tdata_o (tdata),
      .axis_tlast_o (tlast)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // MERGE CONTRACT
  // Groups are packed from lane 0 with their size alongside. A rebase comes in a cycle with no
  // event and only after the previous marker has been written.
  logic mark_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_pending_q <= 1'b0;
    end else if (mark_i || mark_done) begin
      mark_pending_q <= !mark_done;
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned x = 0; x < NumCh; x++) begin
        assume (group_i[x].valid == (x < 32'(group_size_i)));
      end
      assume (32'(group_size_i) <= NumCh);
      if (mark_i) begin
        assume (!mark_pending_q);
        assume (mark_rec_i.kind == RecRebase);
        assume (group_size_i == '0);
      end
    end
  end

  // RECORDS HELD
  // Records written into the FIFO less beats taken, kept apart from the FIFO's own count.
  logic  beat;
  held_t held_q;

  assign beat = tvalid && axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + held_t'(u_dut.num_written) - held_t'(beat);
    end
  end

  // TRACKED RECORD
  // One record is picked in its write cycle, and the number of beats due ahead of it is kept.
  logic    pick;
  logic    tracking_q;
  record_t data_q;
  held_t   ahead_q;
  record_t picked;

  assign pick   = pick_i && !tracking_q && 32'(pick_slot_i) < 32'(u_dut.num_written);
  assign picked = u_dut.list[pick_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      data_q     <= '0;
      ahead_q    <= '0;
    end else if (pick) begin
      tracking_q <= 1'b1;
      data_q     <= picked;
      ahead_q    <= held_q + held_t'(pick_slot_i) - held_t'(beat);
    end else if (tracking_q && beat) begin
      tracking_q <= ahead_q != '0;
      ahead_q    <= ahead_q - 1'b1;
    end
  end

  // AXI4-STREAM HOLD
  logic    stall_q;
  record_t stall_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q      <= 1'b0;
      stall_data_q <= '0;
    end else begin
      stall_q      <= tvalid && !axis_tready_i;
      stall_data_q <= tdata;
    end
  end

  // FULL RATE
  // Once a record waits behind the output register, the stream goes on while the banks hold more.
  logic streaming_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streaming_q <= 1'b0;
    end else begin
      streaming_q <= tvalid && (u_dut.fetch_q || u_dut.buf_valid_q) && u_dut.stored_q != '0;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      AxisHold_A: assert (!stall_q || (tvalid && tdata == stall_data_q));
      AxisLast_A: assert (tlast == tvalid);
      HeldInRange_A: assert (held_q <= held_t'(Depth));
      RoomCountsAll_A: assert (32'(held_q) == Depth - 32'(u_dut.free_q));
      NoEmptyBeat_A: assert (!tvalid || held_q != '0);
      RoomCapIdle_A: assert ((u_dut.wanted <= u_dut.room) == (32'(u_dut.wanted) <= 32'(u_dut.free_q)));
      NoBubble_A: assert (!streaming_q || (tvalid && (u_dut.fetch_q || u_dut.buf_valid_q)));
      if (tracking_q && ahead_q == '0 && tvalid) begin
        RecordInOrder_A: assert (tdata == data_q);
      end
    end
  end

  // INDUCTION SUPPORT
  // Records ahead of the banks, in stream order: output register, buffer, read data.
  held_t  pipe;
  held_t  buf_index;
  held_t  fetch_index;
  place_t rd_place;
  place_t wr_place;
  place_t track_place;
  held_t  stored;  // records in the banks
  held_t  track_index;
  logic   in_banks;

  assign pipe        = held_t'(tvalid) + held_t'(u_dut.buf_valid_q) + held_t'(u_dut.fetch_q);
  assign buf_index   = held_t'(tvalid);
  assign fetch_index = held_t'(tvalid) + held_t'(u_dut.buf_valid_q);
  assign rd_place    = place_t'(32'(u_dut.rd_row_q) * NumBanks + 32'(u_dut.rd_bank_q));
  assign wr_place    = place_t'(32'(u_dut.wr_row_q) * NumBanks + 32'(u_dut.wr_bank_q));
  assign stored      = held_q - pipe;
  assign track_index = ahead_q - pipe;
  assign track_place = place_t'((32'(rd_place) + 32'(track_index)) % Depth);
  assign in_banks    = tracking_q && ahead_q >= pipe;

  always_comb begin
    if (rst_ni) begin
      assert (32'(u_dut.rd_row_q) < BankDepth && 32'(u_dut.wr_row_q) < BankDepth);
      assert (32'(u_dut.rd_bank_q) < NumBanks && 32'(u_dut.wr_bank_q) < NumBanks);
      assert (held_q >= pipe);
      assert (pipe <= held_t'(2));
      assert (!u_dut.buf_valid_q || tvalid);
      assert (32'(stored) == 32'(u_dut.stored_q));
      assert (32'(wr_place) == (32'(rd_place) + 32'(stored)) % Depth);
      if (u_dut.fetch_q) begin
        assert (32'(u_dut.fetch_bank_q) == (32'(u_dut.rd_bank_q) + NumBanks - 1) % NumBanks);
      end
      if (tracking_q) begin
        assert (ahead_q < held_q);
        if (u_dut.buf_valid_q && ahead_q == buf_index) begin
          assert (u_dut.buf_q == data_q);
        end
        if (u_dut.fetch_q && ahead_q == fetch_index) begin
          assert (u_dut.fetched == data_q);
        end
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    always_comb begin
      if (rst_ni && in_banks && 32'(track_place) % NumBanks == b) begin
        assert (u_dut.gen_bank[b].u_ram.mem_q[RowW'(32'(track_place) / NumBanks)] == data_q);
      end
    end
  end

endmodule
