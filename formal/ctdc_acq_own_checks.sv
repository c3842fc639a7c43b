// Segment ownership and record order of the acquisition controller, for proofs and simulation.

// The macros match those of the shared checkers, so that this file also compiles on its own.
`ifndef CTDC_CHECK
`ifdef SYNTHESIS
`define CTDC_CHECK(name, expr) always_comb if (rst_ni) name : assert (expr);
`else
`define CTDC_CHECK(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: %s failed", `"name`");
`endif
`endif

package ctdc_acq_own_pkg;
  import ctdc_acq_pkg::*;

  // SEGMENT GEOMETRY
  // SEG_LOG2 is clamped to its legal range, as every unit does.
  function automatic logic [SegLog2W-1:0] seg_log2_of(logic [SegLog2W-1:0] value);
    if (value < SegLog2W'(SegLog2Min)) return SegLog2W'(SegLog2Min);
    if (value > SegLog2W'(SegLog2Max)) return SegLog2W'(SegLog2Max);
    return value;
  endfunction

  function automatic seg_cnt_t num_seg_of(logic [SegLog2W-1:0] value);
    return seg_cnt_t'(MemWords >> seg_log2_of(value));
  endfunction

  function automatic seg_idx_t seg_mask_of(logic [SegLog2W-1:0] value);
    return seg_idx_t'(num_seg_of(value) - seg_cnt_t'(1));
  endfunction

  function automatic seg_idx_t seg_of_addr(addr_t addr, logic [SegLog2W-1:0] value);
    return seg_idx_t'(addr >> seg_log2_of(value));
  endfunction

  // Place of a segment behind the read index, counted around the ring
  function automatic seg_idx_t ring_pos(seg_idx_t seg, seg_idx_t read_idx,
                                        logic [SegLog2W-1:0] value);
    return (seg - read_idx) & seg_mask_of(value);
  endfunction
endpackage

// WRITER OWNERSHIP AND RECORDS
module ctdc_acq_write_own_checks
  import ctdc_acq_pkg::*;
  import ctdc_acq_own_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input layout_t       layout_i,
    input seg_status_t   seg_i,
    input logic          clear_i,
    input stream_info_t  info_i,
    input mem_write_t    mem_write_o,
    input logic          close_o,
    input logic          hdr_we_o,
    input seg_idx_t      hdr_idx_o,
    input header_t       hdr_o,
    input write_event_t  event_o,
    input write_status_t status_o
);
  // Ring state of the cycle in which the written word was at the writer's input
  logic                    filling_q;
  seg_idx_t                fill_idx_q;
  seg_idx_t                read_idx_q;
  seg_cnt_t                count_q;
  logic     [SegLog2W-1:0] seg_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q  <= 1'b0;
      fill_idx_q <= '0;
      read_idx_q <= '0;
      count_q    <= '0;
      seg_log2_q <= '0;
    end else begin
      filling_q  <= seg_i.filling;
      fill_idx_q <= seg_i.fill_idx;
      read_idx_q <= seg_i.read_idx;
      count_q    <= seg_i.count;
      seg_log2_q <= layout_i.seg_log2;
    end
  end

  // OWNERSHIP
  // A write lands a cycle after its word, in the segment that was filling then, which is the one
  // after the complete and reading segments.
  seg_idx_t written_seg;

  assign written_seg = seg_of_addr(mem_write_o.addr, seg_log2_q);

  `CTDC_CHECK(OwnWrite_A,
              !mem_write_o.valid || (filling_q && written_seg == fill_idx_q
              && count_q < num_seg_of(seg_log2_q)
              && ring_pos(written_seg, read_idx_q, seg_log2_q) == seg_idx_t'(count_q)))
  `CTDC_CHECK(WriteNotRead_A,
              !mem_write_o.valid || !seg_i.reading || seg_i.read_idx != written_seg)

  // A close queues the filling segment, and its header goes there.
  `CTDC_CHECK(CloseQueuesFilling_A,
              !close_o || (seg_i.filling && hdr_we_o && hdr_idx_o == seg_i.fill_idx
              && seg_i.count < num_seg_of(layout_i.seg_log2)))

  // RECORD BALANCE
  // Accepted triggers less closed, abandoned and aborted records, from the events.
  logic [1:0] open_q;
  logic [2:0] open_next;

  assign open_next = 3'(open_q)
      + 3'(event_o.judged && event_o.outcome == OutAccepted)
      - 3'(event_o.closed) - 3'(event_o.abandoned) - 3'(event_o.aborted);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_next[1:0];
    end
  end

  // The events lag the writer by a cycle, so the balance after this cycle's events is the record
  // flag of this cycle.
  `CTDC_CHECK(RecordBalance_A, open_next == 3'(status_o.rec_set))

  // An accepted record needs at most N - 1 - d <= 2 x SEG_WORDS - 1 more words, and every valid
  // word that is not contiguous abandons it, so it is set for at most that many cycles with a
  // word. Without pauses every cycle without a word abandons it too.
  logic [FillW:0] age_q;  // cycles with a word the record has been set before this one

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (!status_o.rec_set) begin
      age_q <= '0;
    end else if (info_i.valid) begin
      age_q <= age_q + 1'b1;
    end
  end

  logic [FillW:0] resolve_limit;  // 2 x SEG_WORDS - 1

  assign resolve_limit = ((FillW + 1)'(2) << seg_log2_of(layout_i.seg_log2)) - 1'b1;

  `CTDC_CHECK(RecordResolves_A, !status_o.rec_set || age_q < resolve_limit)

  // SEQUENCE
  seq_t closes_q;  // closes since reset or CLEAR

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closes_q <= '0;
    end else if (clear_i) begin
      closes_q <= '0;
    end else if (close_o) begin
      closes_q <= closes_q + seq_t'(1);
    end
  end

  `CTDC_CHECK(SeqPerClose_A, !hdr_we_o || hdr_o.seq == closes_q)
endmodule

// READOUT OWNERSHIP
module ctdc_acq_read_own_checks
  import ctdc_acq_pkg::*;
  import ctdc_acq_own_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input layout_t     layout_i,
    input seg_status_t seg_i,
    input logic        mem_req_o,
    input addr_t       mem_addr_o,
    input logic        hdr_re_o,
    input seg_idx_t    hdr_raddr_o
);
  seg_idx_t request_seg;

  assign request_seg = seg_of_addr(mem_addr_o, layout_i.seg_log2);

  `CTDC_CHECK(OwnRead_A,
              !mem_req_o || (seg_i.reading && request_seg == seg_i.read_idx
              && !(seg_i.filling && seg_i.fill_idx == seg_i.read_idx)))
  `CTDC_CHECK(OwnHeaderRead_A, !hdr_re_o || (seg_i.queued && hdr_raddr_o == seg_i.read_idx))
endmodule

// QUEUE ORDER
// Follows one segment, the probe, through the ring. Its stamp is the number of closes before the
// one that queued it, and the readout must take it when exactly that many packets have started.
module ctdc_acq_queue_checks
  import ctdc_acq_pkg::*;
  import ctdc_acq_own_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input seg_idx_t    probe_i,
    input layout_t     layout_i,
    input logic        clear_i,
    input logic        close_i,
    input logic        read_start_i,
    input logic        read_free_i,
    input seg_status_t status_o
);
  typedef enum logic [1:0] {
    ProbeFree,
    ProbeQueued,
    ProbeReading
  } probe_e;

  seq_t   closes_q;
  seq_t   starts_q;
  probe_e state_q;
  seq_t   stamp_q;
  logic   close_here;
  logic   start_here;
  logic   free_here;

  assign close_here = close_i && status_o.fill_idx == probe_i;
  assign start_here = read_start_i && status_o.read_idx == probe_i;
  assign free_here  = read_free_i && status_o.read_idx == probe_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closes_q <= '0;
      starts_q <= '0;
      state_q  <= ProbeFree;
      stamp_q  <= '0;
    end else if (clear_i) begin
      closes_q <= '0;
      starts_q <= '0;
      state_q  <= ProbeFree;
      stamp_q  <= '0;
    end else begin
      if (close_i) begin
        closes_q <= closes_q + seq_t'(1);
      end
      if (read_start_i) begin
        starts_q <= starts_q + seq_t'(1);
      end
      if (close_here) begin
        state_q <= ProbeQueued;
        stamp_q <= closes_q;
      end else if (start_here) begin
        state_q <= ProbeReading;
      end else if (free_here) begin
        state_q <= ProbeFree;
      end
    end
  end

  `CTDC_CHECK(CloseIntoFree_A, !close_here || state_q == ProbeFree)
  `CTDC_CHECK(StartInOrder_A, !start_here || (state_q == ProbeQueued && stamp_q == starts_q))
  `CTDC_CHECK(FreeAfterRead_A, !free_here || state_q == ProbeReading)

  // Where the probe stands in the ring, and the packets still owed
  seg_idx_t pos;
  logic     in_ring;
  logic     held;

  assign pos     = ring_pos(probe_i, status_o.read_idx, layout_i.seg_log2);
  assign in_ring = (probe_i & ~seg_mask_of(layout_i.seg_log2)) == '0;
  assign held    = in_ring && seg_cnt_t'(pos) < status_o.count;

  `CTDC_CHECK(QueueCount_A,
              closes_q - starts_q == seq_t'(status_o.count) - seq_t'(status_o.reading))
  `CTDC_CHECK(ProbeHeld_A, held ? state_q inside {ProbeQueued, ProbeReading} : state_q == ProbeFree)
  `CTDC_CHECK(ProbeReading_A,
              (state_q == ProbeReading) == (status_o.reading && status_o.read_idx == probe_i))
  `CTDC_CHECK(ProbeStamp_A,
              state_q == ProbeFree
              || stamp_q == starts_q + seq_t'(pos) - seq_t'(status_o.reading))
endmodule

// Every segment is a probe in simulation.
module ctdc_acq_seg_checks
  import ctdc_acq_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input layout_t     layout_i,
    input logic        clear_i,
    input logic        close_i,
    input logic        read_start_i,
    input logic        read_free_i,
    input seg_status_t status_o
);
  for (genvar s = 0; s < MaxSeg; s++) begin : gen_probe
    ctdc_acq_queue_checks u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .probe_i     (seg_idx_t'(s)),
        .layout_i    (layout_i),
        .clear_i     (clear_i),
        .close_i     (close_i),
        .read_start_i(read_start_i),
        .read_free_i (read_free_i),
        .status_o    (status_o)
    );
  end
endmodule

// BINDINGS
// The proofs instantiate the checkers, so the bindings are for simulation only. A binding whose
// unit is not in the build is ignored.
`ifndef SYNTHESIS
bind ctdc_acq_write ctdc_acq_write_own_checks u_own_checks (.*);
bind ctdc_acq_read ctdc_acq_read_own_checks u_own_checks (.*);
bind ctdc_acq_seg ctdc_acq_seg_checks u_queue_checks (.*);
`endif
