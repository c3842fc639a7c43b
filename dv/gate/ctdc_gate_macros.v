// Behavioural models of the ASAP7 SRAM and register-file macros, for gate-level simulation.
`timescale 1ns / 1ps

// ONE-PORT SRAM
module ctdc_gate_sram #(
  parameter Words = 256,
  parameter AddrW = 8,
  parameter Bits  = 256
) (
  input                 clk,
  input                 ce_in,
  input                 we_in,
  input      [AddrW-1:0] addr_in,
  input      [ Bits-1:0] wd_in,
  output reg [ Bits-1:0] rd_out
);

  reg [ Bits-1:0] mem[0:Words-1];
  reg             ce;
  reg             we;
  reg [AddrW-1:0] addr;
  reg [ Bits-1:0] wd;

  integer word;

  // Inputs are taken just after the falling edge, because with zero-delay cells the flops that
  // drive them change in the same time step as the rising edge.
  always @(negedge clk) begin
    #0.01;
    ce   = ce_in;
    we   = we_in;
    addr = addr_in;
    wd   = wd_in;
  end

  // An unknown enable or address makes the array unknown, so X control is never hidden.
  always @(posedge clk) begin
    if (ce !== 1'b0) begin
      if (ce !== 1'b1 || (we !== 1'b0 && we !== 1'b1) || ^addr === 1'bx) begin
        rd_out <= {Bits{1'bx}};
        if (we !== 1'b0) begin
          for (word = 0; word < Words; word = word + 1) begin
            mem[word] <= {Bits{1'bx}};
          end
        end
      end else if (we) begin
        mem[addr] <= wd;
      end else begin
        rd_out <= mem[addr];
      end
    end
  end

endmodule

// REGISTER FILE
// One read port and one masked write port.
module ctdc_gate_regfile #(
  parameter Words = 64,
  parameter AddrW = 6,
  parameter Bits  = 64
) (
  input                 rclk,
  input                 wclk,
  input                 ren_in,
  input                 wen_in,
  input      [AddrW-1:0] raddr_in,
  input      [AddrW-1:0] waddr_in,
  input      [ Bits-1:0] wdata_in,
  input      [ Bits-1:0] wmask_in,
  output reg [ Bits-1:0] rdata_out
);

  reg [ Bits-1:0] mem[0:Words-1];
  reg             ren;
  reg             wen;
  reg [AddrW-1:0] raddr;
  reg [AddrW-1:0] waddr;
  reg [ Bits-1:0] wdata;
  reg [ Bits-1:0] wmask;

  integer word;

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
  always @(posedge wclk) begin
    if (wen !== 1'b0) begin
      if (wen !== 1'b1 || ^waddr === 1'bx) begin
        for (word = 0; word < Words; word = word + 1) begin
          mem[word] <= {Bits{1'bx}};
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
        rdata_out <= {Bits{1'bx}};
      end else begin
        rdata_out <= mem[raddr];
      end
    end
  end

endmodule

// MACROS
module fakeram7_2048x39 (
  input         clk,
  input         ce_in,
  input         we_in,
  input  [10:0] addr_in,
  input  [38:0] wd_in,
  output [38:0] rd_out
);
  ctdc_gate_sram #(
    .Words(2048),
    .AddrW(11),
    .Bits (39)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );
endmodule

module fakeram7_256x256 (
  input          clk,
  input          ce_in,
  input          we_in,
  input  [  7:0] addr_in,
  input  [255:0] wd_in,
  output [255:0] rd_out
);
  ctdc_gate_sram #(
    .Words(256),
    .AddrW(8),
    .Bits (256)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );
endmodule

module fakeram7_64x256 (
  input          clk,
  input          ce_in,
  input          we_in,
  input  [  5:0] addr_in,
  input  [255:0] wd_in,
  output [255:0] rd_out
);
  ctdc_gate_sram #(
    .Words(64),
    .AddrW(6),
    .Bits (256)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );
endmodule

module fakeregfile_64x64 (
  input         rclk,
  input         wclk,
  input         ren_in,
  input         wen_in,
  input  [ 5:0] raddr_in,
  input  [ 5:0] waddr_in,
  input  [63:0] wdata_in,
  input  [63:0] wmask_in,
  output [63:0] rdata_out
);
  ctdc_gate_regfile #(
    .Words(64),
    .AddrW(6),
    .Bits (64)
  ) u_model (
    .rclk     (rclk),
    .wclk     (wclk),
    .ren_in   (ren_in),
    .wen_in   (wen_in),
    .raddr_in (raddr_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in),
    .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_128x64 (
  input         rclk,
  input         wclk,
  input         ren_in,
  input         wen_in,
  input  [ 6:0] raddr_in,
  input  [ 6:0] waddr_in,
  input  [63:0] wdata_in,
  input  [63:0] wmask_in,
  output [63:0] rdata_out
);
  ctdc_gate_regfile #(
    .Words(128),
    .AddrW(7),
    .Bits (64)
  ) u_model (
    .rclk     (rclk),
    .wclk     (wclk),
    .ren_in   (ren_in),
    .wen_in   (wen_in),
    .raddr_in (raddr_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in),
    .rdata_out(rdata_out)
  );
endmodule
