// AXI4-Stream sink with random backpressure and a record log.
module ctdc_axis_sink
  import ctdc_pkg::*;
#(
    parameter int unsigned DataW         = StreamW,
    parameter int unsigned UserW         = 1,
    parameter bit          LastEveryBeat = 1'b1   // every beat is a whole record
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  longint             cycle_i,        // cycle ending at this edge
    input  logic               tvalid_i,
    output logic               tready_o,
    input  logic [DataW-1:0]   tdata_i,
    input  logic [UserW-1:0]   tuser_i = '0,
    input  logic               tlast_i
);

  timeunit 1fs; timeprecision 1fs;

  int unsigned                 ready_pct = 100;
  bit                          ready_hold = 1'b1;
  int unsigned                 errors = 0;
  logic            [DataW-1:0] rec_data          [$];
  logic            [UserW-1:0] rec_user          [$];
  bit                          rec_last          [$];
  longint                      rec_cycle         [$];
  longint unsigned             count = 0;

  // Long stalls: TREADY is held low until stall_until, and with stall_pct set a stall of 1 to
  // stall_max cycles starts at random.
  longint                      stall_until = -1;
  int unsigned                 stall_pct = 0;
  int unsigned                 stall_max = 0;

  logic                        stall_q;
  logic            [DataW-1:0] stall_data_q;
  logic            [UserW-1:0] stall_user_q;
  logic                        stall_last_q;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR %m cycle %0d: %s", cycle_i, msg);
  endfunction

  initial tready_o = 1'b0;

  // Holds TREADY low for the next cycles, starting with the cycle after this edge.
  function automatic void hold_low(int unsigned cycles);
    stall_until = cycle_i + 1 + longint'(cycles);
  endfunction

  function automatic bit next_ready();
    if (cycle_i + 1 < stall_until) return 1'b0;
    if (stall_pct != 0 && ($urandom % 100) < stall_pct) begin
      stall_until = cycle_i + 1 + 1 + longint'($urandom % (stall_max > 0 ? stall_max : 1));
      return 1'b0;
    end
    return ready_hold || (($urandom % 100) < ready_pct);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q  <= 1'b0;
      tready_o <= 1'b0;
    end else begin
      if (stall_q && tvalid_i !== 1'b1) fail("TVALID fell before TREADY");
      if (stall_q && tvalid_i === 1'b1 && tdata_i !== stall_data_q) begin
        fail($sformatf("TDATA changed under backpressure: %h to %h", stall_data_q, tdata_i));
      end
      if (stall_q && tvalid_i === 1'b1 && (tuser_i !== stall_user_q || tlast_i !== stall_last_q))
      begin
        fail($sformatf("TUSER or TLAST changed under backpressure: %h/%b to %h/%b", stall_user_q,
                       stall_last_q, tuser_i, tlast_i));
      end
      if (LastEveryBeat && tvalid_i === 1'b1 && tlast_i !== 1'b1) fail("TLAST low with TVALID");
      if ($isunknown(tvalid_i)) fail("TVALID unknown");

      if (tvalid_i === 1'b1 && tready_o) begin
        rec_data.push_back(tdata_i);
        rec_user.push_back(tuser_i);
        rec_last.push_back(tlast_i === 1'b1);
        rec_cycle.push_back(cycle_i);
        count++;
      end
      stall_q <= (tvalid_i === 1'b1) && !tready_o;
      stall_data_q <= tdata_i;
      stall_user_q <= tuser_i;
      stall_last_q <= tlast_i;

      tready_o <= next_ready();
    end
  end

endmodule
