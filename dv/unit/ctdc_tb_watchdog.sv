// Cycle watchdog of the unit testbenches.
module ctdc_tb_watchdog #(
    parameter int unsigned MaxCycles = 1_000_000
) (
    input  logic clk_i,
    output int   cycle_o  // rising edges seen
);

  initial begin
    cycle_o = 0;
    forever begin
      @(posedge clk_i);
      cycle_o++;
      if (cycle_o > int'(MaxCycles)) begin
        $display("TEST FAILED: watchdog after %0d cycles", cycle_o);
        $fatal(1, "watchdog");
      end
    end
  end

endmodule
