// One-write one-read RAM with a registered read, mapped to ASAP7 register files in synthesis.
module ctdc_ram_2p #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 128,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  // Only the assertions use the reset, which lint takes for a synchronous use.
  // verilator lint_off SYNCASYNCNET
  input  logic             rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic             we_i,
  input  logic [AddrW-1:0] waddr_i,
  input  logic [Width-1:0] wdata_i,
  input  logic             re_i,
  input  logic [AddrW-1:0] raddr_i,
  output logic [Width-1:0] rdata_o
);
  `include "ctdc_assert.svh"

`ifdef CTDC_ASAP7

  localparam int unsigned MacroW = 64;
  localparam int unsigned NumMacros = (Width + MacroW - 1) / MacroW;

  logic [NumMacros*MacroW-1:0] macro_wdata;
  logic [NumMacros*MacroW-1:0] macro_rdata;

  assign macro_wdata = (NumMacros * MacroW)'(wdata_i);
  assign rdata_o     = macro_rdata[Width-1:0];

  // Every bit is written, so the write mask is tied high.
  for (genvar m = 0; m < NumMacros; m++) begin : gen_macro
    if (Depth == 64) begin : gen_64x64
      fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(macro_rdata[m*MacroW+:MacroW]),
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (macro_wdata[m*MacroW+:MacroW]),
        .wmask_in ({MacroW{1'b1}})
      );
    end else if (Depth == 128) begin : gen_128x64
      fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(macro_rdata[m*MacroW+:MacroW]),
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (macro_wdata[m*MacroW+:MacroW]),
        .wmask_in ({MacroW{1'b1}})
      );
    end else begin : gen_bad_shape
      $error("ctdc_ram_2p maps 64-word and 128-word register files only");
    end
  end

`else

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  // Read data holds after an idle cycle, like the macro.
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

`endif

  // The macro leaves a read of the entry being written undefined.
  `CTDC_ASSERT(NoReadOfWrite_A, !(we_i && re_i && waddr_i == raddr_i))

endmodule
