// AXI4-Stream sink with random backpressure and a record log.
module ctdc_axis_sink
  import ctdc_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  longint               cycle_i,   // cycle ending at this edge
    input  logic                 tvalid_i,
    output logic                 tready_o,
    input  logic   [StreamW-1:0] tdata_i,
    input  logic                 tlast_i
);

  timeunit 1fs; timeprecision 1fs;

  int unsigned                   ready_pct = 100;
  bit                            ready_hold = 1'b1;
  int unsigned                   errors = 0;
  logic            [StreamW-1:0] rec_data          [$];
  longint                        rec_cycle         [$];
  longint unsigned               count = 0;

  logic                          stall_q;
  logic            [StreamW-1:0] stall_data_q;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR %m cycle %0d: %s", cycle_i, msg);
  endfunction

  initial tready_o = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q  <= 1'b0;
      tready_o <= 1'b0;
    end else begin
      if (stall_q && tvalid_i !== 1'b1) fail("TVALID fell before TREADY");
      if (stall_q && tvalid_i === 1'b1 && tdata_i !== stall_data_q) begin
        fail($sformatf("TDATA changed under backpressure: %h to %h", stall_data_q, tdata_i));
      end
      if (tvalid_i === 1'b1 && tlast_i !== 1'b1) fail("TLAST low with TVALID");
      if ($isunknown(tvalid_i)) fail("TVALID unknown");

      if (tvalid_i === 1'b1 && tready_o) begin
        rec_data.push_back(tdata_i);
        rec_cycle.push_back(cycle_i);
        count++;
      end
      stall_q <= (tvalid_i === 1'b1) && !tready_o;
      stall_data_q <= tdata_i;

      tready_o <= ready_hold || (($urandom % 100) < ready_pct);
    end
  end

endmodule
