// Stream log FIFO in register-file banks, with gap and rebase marker slots and a prefetched output.
module ctdc_stream_fifo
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
    input  tp_lane_t    [  NumCh-1:0] group_i,
    input  logic        [      ChW:0] group_size_i,
    input  logic                      mark_i,
    input  rec_rebase_t               mark_rec_i,
    output logic                      mark_done_o,
    output logic        [      ChW:0] drop_events_o,
    output logic                      axis_tvalid_o,
    input  logic                      axis_tready_i,
    output logic        [StreamW-1:0] axis_tdata_o,
    output logic                      axis_tlast_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned NumBanks = NumCh + 1;
  localparam int unsigned BankDepth = FifoBankDepth;
  localparam int unsigned Depth = fifo_depth(NumCh);
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned RowW = $clog2(BankDepth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned SlotW = $clog2(MaxMarks + NumCh + 1);  // records offered in one cycle
  localparam int unsigned PipeW = 2;
  localparam int unsigned MaxPipe = 2;  // read stage, buffer and output register together

  typedef logic [BankW-1:0] bank_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [SlotW-1:0] slots_t;
  typedef logic [PipeW-1:0] pipe_t;

  // RECORDS
  // The lane's valid bit decides whether the record is written, not what it holds.
  // verilator lint_off UNUSEDSIGNAL
  function automatic record_t event_record(tp_lane_t lane);
    rec_event_t rec;
    rec      = '0;
    rec.kind = RecEvent;
    rec.ovf  = lane.ovf;
    rec.ch   = lane.ch;
    rec.ver  = lane.ver;
    rec.ts   = lane.ts;
    return record_t'(rec);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic record_t gap_record(lost_t lost, ts_t ts);
    rec_gap_t rec;
    rec      = '0;
    rec.kind = RecGap;
    rec.lost = lost;
    rec.ts   = ts;
    return record_t'(rec);
  endfunction

  function automatic lost_t saturating_add(lost_t lost, logic [ChW:0] size);
    logic [LostW:0] sum;
    sum = {1'b0, lost} + (LostW + 1)'(size);
    return sum[LostW] ? '1 : sum[LostW-1:0];
  endfunction

  function automatic row_t next_row(row_t row);
    return (row == row_t'(BankDepth - 1)) ? '0 : row + row_t'(1);
  endfunction

  // PENDING MARKERS
  // Slots in stream order: a gap before the rebase, the rebase, a gap after it.
  logic              pre_valid_q;
  lost_t             pre_lost_q;
  ts_t               pre_ts_q;
  logic              rebase_valid_q;
  rec_rebase_t       rebase_q;
  logic              post_valid_q;
  lost_t             post_lost_q;
  ts_t               post_ts_q;

  logic              rebase_valid;  // pending or offered this cycle
  rec_rebase_t       rebase_rec;
  logic        [1:0] mark_count;
  record_t           mark_list                                      [MaxMarks];

  assign rebase_valid = rebase_valid_q | mark_i;
  assign rebase_rec   = mark_i ? mark_rec_i : rebase_q;
  assign mark_count   = 2'(pre_valid_q) + 2'(rebase_valid) + 2'(post_valid_q);

  // A gap after the rebase exists only while the rebase waits, so the list packs in order.
  always_comb begin
    mark_list[0] = gap_record(post_lost_q, post_ts_q);
    mark_list[1] = gap_record(post_lost_q, post_ts_q);
    mark_list[2] = gap_record(post_lost_q, post_ts_q);
    if (pre_valid_q) begin
      mark_list[0] = gap_record(pre_lost_q, pre_ts_q);
      if (rebase_valid) begin
        mark_list[1] = record_t'(rebase_rec);
      end
    end else if (rebase_valid) begin
      mark_list[0] = record_t'(rebase_rec);
    end
  end

  // ROOM
  // Room is the depth less every record held, the read stage, buffer and output register
  // included, so a beat frees its entry from the next cycle.
  count_t free_q;  // kept instead of the fill count, so the room check starts at a flop
  count_t stored_q;  // records in the banks
  bank_t  wr_bank_q;
  row_t   wr_row_q;
  bank_t  rd_bank_q;
  row_t   rd_row_q;

  slots_t room;  // records that can be written this cycle, at most one per bank
  slots_t wanted;
  logic   group_fits;
  logic   keep;
  logic   drop;
  logic   pre_room;
  logic   pre_written;
  logic   rebase_written;
  logic   post_written;
  slots_t marks_written;
  slots_t num_written;

  assign room           = (free_q > count_t'(NumBanks)) ? slots_t'(NumBanks) : slots_t'(free_q);
  assign wanted         = slots_t'(mark_count) + slots_t'(group_size_i);
  assign group_fits     = wanted <= room;
  assign keep           = (group_size_i != '0) & group_fits;
  assign drop           = (group_size_i != '0) & ~group_fits;

  // A gap marker goes in ahead of a kept group, or alone with room left for a full group behind
  // it, even in a cycle whose group is dropped. Written any earlier, it lets the next group of the
  // same run drop and log a second marker.
  assign pre_room       = free_q >= count_t'(NumCh + 1);
  assign pre_written    = pre_valid_q & (keep | pre_room);
  assign rebase_written = rebase_valid & (keep | (pre_valid_q ? pre_written : free_q != '0));

  // The gap after a rebase waits for a kept group, or moves up once the rebase is written. It
  // never has room alone in the rebase's cycle, because the FIFO frees at most one record a cycle.
  assign post_written   = post_valid_q & keep;

  assign marks_written  = slots_t'(pre_written) + slots_t'(rebase_written) + slots_t'(post_written);
  assign num_written    = keep ? wanted : marks_written;

  assign drop_events_o  = drop ? group_size_i : '0;

  // WRITE LIST
  // Position j of the list goes to bank wr_bank + j. Markers come first, then the group.
  record_t list[NumBanks];

  for (genvar j = 0; j < NumBanks; j++) begin : gen_list
    record_t choice[MaxMarks+1];

    for (genvar shift = 0; shift <= MaxMarks; shift++) begin : gen_shift
      localparam int Lane = j - shift;

      if (Lane < 0) begin : gen_mark
        assign choice[shift] = mark_list[j];
      end else if (Lane < int'(NumCh)) begin : gen_event
        assign choice[shift] = event_record(group_i[j-shift]);
      end else begin : gen_none
        assign choice[shift] = '0;
      end
    end

    assign list[j] = choice[mark_count];
  end

  // BANKS
  logic    issue;  // read of the entry at the read pointer
  record_t bank_rdata[NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    bank_t position;
    logic  write;
    row_t  row;
    logic  read;

    assign position = bank_t'(b) - wr_bank_q
                      + ((bank_t'(b) < wr_bank_q) ? bank_t'(NumBanks) : bank_t'(0));
    assign write = slots_t'(position) < num_written;
    assign row = (bank_t'(b) >= wr_bank_q) ? wr_row_q : next_row(wr_row_q);
    assign read = issue & (rd_bank_q == bank_t'(b));

    ctdc_ram_2p #(
        .Depth(BankDepth),
        .Width(StreamW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (write),
        .waddr_i(row),
        .wdata_i(list[position]),
        .re_i   (read),
        .raddr_i(rd_row_q),
        .rdata_o(bank_rdata[b])
    );

    `CTDC_ASSERT(NoReadOfWrite_A, !(write && read && row == rd_row_q))
  end

  // POINTERS
  logic           beat;
  logic [BankW:0] wr_sum;
  logic           wr_wrap;

  assign wr_sum  = {1'b0, wr_bank_q} + (BankW + 1)'(num_written);
  assign wr_wrap = wr_sum >= (BankW + 1)'(NumBanks);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q    <= count_t'(Depth);
      stored_q  <= '0;
      wr_bank_q <= '0;
      wr_row_q  <= '0;
      rd_bank_q <= '0;
      rd_row_q  <= '0;
    end else begin
      free_q   <= free_q - count_t'(num_written) + count_t'(beat);
      stored_q <= stored_q + count_t'(num_written) - count_t'(issue);
      if (wr_wrap) begin
        wr_bank_q <= bank_t'(wr_sum - (BankW + 1)'(NumBanks));
        wr_row_q  <= next_row(wr_row_q);
      end else begin
        wr_bank_q <= bank_t'(wr_sum);
      end
      if (issue) begin
        if (rd_bank_q == bank_t'(NumBanks - 1)) begin
          rd_bank_q <= '0;
          rd_row_q  <= next_row(rd_row_q);
        end else begin
          rd_bank_q <= rd_bank_q + bank_t'(1);
        end
      end
    end
  end

  // MARKER UPDATE
  logic  rebase_left;
  logic  base_valid;  // gap left ahead of any new drop once the rebase is gone
  lost_t base_lost;
  ts_t   base_ts;
  logic  gap_valid;  // gap that takes the dropped group
  ts_t   last_ts;
  lost_t pre_grown;
  lost_t post_grown;
  lost_t grown_lost;

  assign rebase_left = rebase_valid & ~rebase_written;

  // A written rebase took the gap before it along, so the gap after it moves up.
  assign base_valid = rebase_valid ? post_valid_q & ~post_written : pre_valid_q & ~pre_written;
  assign base_lost  = rebase_valid ? post_lost_q : pre_lost_q;
  assign base_ts    = rebase_valid ? post_ts_q : pre_ts_q;

  assign gap_valid  = rebase_left ? post_valid_q & ~post_written : base_valid;

  // The group is packed and sorted, so its last lane holds the latest event.
  assign last_ts = group_i[group_size_i-1'b1].ts;

  // Both sums start at flops, ahead of the choice of the gap they grow.
  assign pre_grown  = saturating_add(pre_lost_q, group_size_i);
  assign post_grown = saturating_add(post_lost_q, group_size_i);

  always_comb begin
    if (!gap_valid) begin
      grown_lost = lost_t'(group_size_i);
    end else if (rebase_valid) begin
      grown_lost = post_grown;
    end else begin
      grown_lost = pre_grown;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q    <= 1'b0;
      rebase_valid_q <= 1'b0;
      post_valid_q   <= 1'b0;
    end else if (rebase_left) begin
      pre_valid_q    <= pre_valid_q & ~pre_written;
      rebase_valid_q <= 1'b1;
      post_valid_q   <= (post_valid_q & ~post_written) | drop;
    end else begin
      pre_valid_q    <= base_valid | drop;
      rebase_valid_q <= 1'b0;
      post_valid_q   <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mark_i) begin
      rebase_q <= mark_rec_i;
    end
    if (rebase_left) begin
      if (drop) begin
        post_lost_q <= grown_lost;
        post_ts_q   <= last_ts;
      end
    end else if (drop) begin
      pre_lost_q <= grown_lost;
      pre_ts_q   <= last_ts;
    end else begin
      pre_lost_q <= base_lost;
      pre_ts_q   <= base_ts;
    end
  end

  assign mark_done_o = rebase_written;

  // READ STAGE AND OUTPUT
  // The data of a read issued in cycle n is at its bank's output in n + 1 and goes to the output
  // register, or to the buffer while the register is held. A read is issued only while at most
  // one record will be left in the read stage, buffer and output register after the beat.
  logic    fetch_q;  // read data at the bank output
  bank_t   fetch_bank_q;
  logic    buf_valid_q;
  record_t buf_q;
  logic    tvalid_q;
  record_t tdata_q;

  pipe_t   pipe;
  logic    load;  // output register takes a record
  record_t fetched;

  assign pipe    = pipe_t'(fetch_q) + pipe_t'(buf_valid_q) + pipe_t'(tvalid_q);
  assign beat    = tvalid_q & axis_tready_i;
  assign load    = ~tvalid_q | axis_tready_i;
  assign issue   = (stored_q != '0) & ((pipe < pipe_t'(MaxPipe)) | beat);
  assign fetched = bank_rdata[fetch_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q      <= 1'b0;
      fetch_bank_q <= '0;
      buf_valid_q  <= 1'b0;
      tvalid_q     <= 1'b0;
    end else begin
      fetch_q <= issue;
      if (issue) begin
        fetch_bank_q <= rd_bank_q;
      end
      if (load) begin
        tvalid_q    <= buf_valid_q | fetch_q;
        buf_valid_q <= 1'b0;
      end else if (fetch_q) begin
        buf_valid_q <= 1'b1;
      end
    end
  end

  // The output data is reset because every output is low in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tdata_q <= '0;
    end else if (load && buf_valid_q) begin
      tdata_q <= buf_q;
    end else if (load && fetch_q) begin
      tdata_q <= fetched;
    end
  end

  // The buffer fills only behind a held output register, and then no other read is in flight.
  always_ff @(posedge clk_i) begin
    if (fetch_q && !load) begin
      buf_q <= fetched;
    end
  end

  assign axis_tvalid_o = tvalid_q;
  assign axis_tdata_o  = tdata_q;
  assign axis_tlast_o  = tvalid_q;

  // ASSERTIONS
  function automatic int unsigned place(row_t row, bank_t bank);
    return 32'(row) * NumBanks + 32'(bank);
  endfunction

  function automatic int unsigned group_count(tp_lane_t [NumCh-1:0] group);
    int unsigned size;
    size = 0;
    for (int unsigned x = 0; x < NumCh; x++) begin
      if (group[x].valid) begin
        size++;
      end
    end
    return size;
  endfunction

  `CTDC_ASSERT(AxisHold_A, tvalid_q && !axis_tready_i |=> tvalid_q && $stable(tdata_q))
  `CTDC_ASSERT(NoOverflow_A, count_t'(num_written) <= free_q)
  `CTDC_ASSERT(BankRoom_A, 32'(stored_q) + 32'(num_written) <= Depth)
  `CTDC_ASSERT(NoEmptyBeat_A, beat |-> free_q != count_t'(Depth))
  `CTDC_ASSERT(HeldAgree_A, 32'(stored_q) + 32'(pipe) == Depth - 32'(free_q))
  `CTDC_ASSERT(SlotsPerCycle_A, num_written <= slots_t'(NumBanks))
  `CTDC_ASSERT(RoomCapIdle_A, (wanted <= room) == (32'(wanted) <= 32'(free_q)))
  `CTDC_ASSERT(RowsInRange_A, 32'(wr_row_q) < BankDepth && 32'(rd_row_q) < BankDepth)
  `CTDC_ASSERT(BanksInRange_A, 32'(wr_bank_q) < NumBanks && 32'(rd_bank_q) < NumBanks)
  `CTDC_ASSERT(PointersAgree_A, (place(wr_row_q, wr_bank_q) + Depth - place(rd_row_q, rd_bank_q
               )) % Depth == 32'(stored_q) % Depth)
  `CTDC_ASSERT(PipeBound_A, pipe <= pipe_t'(MaxPipe))
  `CTDC_ASSERT(BufferBehindOutput_A, buf_valid_q |-> tvalid_q)
  `CTDC_ASSERT(BufferFree_A, fetch_q |-> !buf_valid_q)
  `CTDC_ASSERT(Streaming_A, tvalid_q && (fetch_q || buf_valid_q) && stored_q != '0 |=> tvalid_q
               && (fetch_q || buf_valid_q))
  `CTDC_ASSERT(GroupSize_A, group_size_i == (ChW + 1)'(group_count(group_i)))
  `CTDC_ASSERT(PostNeedsRebase_A, post_valid_q |-> rebase_valid_q)
  `CTDC_ASSERT(OneRebasePending_A, mark_i |-> !rebase_valid_q)
  `CTDC_ASSERT(MarkRecKind_A, mark_i |-> mark_rec_i.kind == RecRebase)
  `CTDC_ASSERT(DropWholeGroup_A, drop |-> !group_fits && drop_events_o == group_size_i)
  `CTDC_ASSERT(RebaseBehindPre_A, rebase_written && pre_valid_q |-> pre_written)
  `CTDC_ASSERT(PostBehindRebase_A, post_written |-> rebase_written)
  `CTDC_ASSERT(PostNeverAlone_A,
               post_valid_q && rebase_written && !keep |-> free_q <= count_t'(NumCh + 1))
  `CTDC_ASSERT(KeepTakesMarkers_A, keep |-> marks_written == slots_t'(mark_count))
  `CTDC_ASSERT_KNOWN(TvalidKnown_A, tvalid_q)
  `CTDC_ASSERT_KNOWN(DropKnown_A, drop_events_o)

`ifdef CTDC_ASSERTIONS_ON
  function automatic logic in_order(ts_t earlier, ts_t later);
    ts_t ahead;
    ahead = later - earlier;
    return ~ahead[TsW-1];
  endfunction

  // Stream time order between rebase markers, compared in the half window ahead modulo 2^72.
  rec_kind_e beat_kind;
  ts_t       beat_ts;
  ts_t       prev_ts_q;
  logic      prev_valid_q;

  assign beat_kind = rec_kind_e'(tdata_q[StreamW-1-:2]);
  assign beat_ts   = tdata_q[TsW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_ts_q    <= '0;
    end else if (tvalid_q && axis_tready_i) begin
      prev_valid_q <= beat_kind != RecRebase;
      prev_ts_q    <= beat_ts;
    end
  end

  // Walk the records written in stream order, carrying the last kind over from the cycle before.
  logic gap_last_q;
  logic gap_last;
  logic gap_pair;  // two gap markers with nothing between them

  always_comb begin
    gap_last = gap_last_q;
    gap_pair = 1'b0;
    for (int unsigned j = 0; j < NumBanks; j++) begin
      if (slots_t'(j) < num_written) begin
        gap_pair |= gap_last & (rec_kind_e'(list[j][StreamW-1-:2]) == RecGap);
        gap_last = rec_kind_e'(list[j][StreamW-1-:2]) == RecGap;
      end
    end
  end

  logic prev_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_last_q <= 1'b0;
      prev_gap_q <= 1'b0;
    end else begin
      gap_last_q <= gap_last;
      if (tvalid_q && axis_tready_i) begin
        prev_gap_q <= beat_kind == RecGap;
      end
    end
  end

  `CTDC_ASSERT(GapPerRun_A, !gap_pair)
  `CTDC_ASSERT(GapBeatsApart_A, tvalid_q && prev_gap_q |-> beat_kind != RecGap)
  `CTDC_ASSERT(StreamOrdered_A, tvalid_q && prev_valid_q && beat_kind != RecRebase |-> in_order(
                                prev_ts_q, beat_ts))
  `CTDC_ASSERT(StreamKind_A, tvalid_q |-> beat_kind != rec_kind_e'(2'd3))
`endif

  `CTDC_COVER(DropIntoGap_C, drop && gap_valid)
  `CTDC_COVER(GapWithGroup_C, pre_written && keep)
  `CTDC_COVER(GapAlone_C, pre_written && !keep)
  `CTDC_COVER(GapHeldWithRoom_C, pre_valid_q && !pre_written && free_q != '0)
  `CTDC_COVER(RebaseWhileFull_C, mark_i && free_q == '0)
  `CTDC_COVER(RebaseBehindGap_C, rebase_written && pre_written)
  `CTDC_COVER(GapAfterRebase_C, rebase_left && drop)
  `CTDC_COVER(AllSlots_C, num_written == slots_t'(NumBanks))
  `CTDC_COVER(BufferUsed_C, fetch_q && !load)

endmodule
