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

  localparam int unsigned MacroW = 39;

  if (Depth != 2048 || Width > MacroW) begin : gen_bad_shape
    $error("ctdc_ram_sp maps only 2048-word RAMs of up to 39 bits");
  end

  logic [MacroW-1:0] macro_wdata;
  logic [MacroW-1:0] macro_rdata;

  assign macro_wdata = MacroW'(wdata_i);
  assign rdata_o     = macro_rdata[Width-1:0];

  fakeram7_2048x39 u_macro (
    .clk    (clk_i),
    .ce_in  (req_i),
    .we_in  (we_i),
    .addr_in(addr_i),
    .wd_in  (macro_wdata),
    .rd_out (macro_rdata)
  );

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
