// Bank slot of the acquisition memory against its checker, following one channel and address.
module ctdc_acq_slot_formal
  import ctdc_trig_pkg::word_t;
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumCh = 4
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input mem_write_t             write_i,
    input word_t      [NumCh-1:0] wdata_i,
    input logic                   read_req_i,
    input ch_idx_t                read_ch_i,
    input addr_t                  read_addr_i,
    input logic                   hdr_we_i,
    input seg_idx_t               hdr_waddr_i,
    input header_t                hdr_wdata_i,
    input logic                   hdr_re_i,
    input seg_idx_t               hdr_raddr_i,
    input ch_idx_t                pick_ch_i,
    input addr_t                  pick_addr_i
);
  logic    read_grant;
  word_t   rdata;
  header_t hdr_rdata;

  ctdc_acq_mem #(
      .NumCh(NumCh)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (write_i),
      .wdata_i     (wdata_i),
      .read_req_i  (read_req_i),
      .read_ch_i   (read_ch_i),
      .read_addr_i (read_addr_i),
      .read_grant_o(read_grant),
      .rdata_o     (rdata),
      .hdr_we_i    (hdr_we_i),
      .hdr_waddr_i (hdr_waddr_i),
      .hdr_wdata_i (hdr_wdata_i),
      .hdr_re_i    (hdr_re_i),
      .hdr_raddr_i (hdr_raddr_i),
      .hdr_rdata_o (hdr_rdata)
  );

  ctdc_acq_mem_checks #(
      .NumCh(NumCh),
      .Every(1'b0)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (write_i),
      .wdata_i     (wdata_i),
      .read_req_i  (read_req_i),
      .read_ch_i   (read_ch_i),
      .read_addr_i (read_addr_i),
      .read_grant_o(read_grant),
      .rdata_o     (rdata),
      .bank_req    (u_dut.bank_req),
      .bank_we     (u_dut.bank_we),
      .bank_addr   (u_dut.bank_addr),
      .pick_ch_i   (pick_ch_i),
      .pick_addr_i (pick_addr_i)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // CONTRACT
  // The readout asks only for channels that exist. The picked channel and address are held.
  ch_idx_t pick_ch_q;
  addr_t   pick_addr_q;

  always_ff @(posedge clk_i) begin
    pick_ch_q   <= pick_ch_i;
    pick_addr_q <= pick_addr_i;
  end

  always_comb begin
    assume (32'(pick_ch_i) < NumCh);
    if (rst_ni) begin
      assume (pick_ch_i == pick_ch_q && pick_addr_i == pick_addr_q);
      assume (!read_req_i || 32'(read_ch_i) < NumCh);
    end
  end

  // INDUCTION SUPPORT
  // The picked word in its bank, and the read stage after a grant.
  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    for (genvar b = 0; b < 2; b++) begin : gen_bank
      always_comb begin
        if (rst_ni && u_check.gen_picked.written_q && 32'(pick_ch_i) == c
            && 32'(pick_addr_i[0]) == b) begin
          assert (u_dut.gen_ch[c].gen_bank[b].u_bank.mem_q[pick_addr_i[AddrW-1:1]]
                  == u_check.gen_picked.copy_q);
        end
      end
    end
  end
endmodule
