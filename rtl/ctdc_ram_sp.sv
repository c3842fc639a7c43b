// One-port RAM with a registered read, mapped to the ASAP7 SRAM macro in synthesis.
module ctdc_ram_sp #(
  parameter int unsigned Depth = 2048,
  parameter int unsigned Width = 24,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

`ifdef CTDC_ASAP7

  logic [Width-1:0] macro_rdata;

  assign rdata_o = macro_rdata;

  if (Depth == 2048 && Width <= 39) begin : gen_2048x39
    logic [38:0] wide_rdata;

    assign macro_rdata = wide_rdata[Width-1:0];

    fakeram7_2048x39 u_macro (
      .clk    (clk_i),
      .ce_in  (req_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (39'(wdata_i)),
      .rd_out (wide_rdata)
    );
  end else if (Depth == 256 && Width == 256) begin : gen_256x256
    fakeram7_256x256 u_macro (
      .clk    (clk_i),
      .ce_in  (req_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (macro_rdata)
    );
  end else if (Depth == 64 && Width == 256) begin : gen_64x256
    fakeram7_64x256 u_macro (
      .clk    (clk_i),
      .ce_in  (req_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (macro_rdata)
    );
  end else begin : gen_bad_shape
    $error("ctdc_ram_sp maps 2048 x 39, 256 x 256 and 64 x 256 words only");
  end

`else

  logic [Width-1:0] mem_q[Depth];

  // Read data holds after a write or an idle cycle, like the macro.
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

`endif

endmodule
