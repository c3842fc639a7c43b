// Acquisition banks and header memory with the write-first bank slot.
module ctdc_acq_mem
  import ctdc_trig_pkg::word_t;
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumCh = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // WRITER
    input mem_write_t             write_i,
    input word_t      [NumCh-1:0] wdata_i,

    // READOUT
    input  logic    read_req_i,
    input  ch_idx_t read_ch_i,
    input  addr_t   read_addr_i,
    output logic    read_grant_o,
    output word_t   rdata_o,

    // HEADERS
    input  logic     hdr_we_i,
    input  seg_idx_t hdr_waddr_i,
    input  header_t  hdr_wdata_i,
    input  logic     hdr_re_i,
    input  seg_idx_t hdr_raddr_i,
    output header_t  hdr_rdata_o
);

  `include "ctdc_assert.svh"

  localparam int unsigned NumBanks = 2;

  // BANK SLOT
  // The writer never waits, so a read of the bank being written is refused for this cycle.
  logic    read_bank;
  logic    write_bank;
  logic    grant;
  logic    rd_bank_q;
  ch_idx_t rd_ch_q;

  assign read_bank    = read_addr_i[0];
  assign write_bank   = write_i.addr[0];
  assign grant        = read_req_i && !(write_i.valid && write_bank == read_bank);
  assign read_grant_o = grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
      rd_ch_q   <= '0;
    end else if (grant) begin
      rd_bank_q <= read_bank;
      rd_ch_q   <= read_ch_i;
    end
  end

  // ACQUISITION BANKS
  logic       [NumCh-1:0][NumBanks-1:0]            bank_req;
  logic       [NumCh-1:0][NumBanks-1:0]            bank_we;
  bank_addr_t [NumCh-1:0][NumBanks-1:0]            bank_addr;
  logic       [NumCh-1:0][NumBanks-1:0][WordW-1:0] bank_rdata;

  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
      logic write_here;
      logic read_here;

      assign write_here = write_i.valid && write_bank == b;
      assign read_here  = grant && read_bank == b && read_ch_i == c;

      always_comb begin
        bank_req[c][b]  = write_here || read_here;
        bank_we[c][b]   = write_here;
        bank_addr[c][b] = write_here ? write_i.addr[AddrW-1:1] : read_addr_i[AddrW-1:1];
      end

      ctdc_ram_sp #(
          .Depth(BankWords),
          .Width(WordW)
      ) u_bank (
          .clk_i  (clk_i),
          .req_i  (bank_req[c][b]),
          .we_i   (bank_we[c][b]),
          .addr_i (bank_addr[c][b]),
          .wdata_i(WordW'(wdata_i[c])),
          .rdata_o(bank_rdata[c][b])
      );

      `CTDC_ASSERT(WriteNeverDropped_A, write_here |-> bank_req[c][b] && bank_we[c][b])
      `CTDC_ASSERT(OneAccessPerBank_A, !(write_here && read_here))
    end
  end

  // The bank's read data holds until its next read, so the selected word stays on rdata_o.
  assign rdata_o = word_t'(bank_rdata[rd_ch_q][rd_bank_q]);

  // HEADER MEMORY
  logic [HeaderW-1:0] hdr_rdata;

  ctdc_ram_2p #(
      .Depth(MaxSeg),
      .Width(HeaderW)
  ) u_header (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (hdr_we_i),
      .waddr_i(hdr_waddr_i),
      .wdata_i(hdr_wdata_i),
      .re_i   (hdr_re_i),
      .raddr_i(hdr_raddr_i),
      .rdata_o(hdr_rdata)
  );

  assign hdr_rdata_o = header_t'(hdr_rdata);

  // ASSERTIONS
  `CTDC_ASSERT_KNOWN(GrantKnown_A, read_grant_o)
  `CTDC_ASSERT_KNOWN(WriteKnown_A, write_i.valid)
  `CTDC_ASSERT_KNOWN(ReadReqKnown_A, read_req_i)
  `CTDC_ASSERT(GrantOnRequest_A, read_grant_o |-> read_req_i)
  `CTDC_ASSERT(GrantOtherBank_A, read_grant_o && write_i.valid |-> read_bank != write_bank)
  `CTDC_ASSERT(RefusedOnlyForWrite_A,
               read_req_i && !read_grant_o |-> write_i.valid && read_bank == write_bank)
  `CTDC_ASSERT(ReadChannelInRange_A, read_req_i |-> 32'(read_ch_i) < NumCh)
  `CTDC_ASSERT(KnownReadAddress_A, read_req_i |-> !$isunknown({read_ch_i, read_addr_i}))
  `CTDC_ASSERT(KnownWriteAddress_A, write_i.valid |-> !$isunknown(write_i.addr))

  `CTDC_COVER(ReadRefused_C, read_req_i && !read_grant_o)
  `CTDC_COVER(ReadBesideWrite_C, read_grant_o && write_i.valid)
  `CTDC_COVER(HeaderWriteAndRead_C, hdr_we_i && hdr_re_i)

endmodule
