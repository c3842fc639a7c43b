// One-port 256 x 256 SRAM macro with a registered read, for gate-level simulation.
`timescale 1ns / 1ps

module fakeram7_256x256 (
  input              clk,
  input              ce_in,
  input              we_in,
  input      [  7:0] addr_in,
  input      [255:0] wd_in,
  output reg [255:0] rd_out
);

  reg [255:0] mem[0:255];
  reg         ce;
  reg         we;
  reg [  7:0] addr;
  reg [255:0] wd;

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
        rd_out <= {256{1'bx}};
        if (we !== 1'b0) begin
          for (word = 0; word < 256; word = word + 1) begin
            mem[word] <= {256{1'bx}};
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
