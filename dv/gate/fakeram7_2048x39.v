// One-port 2048 x 39 SRAM macro with a registered read, for gate-level simulation.
module fakeram7_2048x39 (
  input             clk,
  input             ce_in,
  input             we_in,
  input      [10:0] addr_in,
  input      [38:0] wd_in,
  output reg [38:0] rd_out
);

  reg [38:0] mem[0:2047];

  integer word;

  // An unknown enable or address makes the whole array unknown, so X control is never hidden.
  always @(posedge clk) begin
    if (ce_in === 1'bx || ce_in === 1'bz) begin
      rd_out <= {39{1'bx}};
      for (word = 0; word < 2048; word = word + 1) begin
        mem[word] <= {39{1'bx}};
      end
    end else if (ce_in) begin
      if (we_in !== 1'b0 && we_in !== 1'b1) begin
        rd_out <= {39{1'bx}};
        for (word = 0; word < 2048; word = word + 1) begin
          mem[word] <= {39{1'bx}};
        end
      end else if (^addr_in === 1'bx) begin
        rd_out <= {39{1'bx}};
        if (we_in) begin
          for (word = 0; word < 2048; word = word + 1) begin
            mem[word] <= {39{1'bx}};
          end
        end
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
