// Acquisition-memory controller, top level.
module ctdc_acq_top
  import ctdc_pkg::cyc_t;
  import ctdc_pkg::tp_lane_t;
  import ctdc_trig_pkg::word_t;
  import ctdc_trig_pkg::trig_rec_t;
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumCh  = 4,
    parameter int unsigned NumTdc = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // ADC WORDS
    input logic              adc_valid_i,
    input cyc_t              adc_cycle_i,
    input word_t [NumCh-1:0] adc_word_i,

    // TRIGGERS
    input tp_lane_t [NumTdc-1:0] tp_i,
    input trig_rec_t             trig_i,

    // RECORD STREAM
    output logic              axis_tvalid_o,
    input  logic              axis_tready_i,
    output logic [TdataW-1:0] axis_tdata_o,
    output logic [TuserW-1:0] axis_tuser_o,
    output logic              axis_tlast_o,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o
);

  `include "ctdc_assert.svh"

  // BUILD CHECKS
  if (!((NumCh == 4 && NumTdc == 8) || (NumCh == 2 && NumTdc == 2))) begin : gen_bad_build
    $error("NumCh and NumTdc must be 4 and 8 or 2 and 2");
  end

  // RESET
  logic rst_n;

  ctdc_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // INTERCONNECT
  layout_t                   layout;
  logic                      enable;
  logic                      start;
  logic                      clear;
  logic                      delay_load;
  logic                      rd_enable;
  logic          [NumCh-1:0] rd_mask;
  window_t                   window;
  stream_info_t              info;
  word_t         [NumCh-1:0] word;
  mem_write_t                mem_write;
  word_t         [NumCh-1:0] mem_wdata;
  logic                      hdr_we;
  seg_idx_t                  hdr_widx;
  header_t                   hdr_wdata;
  logic                      hdr_re;
  seg_idx_t                  hdr_ridx;
  header_t                   hdr_rdata;
  logic                      close;
  write_event_t              write_event;
  write_status_t             write_status;
  seg_status_t               seg_status;
  logic                      read_start;
  logic                      read_free;
  logic                      mem_req;
  ch_idx_t                   mem_ch;
  addr_t                     mem_addr;
  logic                      mem_grant;
  word_t                     mem_rdata;

  // TRIGGER SELECT AND WINDOW
  ctdc_acq_trig #(
      .NumTdc(NumTdc)
  ) u_trig (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .tp_i    (tp_i),
      .trig_i  (trig_i),
      .layout_i(layout),
      .enable_i(enable),
      .window_o(window)
  );

  // DELAY LINE
  logic paused;

  assign paused = layout.dec.k != '0;

  ctdc_acq_delay #(
      .NumCh(NumCh)
  ) u_delay (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .adc_valid_i (adc_valid_i),
      .adc_cycle_i (adc_cycle_i),
      .adc_word_i  (adc_word_i),
      .delay_i     (layout.delay),
      .delay_load_i(delay_load),
      .paused_i    (paused),
      .info_o      (info),
      .word_o      (word)
  );

  // WRITER
  ctdc_acq_write #(
      .NumCh(NumCh)
  ) u_write (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .info_i     (info),
      .word_i     (word),
      .window_i   (window),
      .layout_i   (layout),
      .enable_i   (enable),
      .clear_i    (clear),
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

  // SEGMENT RING
  ctdc_acq_seg u_seg (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .layout_i    (layout),
      .enable_i    (enable),
      .start_i     (start),
      .clear_i     (clear),
      .close_i     (close),
      .read_start_i(read_start),
      .read_free_i (read_free),
      .status_o    (seg_status)
  );

  // MEMORIES
  ctdc_acq_mem #(
      .NumCh(NumCh)
  ) u_mem (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .write_i     (mem_write),
      .wdata_i     (mem_wdata),
      .read_req_i  (mem_req),
      .read_ch_i   (mem_ch),
      .read_addr_i (mem_addr),
      .read_grant_o(mem_grant),
      .rdata_o     (mem_rdata),
      .hdr_we_i    (hdr_we),
      .hdr_waddr_i (hdr_widx),
      .hdr_wdata_i (hdr_wdata),
      .hdr_re_i    (hdr_re),
      .hdr_raddr_i (hdr_ridx),
      .hdr_rdata_o (hdr_rdata)
  );

  // READOUT
  ctdc_acq_read #(
      .NumCh(NumCh)
  ) u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .layout_i     (layout),
      .rd_enable_i  (rd_enable),
      .rd_mask_i    (rd_mask),
      .seg_i        (seg_status),
      .read_start_o (read_start),
      .read_free_o  (read_free),
      .hdr_re_o     (hdr_re),
      .hdr_raddr_o  (hdr_ridx),
      .hdr_rdata_i  (hdr_rdata),
      .mem_req_o    (mem_req),
      .mem_ch_o     (mem_ch),
      .mem_addr_o   (mem_addr),
      .mem_grant_i  (mem_grant),
      .mem_rdata_i  (mem_rdata),
      .axis_tvalid_o(axis_tvalid_o),
      .axis_tready_i(axis_tready_i),
      .axis_tdata_o (axis_tdata_o),
      .axis_tuser_o (axis_tuser_o),
      .axis_tlast_o (axis_tlast_o)
  );

  // REGISTERS
  ctdc_acq_regs #(
      .NumCh (NumCh),
      .NumTdc(NumTdc)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .layout_o      (layout),
      .enable_o      (enable),
      .start_o       (start),
      .clear_o       (clear),
      .delay_load_o  (delay_load),
      .rd_enable_o   (rd_enable),
      .rd_mask_o     (rd_mask),
      .write_event_i (write_event),
      .write_status_i(write_status),
      .seg_i         (seg_status),
      .read_free_i   (read_free),
      .irq_o         (irq_o)
  );

  // ASSERTIONS
  `CTDC_ASSERT_KNOWN(StreamValidKnown_A, axis_tvalid_o)
  `CTDC_ASSERT_KNOWN(StreamBeatKnown_A,
                     axis_tvalid_o ? {axis_tdata_o, axis_tuser_o, axis_tlast_o} : '0)
  `CTDC_ASSERT_KNOWN(ApbKnown_A, {pready_o, pslverr_o, irq_o})
  `CTDC_ASSERT(StreamHeld_A, axis_tvalid_o && !axis_tready_i |=> axis_tvalid_o && $stable(
               {axis_tdata_o, axis_tuser_o, axis_tlast_o}))
  `CTDC_ASSERT(WriteWinsBank_A,
               !(mem_write.valid && mem_grant && mem_write.addr[0] == mem_addr[0]))

endmodule
