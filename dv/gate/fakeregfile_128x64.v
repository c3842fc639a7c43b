// Register file macro with one read and one masked write port, for gate-level simulation.
`timescale 1ns / 1ps

module fakeregfile_128x64 (
  input             rclk,
  input             wclk,
  input             ren_in,
  input             wen_in,
  input      [ 6:0] raddr_in,
  input      [ 6:0] waddr_in,
  input      [63:0] wdata_in,
  input      [63:0] wmask_in,
  output reg [63:0] rdata_out
);

  reg [63:0] mem[0:127];
  reg        ren;
  reg        wen;
  reg [ 6:0] raddr;
  reg [ 6:0] waddr;
  reg [63:0] wdata;
  reg [63:0] wmask;

  integer word;

  // Inputs are taken just after the falling edge, because with zero-delay cells the flops that
  // drive them change in the same time step as the rising edge.
  always @(negedge rclk) begin
    #0.01;
    ren   = ren_in;
    raddr = raddr_in;
  end

  always @(negedge wclk) begin
    #0.01;
    wen   = wen_in;
    waddr = waddr_in;
    wdata = wdata_in;
    wmask = wmask_in;
  end

  // WRITE
  // An unknown enable or address makes the array unknown, so X control is never hidden.
  always @(posedge wclk) begin
    if (wen !== 1'b0) begin
      if (wen !== 1'b1 || ^waddr === 1'bx) begin
        for (word = 0; word < 128; word = word + 1) begin
          mem[word] <= {64{1'bx}};
        end
      end else begin
        mem[waddr] <= (mem[waddr] & ~wmask) | (wdata & wmask);
      end
    end
  end

  // READ
  // The macro leaves a read of the word being written undefined, so it reads X.
  always @(posedge rclk) begin
    if (ren !== 1'b0) begin
      if (ren !== 1'b1 || ^raddr === 1'bx || (wen !== 1'b0 && waddr === raddr)) begin
        rdata_out <= {64{1'bx}};
      end else begin
        rdata_out <= mem[raddr];
      end
    end
  end

endmodule
