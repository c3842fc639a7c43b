// Writer and segment ring with a free readout: one record per accepted trigger, read in order.
module ctdc_acq_record_formal
  import ctdc_trig_pkg::word_t;
  import ctdc_acq_pkg::*;
  import ctdc_acq_own_pkg::*;
#(
    parameter int unsigned NumCh = 1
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
    input logic                     read_start_i,
    input logic                     read_free_i,
    input seg_idx_t                 probe_i
);
  // UNITS
  mem_write_t                mem_write;
  word_t         [NumCh-1:0] mem_wdata;
  logic                      hdr_we;
  seg_idx_t                  hdr_widx;
  header_t                   hdr_wdata;
  logic                      close;
  write_event_t              write_event;
  write_status_t             write_status;
  seg_status_t               seg_status;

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
      .read_start_i(read_start_i),
      .read_free_i (read_free_i),
      .status_o    (seg_status)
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

  // The probe is any segment, held for the whole trace.
  seg_idx_t probe_q;

  always_ff @(posedge clk_i) begin
    probe_q <= probe_i;
  end

  ctdc_acq_queue_checks u_queue_checks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .probe_i     (probe_i),
      .layout_i    (layout_i),
      .clear_i     (clear_i),
      .close_i     (close),
      .read_start_i(read_start_i),
      .read_free_i (read_free_i),
      .status_o    (seg_status)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (started_q) begin
      assume (probe_i == probe_q);
    end
  end

  // READOUT CONTRACT
  // A packet starts on a queued segment with RD_ENABLE set, and its segment is freed at any later
  // cycle.
  always_comb begin
    if (rst_ni) begin
      assume (!read_start_i || (rd_enable_i && seg_status.queued));
      assume (!read_free_i || (seg_status.reading && !read_start_i));
    end else begin
      assume (!read_start_i && !read_free_i);
    end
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
      .read_start_i(read_start_i),
      .info_i      (info_i),
      .window_i    (window_i)
  );

  // INDUCTION SUPPORT
  seg_idx_t seg_mask;
  seg_cnt_t num_seg;

  assign seg_mask = seg_mask_of(layout_i.seg_log2);
  assign num_seg  = num_seg_of(layout_i.seg_log2);

  // Words of an armed trigger against SEG_WORDS, through the distance stages. A layout write can
  // reach a trigger in the second stage, but then ENABLE is clear until after its judgement. Each
  // stage carries N - 1 less its advance.
  localparam int SatLimit = 1 << (DistW - 2);  // d saturates to -SatLimit .. SatLimit - 1

  int seg_words;
  int last_a;
  int last_b;
  int judged_last;  // N - 1

  assign seg_words   = 1 << seg_log2_of(layout_i.seg_log2);
  assign last_a      = int'(u_write.dist_a_last_q) + int'(u_write.dist_a_adv_q);
  assign last_b      = int'(u_write.dist_b_last_q) + int'(u_write.dist_b_adv_q);
  assign judged_last = int'(u_write.remain_q) + int'(u_write.dist_q);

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
      assert (u_write.seq_q == u_write_checks.closes_q);
      assert (u_write.seq_q == u_queue_checks.closes_q);

      // Distance stages, with N - 1 from 0 to SEG_WORDS - 1
      assert (int'(u_write.dist_b_sat_q) >= -SatLimit && int'(u_write.dist_b_sat_q) < SatLimit);
      if (u_write.dist_a_valid_q && u_write.dist_a_q.armed) begin
        assert (last_a >= 0 && last_a < seg_words);
      end
      if (u_write.dist_b_valid_q && u_write.dist_b_q.armed
          && (enable_i || layout_i == u_env.layout_q)) begin
        assert (last_b >= 0 && last_b < seg_words);
      end
      if (u_write.judge_valid_q && u_write.judge_q.armed && enable_i) begin
        assert (judged_last >= 0 && judged_last < seg_words);
      end

      // Record countdown
      if (u_write.rec_set_q) begin
        assert (u_write.count_q != '0);
        assert ((FillW + 1)'(u_write.count_q) + u_write_checks.age_q
            <= u_write_checks.resolve_limit);
      end
    end
  end
endmodule
