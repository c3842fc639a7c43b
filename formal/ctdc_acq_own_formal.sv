// Writer, segment ring and readout as in the top: no write or read outside the segment it owns.

// SETTINGS CONTRACT
// The rules the registers keep for the layout, ENABLE, its start pulse and CLEAR, and the shape of
// the window and stream info.
module ctdc_acq_own_env
  import ctdc_trig_pkg::LaneW;
  import ctdc_acq_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input layout_t      layout_i,
    input logic         enable_i,
    input logic         start_i,
    input logic         clear_i,
    input logic         rd_enable_i,
    input seg_status_t  seg_i,
    input logic         read_start_i,
    input stream_info_t info_i,
    input window_t      window_i
);
  // Settings that pass the check of an ENABLE write
  function automatic logic consistent(layout_t layout);
    rec_words_t words;
    words = rec_words_t'(layout.rec >> LaneW);
    return layout.seg_log2 >= SegLog2W'(SegLog2Min) && layout.seg_log2 <= SegLog2W'(SegLog2Max)
        && layout.rec[LaneW-1:0] == '0 && words != '0 && (words >> layout.seg_log2) == '0
        && layout.pre <= layout.rec;
  endfunction

  layout_t layout_q;
  logic    enable_q;
  logic    enable_2_q;  // ENABLE two cycles back, as the window takes it
  logic    start_q;
  logic    clear_q;
  logic    empty_q;  // no complete or reading segment

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q   <= 1'b0;
      enable_2_q <= 1'b0;
      start_q    <= 1'b0;
      clear_q    <= 1'b0;
      empty_q    <= 1'b1;
    end else begin
      enable_q   <= enable_i;
      enable_2_q <= enable_q;
      start_q    <= start_i;
      clear_q    <= clear_i;
      empty_q    <= seg_i.count == '0;
    end
  end

  always_ff @(posedge clk_i) begin
    layout_q <= layout_i;
  end

  // Register writes are decoded at least three cycles apart.
  logic action;  // a write took effect at the last edge
  logic action_q;
  logic action_2_q;

  assign action = start_q || clear_q || enable_i != enable_q || layout_i != layout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      action_q   <= 1'b0;
      action_2_q <= 1'b0;
    end else begin
      action_q   <= action;
      action_2_q <= action_q;
    end
  end

  rec_words_t words;

  assign words = rec_words_t'(layout_q.rec >> LaneW) + rec_words_t'(window_i.off != '0);

  always_comb begin
    if (!rst_ni) begin
      assume (!enable_i && !start_i && !clear_i);
    end else begin
      // ENABLE rises only with the start pulse, which checks the settings.
      assume (enable_i == (start_q || (enable_q && enable_i)));
      assume (!start_i || (!enable_i && !clear_i && consistent(layout_i)));
      // Layout writes only while disabled and drained, and never with a command.
      assume (layout_i == layout_q || (!enable_q && empty_q && !start_q && !clear_q));
      assume (!clear_i || (!enable_i && !seg_i.reading && !read_start_i
          && (!rd_enable_i || !seg_i.queued)));
      // An armed window began while ENABLE was set, with the REC of the cycle before.
      assume (!window_i.valid || !window_i.armed || (enable_2_q && window_i.words == words));
      assume (!info_i.cont || info_i.valid);
      assume (!action || !(action_q || action_2_q));
      // The proofs cover input without pauses.
      assume (layout_i.dec == '0);
    end
  end

  // The settings hold a consistent set whenever a segment is in use.
  always_comb begin
    if (rst_ni && (enable_i || seg_i.count != '0)) begin
      assert (consistent(layout_i));
    end
  end
endmodule

module ctdc_acq_own_formal
  import ctdc_trig_pkg::word_t;
  import ctdc_acq_pkg::*;
  import ctdc_acq_own_pkg::*;
#(
    parameter int unsigned NumCh = 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input stream_info_t             info_i,
    input word_t        [NumCh-1:0] word_i,
    input window_t                  window_i,
    input layout_t                  layout_i,
    input logic                     enable_i,
    input logic                     start_i,
    input logic                     clear_i,
    input logic                     rd_enable_i,
    input logic         [NumCh-1:0] rd_mask_i,
    input header_t                  hdr_rdata_i,
    input logic                     mem_grant_i,
    input word_t                    mem_rdata_i,
    input logic                     axis_tready_i
);
  // UNITS
  mem_write_t                 mem_write;
  word_t         [ NumCh-1:0] mem_wdata;
  logic                       hdr_we;
  seg_idx_t                   hdr_widx;
  header_t                    hdr_wdata;
  logic                       close;
  write_event_t               write_event;
  write_status_t              write_status;
  seg_status_t                seg_status;
  logic                       read_start;
  logic                       read_free;
  logic                       hdr_re;
  seg_idx_t                   hdr_ridx;
  logic                       mem_req;
  ch_idx_t                    mem_ch;
  addr_t                      mem_addr;
  logic                       axis_tvalid;
  logic          [TdataW-1:0] axis_tdata;
  logic          [TuserW-1:0] axis_tuser;
  logic                       axis_tlast;

  ctdc_acq_write #(
      .NumCh(NumCh)
  ) u_write (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .info_i     (info_i),
      .word_i     (word_i),
      .window_i   (window_i),
      .layout_i   (layout_i),
      .enable_i   (enable_i),
      .clear_i    (clear_i),
      .seg_i      (seg_status),
      .mem_write_o(mem_write),
      .mem_wdata_o(mem_wdata),
      .hdr_we_o   (hdr_we),
      .hdr_idx_o  (hdr_widx),
      .hdr_o      (hdr_wdata),
      .close_o    (close),
      .event_o    (write_event),
      .status_o   (write_status)
  );

  ctdc_acq_seg u_seg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .layout_i    (layout_i),
      .enable_i    (enable_i),
      .start_i     (start_i),
      .clear_i     (clear_i),
      .close_i     (close),
      .read_start_i(read_start),
      .read_free_i (read_free),
      .status_o    (seg_status)
  );

  // The header RAM and the memory grant are free, so the readout's addresses hold for any header
  // contents and any bank conflicts.
  ctdc_acq_read #(
      .NumCh(NumCh)
  ) u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .layout_i     (layout_i),
      .rd_enable_i  (rd_enable_i),
      .rd_mask_i    (rd_mask_i),
      .seg_i        (seg_status),
      .read_start_o (read_start),
      .read_free_o  (read_free),
      .hdr_re_o     (hdr_re),
      .hdr_raddr_o  (hdr_ridx),
      .hdr_rdata_i  (hdr_rdata_i),
      .mem_req_o    (mem_req),
      .mem_ch_o     (mem_ch),
      .mem_addr_o   (mem_addr),
      .mem_grant_i  (mem_grant_i),
      .mem_rdata_i  (mem_rdata_i),
      .axis_tvalid_o(axis_tvalid),
      .axis_tready_i(axis_tready_i),
      .axis_tdata_o (axis_tdata),
      .axis_tuser_o (axis_tuser),
      .axis_tlast_o (axis_tlast)
  );

  // CHECKERS
  ctdc_acq_write_own_checks u_write_checks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .layout_i   (layout_i),
      .seg_i      (seg_status),
      .clear_i    (clear_i),
      .info_i     (info_i),
      .mem_write_o(mem_write),
      .close_o    (close),
      .hdr_we_o   (hdr_we),
      .hdr_idx_o  (hdr_widx),
      .hdr_o      (hdr_wdata),
      .event_o    (write_event),
      .status_o   (write_status)
  );

  ctdc_acq_read_own_checks u_read_checks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .layout_i   (layout_i),
      .seg_i      (seg_status),
      .mem_req_o  (mem_req),
      .mem_addr_o (mem_addr),
      .hdr_re_o   (hdr_re),
      .hdr_raddr_o(hdr_ridx)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  ctdc_acq_own_env u_env (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .layout_i    (layout_i),
      .enable_i    (enable_i),
      .start_i     (start_i),
      .clear_i     (clear_i),
      .rd_enable_i (rd_enable_i),
      .seg_i       (seg_status),
      .read_start_i(read_start),
      .info_i      (info_i),
      .window_i    (window_i)
  );

  // INDUCTION SUPPORT
  logic     [SegLog2W-1:0] seg_log2;
  seg_idx_t                seg_mask;
  seg_cnt_t                num_seg;
  slot_t                   slot_mask;

  assign seg_log2  = seg_log2_of(layout_i.seg_log2);
  assign seg_mask  = seg_mask_of(layout_i.seg_log2);
  assign num_seg   = num_seg_of(layout_i.seg_log2);
  assign slot_mask = (slot_t'(1) << seg_log2) - slot_t'(1);

  // Nothing follows a packet's last beat in the readout.
  localparam int unsigned FifoDepth = 4;  // the readout's output FIFO
  localparam int unsigned FifoPtrW = $clog2(FifoDepth);
  localparam int unsigned FifoCntW = FifoPtrW + 1;

  logic fifo_last_early;  // a FIFO entry before the newest one is a last beat
  logic fifo_last_tail;  // the newest FIFO entry is a last beat

  always_comb begin
    fifo_last_early = 1'b0;
    fifo_last_tail  = 1'b0;
    for (int unsigned i = 0; i < FifoDepth; i++) begin
      if (FifoCntW'(i + 1) < u_read.count_q) begin
        fifo_last_early |= u_read.fifo_q[u_read.rd_ptr_q+FifoPtrW'(i)].last;
      end else if (FifoCntW'(i + 1) == u_read.count_q) begin
        fifo_last_tail = u_read.fifo_q[u_read.rd_ptr_q+FifoPtrW'(i)].last;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Ring
      assert (u_seg.count_q <= num_seg);
      assert (u_seg.full_q == (u_seg.count_q == num_seg));
      assert (u_seg.avail_q == (!u_seg.full_q && !u_seg.done_q));
      assert (seg_status.fill_idx
          == ((seg_status.read_idx + seg_idx_t'(u_seg.count_q)) & seg_mask));
      assert (u_seg.count_q != '0 || u_seg.fill_idx_q == u_seg.read_idx_q);
      assert (u_seg.count_q == '0 || (u_seg.fill_idx_q & ~seg_mask) == '0);
      assert (!u_seg.reading_q || u_seg.count_q != '0);

      // Writer
      assert (!u_write.rec_set_q || u_seg.avail_q);
      assert (!enable_i || u_write.seg_log2_q == seg_log2);
      assert (u_write.slot_mask_q == (slot_t'(1) << u_write.seg_log2_q) - slot_t'(1));

      // Readout
      assert (u_read.busy_q == u_seg.reading_q);
      assert (!u_read.hdr_phase_q || u_read.busy_q);
      assert (u_read.busy_q || (!u_read.req_q.active && !u_read.ram_q.valid
          && u_read.count_q == '0 && !u_read.tvalid_q));
      assert (!u_read.hdr_phase_q || (!u_read.tvalid_q && !u_read.ram_q.valid
          && u_read.count_q == '0));
      assert (u_read.count_q <= FifoCntW'(FifoDepth));
      assert (32'(u_read.credit_q) + 32'(u_read.ram_q.valid && u_read.ram_q.emit)
          + 32'(u_read.count_q) == FifoDepth);
      assert (u_read.wr_ptr_q == u_read.rd_ptr_q + FifoPtrW'(u_read.count_q));
      assert (!fifo_last_early);
      assert (!fifo_last_tail || (!u_read.ram_q.valid && !u_read.req_q.active));
      assert (!(u_read.ram_q.valid && u_read.ram_q.last) || !u_read.req_q.active);
      assert (!(u_read.tvalid_q && u_read.tlast_q) || (u_read.count_q == '0
          && !u_read.ram_q.valid && !u_read.req_q.active));
      if (u_read.busy_q) begin
        assert (u_read.seg_base_q == addr_t'(seg_status.read_idx) << seg_log2);
        assert (u_read.slot_mask_q == slot_mask);
      end
      if (u_read.busy_q && !u_read.hdr_phase_q) begin
        assert ((u_read.req_q.slot & ~slot_mask) == '0);
        assert ((u_read.req_q.start & ~slot_mask) == '0);
      end
    end
  end
endmodule
