// Segment ring: read index, queue count, readout flag, record tally and done.
module ctdc_acq_seg
  import ctdc_acq_pkg::*;
(
    input logic clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // SETTINGS AND COMMANDS
    // Only the segment size and REC_COUNT are used here.
    // verilator lint_off UNUSEDSIGNAL
    input layout_t layout_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic    enable_i,
    input logic    start_i,
    input logic    clear_i,

    // WRITER AND READOUT
    input logic close_i,
    input logic read_start_i,
    input logic read_free_i,

    output seg_status_t status_o
);

  `include "ctdc_assert.svh"

  // LAYOUT
  // The REC_COUNT copies lag the setting by a cycle, which is harmless because it only changes
  // while acquisition is disabled.
  logic       [SegLog2W-1:0] seg_log2;
  seg_cnt_t                  num_seg;
  seg_cnt_t                  num_seg_last;  // NumSeg - 1
  seg_idx_t                  seg_mask;
  logic                      limited_q;  // REC_COUNT is not 0
  rec_count_t                rec_last_q;  // REC_COUNT - 1

  always_comb begin
    seg_log2 = layout_i.seg_log2;
    if (seg_log2 < SegLog2W'(SegLog2Min)) begin
      seg_log2 = SegLog2W'(SegLog2Min);
    end else if (seg_log2 > SegLog2W'(SegLog2Max)) begin
      seg_log2 = SegLog2W'(SegLog2Max);
    end
  end

  assign num_seg      = seg_cnt_t'(MemWords >> seg_log2);
  assign num_seg_last = num_seg - seg_cnt_t'(1);
  assign seg_mask     = seg_idx_t'(num_seg_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limited_q  <= 1'b0;
      rec_last_q <= '0;
    end else begin
      limited_q  <= layout_i.rec_count != '0;
      rec_last_q <= layout_i.rec_count - rec_count_t'(1);
    end
  end

  // RING
  // A layout write may leave the indices past the new number of segments while every segment is
  // free, so they are taken modulo NumSeg wherever they are used.
  seg_idx_t   read_idx_q;
  seg_idx_t   fill_idx_q;  // read_idx + count
  seg_idx_t   read_idx;
  seg_idx_t   fill_idx;
  seg_cnt_t   count_q;  // complete and reading
  logic       reading_q;
  rec_count_t tally_q;  // records closed since start or CLEAR
  logic       done_q;
  logic       full_q;
  logic       avail_q;  // a segment is free and acquisition is not done
  logic       reach_done;
  logic       full_next;

  assign reach_done = close_i && limited_q && tally_q == rec_last_q;
  assign read_idx   = read_idx_q & seg_mask;
  assign fill_idx   = fill_idx_q & seg_mask;

  // Full after this cycle's close and free, from registered compares only.
  logic [1:0] change;

  assign change = {close_i, read_free_i};

  always_comb begin
    case (change)
      2'b10:   full_next = count_q == num_seg_last;
      2'b01:   full_next = 1'b0;
      default: full_next = full_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_idx_q <= '0;
      fill_idx_q <= '0;
      count_q    <= '0;
      reading_q  <= 1'b0;
      tally_q    <= '0;
      done_q     <= 1'b0;
      full_q     <= 1'b0;
      avail_q    <= 1'b1;
    end else if (clear_i) begin
      read_idx_q <= '0;
      fill_idx_q <= '0;
      count_q    <= '0;
      reading_q  <= 1'b0;
      tally_q    <= '0;
      done_q     <= 1'b0;
      full_q     <= 1'b0;
      avail_q    <= 1'b1;
    end else begin
      if (read_free_i) begin
        read_idx_q <= (read_idx + seg_idx_t'(1)) & seg_mask;
      end
      if (close_i) begin
        fill_idx_q <= (fill_idx + seg_idx_t'(1)) & seg_mask;
      end
      if (close_i && !read_free_i) begin
        count_q <= count_q + seg_cnt_t'(1);
      end else if (read_free_i && !close_i) begin
        count_q <= count_q - seg_cnt_t'(1);
      end

      if (read_free_i) begin
        reading_q <= 1'b0;
      end else if (read_start_i) begin
        reading_q <= 1'b1;
      end

      if (start_i) begin
        tally_q <= '0;
        done_q  <= 1'b0;
      end else begin
        if (close_i) begin
          tally_q <= tally_q + rec_count_t'(1);
        end
        if (reach_done) begin
          done_q <= 1'b1;
        end
      end

      full_q  <= full_next;
      avail_q <= !full_next && (start_i || !(done_q || reach_done));
    end
  end

  // STATUS
  always_comb begin
    status_o.filling  = enable_i && avail_q;
    status_o.fill_idx = fill_idx;
    status_o.queued   = count_q != '0 && !reading_q;
    status_o.read_idx = read_idx;
    status_o.reading  = reading_q;
    status_o.count    = count_q;
    status_o.full     = full_q;
    status_o.done     = done_q;
  end

  // ASSERTIONS
  `CTDC_ASSERT(CountBound_A, count_q <= num_seg)
  `CTDC_ASSERT(FullMatchesCount_A, full_q == (count_q == num_seg))
  `CTDC_ASSERT(AvailMatchesState_A, avail_q == (!full_q && !done_q))
  `CTDC_ASSERT(FillFollowsRead_A, fill_idx == ((read_idx + seg_idx_t'(count_q)) & seg_mask))
  `CTDC_ASSERT(CloseWhileFilling_A, close_i |-> status_o.filling)
  `CTDC_ASSERT(StartWhenQueued_A, read_start_i |-> status_o.queued)
  `CTDC_ASSERT(FreeWhileReading_A, read_free_i |-> reading_q && !read_start_i)
  `CTDC_ASSERT(ReadingHoldsSegment_A, reading_q |-> count_q != '0)
  `CTDC_ASSERT(CommandsWhileDisabled_A, start_i || clear_i |-> !enable_i && !close_i)
  `CTDC_ASSERT(ClearWhileIdle_A, clear_i |-> !reading_q && !read_start_i)
  `CTDC_ASSERT_KNOWN(StatusKnown_A, status_o)

  `CTDC_COVER(FullThenFree_C, full_q && read_free_i)
  `CTDC_COVER(CloseAndFree_C, close_i && read_free_i)
  `CTDC_COVER(DoneReached_C, reach_done)
  `CTDC_COVER(LastSegmentCloses_C, close_i && full_next)

endmodule
