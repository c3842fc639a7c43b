module ctdc_tb_clock #(
    parameter longint PeriodFs = 2_222_222
) (
    output logic   clk_o = 1'b0,
    output logic   rst_no,
    output longint cycle_o = -1  // cycle ending at the current edge, -1 in reset
);

  timeunit 1fs; timeprecision 1fs;

  int high_edges;  // rising edges seen with rst_no high, up to two

  always #(PeriodFs / 2) clk_o = ~clk_o;

  // Reset falls before the first edge, so the asynchronous reset of every flop sees an edge.
  initial begin
    rst_no = 1'b1;
    #(PeriodFs / 4);
    rst_no = 1'b0;
  end

  // Cycle 0 starts at the second rising edge that sees rst_no high.
  always @(posedge clk_o or negedge rst_no) begin
    if (!rst_no) begin
      high_edges <= 0;
      cycle_o <= -1;
    end else begin
      if (high_edges < 2) high_edges <= high_edges + 1;
      if (high_edges == 1) cycle_o <= 0;
      else if (high_edges == 2) cycle_o <= cycle_o + 1;
    end
  end

  // Tests call this away from the clock edges.
  task automatic drive_reset(input logic value);
    rst_no = value;
  endtask

endmodule
