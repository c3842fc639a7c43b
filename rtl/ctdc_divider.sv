// Radix-2 restoring divider, one quotient bit per cycle.
module ctdc_divider
  import ctdc_pkg::*;
#(
    parameter  int unsigned DenW  = VrefW,
    parameter  int unsigned QuoW  = DriftK + 1,
    localparam int unsigned IterW = $clog2(QuoW + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic [ DenW-1:0] den_i,
    input  logic [ DenW-1:0] rem_i,    // partial remainder before the first step
    input  logic [ DenW-1:0] num_i,    // dividend bits still to come, MSB first
    input  logic [IterW-1:0] iter_i,   // quotient bits to produce
    output logic             busy_o,
    output logic             done_o,
    output logic             ovf_o,    // rem_i was not below den_i
    output logic [ QuoW-1:0] quo_o
);

  `include "ctdc_assert.svh"

  logic             busy_q;
  logic             done_q;
  logic             ovf_q;
  logic [IterW-1:0] iter_q;
  logic [ DenW-1:0] den_q;
  logic [ DenW-1:0] rem_q;
  logic [ DenW-1:0] num_q;
  logic [ QuoW-1:0] quo_q;

  // SUBTRACTOR
  // The start cycle borrows the subtractor to check that the quotient fits in iter_i bits.
  logic [   DenW:0] sub_a;
  logic [   DenW:0] sub_b;
  logic [ DenW+1:0] sub_diff;
  logic             sub_borrow;

  always_comb begin
    if (busy_q) begin
      sub_a = {rem_q, num_q[DenW-1]};
      sub_b = {1'b0, den_q};
    end else begin
      sub_a = {1'b0, rem_i};
      sub_b = {1'b0, den_i};
    end
  end

  assign sub_diff   = {1'b0, sub_a} - {1'b0, sub_b};
  assign sub_borrow = sub_diff[DenW+1];

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      ovf_q  <= 1'b0;
      iter_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q <= sub_borrow;
        done_q <= !sub_borrow;
        ovf_q  <= !sub_borrow;
        iter_q <= iter_i;
      end else if (busy_q) begin
        iter_q <= iter_q - 1'b1;
        if (iter_q == IterW'(1'b1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // DATAPATH
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      den_q <= den_i;
      rem_q <= rem_i;
      num_q <= num_i;
      quo_q <= '0;
    end else if (busy_q) begin
      rem_q <= sub_borrow ? sub_a[DenW-1:0] : sub_diff[DenW-1:0];
      num_q <= num_q << 1;
      quo_q <= {quo_q[QuoW-2:0], !sub_borrow};
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign ovf_o  = ovf_q;
  assign quo_o  = quo_q;

  // ASSERTIONS
  `CTDC_ASSERT(DividerStartIdle_A, start_i |-> !busy_q)
  `CTDC_ASSERT(DividerStartIter_A, start_i |-> iter_i != '0 && 32'(iter_i) <= QuoW)
  `CTDC_ASSERT(DividerDoneAfterLast_A, busy_q && iter_q == IterW'(1'b1) |=> done_q && !busy_q)
  `CTDC_ASSERT(DividerDoneSource_A, done_q |-> $past(busy_q) || $past(start_i))
  `CTDC_ASSERT(DividerDoneIdle_A, done_q |-> !busy_q)
  `CTDC_ASSERT(DividerRemBelowDen_A, busy_q |-> rem_q < den_q)
  `CTDC_ASSERT_KNOWN(DividerBusyKnown_A, busy_q)
  `CTDC_ASSERT_KNOWN(DividerDoneKnown_A, done_q)

endmodule
