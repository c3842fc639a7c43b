// Zeroes the coverage counts when the first reset of the testbench ends.
module ctdc_cov_clear #(
    parameter int unsigned SyncEdges = 2  // rising edges with rst_ni high until reset ends
) (
    input logic clk_i,
    input logic rst_ni
);

  bit          cleared = 1'b0;
  bit          seen_low = 1'b0;
  int unsigned high_edges = 0;

  function automatic void clear();
    cleared = 1'b1;
    $c("Verilated::threadContextp()->coveragep()->zero();");
  endfunction

  // A unit without a reset synchronizer leaves reset when rst_ni rises.
  always @(posedge rst_ni) begin
    if (!cleared && SyncEdges == 0) clear();
  end

  always @(negedge rst_ni) seen_low = 1'b1;

  always @(posedge clk_i) begin
    if (!rst_ni) seen_low = 1'b1;
    if (!cleared && seen_low && SyncEdges != 0) begin
      high_edges = rst_ni ? high_edges + 1 : 0;
      if (high_edges == SyncEdges) clear();
    end
  end

endmodule

// TESTBENCH TOPS
bind tb_ctdc ctdc_cov_clear #(.SyncEdges(2)) u_cov_clear (
    .clk_i (clk),
    .rst_ni(rst_ni)
);
bind tb_ctdc_hist ctdc_cov_clear #(.SyncEdges(0)) u_cov_clear (
    .clk_i (clk),
    .rst_ni(rst_n)
);
bind tb_ctdc_sort ctdc_cov_clear #(.SyncEdges(0)) u_cov_clear (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
