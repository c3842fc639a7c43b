// Memory and readout against their copy with the read bank register reset to 1, on shared RAM data.
module ctdc_acq_m60_formal
  import ctdc_trig_pkg::word_t;
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumCh = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // WRITER
    input mem_write_t             write_i,
    input word_t      [NumCh-1:0] wdata_i,
    input logic                   hdr_we_i,
    input seg_idx_t               hdr_waddr_i,
    input header_t                hdr_wdata_i,

    // READOUT SETTINGS AND STREAM
    input layout_t                layout_i,
    input logic                   rd_enable_i,
    input logic       [NumCh-1:0] rd_mask_i,
    input seg_status_t            seg_i,
    input logic                   axis_tready_i
);
  typedef struct packed {
    logic              read_start;
    logic              read_free;
    logic              hdr_re;
    seg_idx_t          hdr_raddr;
    logic              mem_req;
    ch_idx_t           mem_ch;
    addr_t             mem_addr;
    logic              mem_grant;
    logic              tvalid;
    logic [TdataW-1:0] tdata;
    logic [TuserW-1:0] tuser;
    logic              tlast;
  } side_t;

  side_t   dut;
  side_t   mutant;
  word_t   dut_rdata;
  word_t   mutant_rdata;
  header_t dut_hdr;
  header_t mutant_hdr;

  // DESIGN
  ctdc_acq_mem #(
      .NumCh(NumCh)
  ) u_mem (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (write_i),
      .wdata_i     (wdata_i),
      .read_req_i  (dut.mem_req),
      .read_ch_i   (dut.mem_ch),
      .read_addr_i (dut.mem_addr),
      .read_grant_o(dut.mem_grant),
      .rdata_o     (dut_rdata),
      .hdr_we_i    (hdr_we_i),
      .hdr_waddr_i (hdr_waddr_i),
      .hdr_wdata_i (hdr_wdata_i),
      .hdr_re_i    (dut.hdr_re),
      .hdr_raddr_i (dut.hdr_raddr),
      .hdr_rdata_o (dut_hdr)
  );

  ctdc_acq_read #(
      .NumCh(NumCh)
  ) u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .layout_i     (layout_i),
      .rd_enable_i  (rd_enable_i),
      .rd_mask_i    (rd_mask_i),
      .seg_i        (seg_i),
      .read_start_o (dut.read_start),
      .read_free_o  (dut.read_free),
      .hdr_re_o     (dut.hdr_re),
      .hdr_raddr_o  (dut.hdr_raddr),
      .hdr_rdata_i  (dut_hdr),
      .mem_req_o    (dut.mem_req),
      .mem_ch_o     (dut.mem_ch),
      .mem_addr_o   (dut.mem_addr),
      .mem_grant_i  (dut.mem_grant),
      .mem_rdata_i  (dut_rdata),
      .axis_tvalid_o(dut.tvalid),
      .axis_tready_i(axis_tready_i),
      .axis_tdata_o (dut.tdata),
      .axis_tuser_o (dut.tuser),
      .axis_tlast_o (dut.tlast)
  );

  // MUTANT
  ctdc_acq_mem_m60 #(
      .NumCh(NumCh)
  ) u_mem_m60 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (write_i),
      .wdata_i     (wdata_i),
      .read_req_i  (mutant.mem_req),
      .read_ch_i   (mutant.mem_ch),
      .read_addr_i (mutant.mem_addr),
      .read_grant_o(mutant.mem_grant),
      .rdata_o     (mutant_rdata),
      .hdr_we_i    (hdr_we_i),
      .hdr_waddr_i (hdr_waddr_i),
      .hdr_wdata_i (hdr_wdata_i),
      .hdr_re_i    (mutant.hdr_re),
      .hdr_raddr_i (mutant.hdr_raddr),
      .hdr_rdata_o (mutant_hdr)
  );

  ctdc_acq_read #(
      .NumCh(NumCh)
  ) u_read_m60 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .layout_i     (layout_i),
      .rd_enable_i  (rd_enable_i),
      .rd_mask_i    (rd_mask_i),
      .seg_i        (seg_i),
      .read_start_o (mutant.read_start),
      .read_free_o  (mutant.read_free),
      .hdr_re_o     (mutant.hdr_re),
      .hdr_raddr_o  (mutant.hdr_raddr),
      .hdr_rdata_i  (mutant_hdr),
      .mem_req_o    (mutant.mem_req),
      .mem_ch_o     (mutant.mem_ch),
      .mem_addr_o   (mutant.mem_addr),
      .mem_grant_i  (mutant.mem_grant),
      .mem_rdata_i  (mutant_rdata),
      .axis_tvalid_o(mutant.tvalid),
      .axis_tready_i(axis_tready_i),
      .axis_tdata_o (mutant.tdata),
      .axis_tuser_o (mutant.tuser),
      .axis_tlast_o (mutant.tlast)
  );

  // RESET
  // The run starts in reset, and reset may come again at any later step. The beat registers
  // without reset start with the same contents in both copies.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      FirstStepInReset_M: assume (!rst_ni);
      SamePrevious_M: assume (u_read.prev_q == u_read_m60.prev_q);
      SameFifo_M: assume (u_read.fifo_q == u_read_m60.fifo_q);
    end
  end

  // PROPERTY
  always_comb begin
    SameOutput_A: assert (dut == mutant);
  end

  // INDUCTION SUPPORT
  // Every register agrees, and the read bank registers do whenever the readout takes read data.
  // Channel numbers stay below NumCh, because a bank outside the build reads X.
  always_comb begin
    assert (u_read.busy_q == u_read_m60.busy_q);
    assert (u_read.hdr_phase_q == u_read_m60.hdr_phase_q);
    assert (u_read.seg_base_q == u_read_m60.seg_base_q);
    assert (u_read.slot_mask_q == u_read_m60.slot_mask_q);
    assert (u_read.req_q == u_read_m60.req_q);
    assert (u_read.ram_q == u_read_m60.ram_q);
    assert (u_read.off_q == u_read_m60.off_q);
    assert (u_read.prev_q == u_read_m60.prev_q);
    assert (u_read.fifo_q == u_read_m60.fifo_q);
    assert (u_read.wr_ptr_q == u_read_m60.wr_ptr_q);
    assert (u_read.rd_ptr_q == u_read_m60.rd_ptr_q);
    assert (u_read.count_q == u_read_m60.count_q);
    assert (u_read.credit_q == u_read_m60.credit_q);
    assert (u_mem.rd_ch_q == u_mem_m60.rd_ch_q);
    assert (32'(u_mem.rd_ch_q) < NumCh);
    assert (32'(u_read.req_q.ch) < NumCh);
    assert (!u_read.ram_q.valid || u_mem.rd_bank_q == u_mem_m60.rd_bank_q);
  end

endmodule
