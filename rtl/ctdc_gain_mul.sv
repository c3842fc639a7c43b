// Gain multiply and fraction clamp of one trigger lane, four stages.
module ctdc_gain_mul
  import ctdc_pkg::*;
  import ctdc_drift_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  interval_lane_t lane_i,
    output frac_lane_t     lane_o
);

  `include "ctdc_assert.svh"

  // Operand halves: g = 8 + 16 bits, X = 10 + 16 bits.
  localparam int unsigned LoW = 16;
  localparam int unsigned GainHiW = GainW - LoW;
  localparam int unsigned XHiW = XW - LoW;
  localparam int unsigned SumHiW = GainW + XHiW;  // g x X[25:16]
  localparam int unsigned CarryW = GainFracW - LoW;  // bits 21:16 meet in the carry add
  localparam int unsigned YW = GainW + XW - GainFracW;  // floor(g X / 2^22)

  logic                         valid1_q;
  logic                         valid2_q;
  logic                         valid3_q;
  logic                         valid4_q;
  lane_tag_t                    tag1_q;
  lane_tag_t                    tag2_q;
  lane_tag_t                    tag3_q;
  lane_tag_t                    tag4_q;

  // STAGE 1: PARTIAL PRODUCTS
  // Bits 15:0 of g[15:0] x X[15:0] never reach bit 22, so only its upper half is kept.
  logic      [       2*LoW-1:0] prod_ll;
  logic      [         LoW-1:0] prod_ll_q;
  logic      [ GainHiW+LoW-1:0] prod_hl_q;
  logic      [    LoW+XHiW-1:0] prod_lh_q;
  logic      [GainHiW+XHiW-1:0] prod_hh_q;

  assign prod_ll = (2 * LoW)'(lane_i.gain[LoW-1:0]) * (2 * LoW)'(lane_i.x[LoW-1:0]);

  always_ff @(posedge clk_i) begin
    prod_ll_q <= LoW'(prod_ll >> LoW);
    prod_hl_q <= (GainHiW + LoW)'(lane_i.gain[GainW-1:LoW]) * (GainHiW + LoW)'(lane_i.x[LoW-1:0]);
    prod_lh_q <= (LoW + XHiW)'(lane_i.gain[LoW-1:0]) * (LoW + XHiW)'(lane_i.x[XW-1:LoW]);
    prod_hh_q <= (GainHiW + XHiW)'(lane_i.gain[GainW-1:LoW]) * (GainHiW + XHiW)'(lane_i.x[XW-1:LoW]);
    tag1_q <= '{ovf: lane_i.ovf, ch: lane_i.ch, ver: lane_i.ver};
  end

  // STAGE 2: TWO PARTIAL SUMS
  // Both sums are in units of 2^16. Neither add can carry out of its width.
  logic [GainW-1:0] sum_lo_q;  // floor(g x X[15:0] / 2^16)
  logic [SumHiW-1:0] sum_hi_q;  // g x X[25:16]
  logic [GainHiW+XHiW-1:0] sum_hi_upper;

  assign sum_hi_upper = prod_hh_q + (GainHiW + XHiW)'(prod_lh_q[LoW+XHiW-1:LoW]);

  always_ff @(posedge clk_i) begin
    sum_lo_q <= prod_hl_q + GainW'(prod_ll_q);
    sum_hi_q <= {sum_hi_upper, prod_lh_q[LoW-1:0]};
    tag2_q   <= tag1_q;
  end

  // STAGE 3: SPLIT AT BIT 22
  // Bits 21:16 only matter through their carry, which a 6-bit add gives beside the upper add.
  logic [YW-1:0] y_part_q;
  logic y_carry_q;
  logic [CarryW:0] carry_sum;

  assign carry_sum = {1'b0, sum_lo_q[CarryW-1:0]} + {1'b0, sum_hi_q[CarryW-1:0]};

  always_ff @(posedge clk_i) begin
    y_part_q  <= YW'(sum_lo_q[GainW-1:CarryW]) + YW'(sum_hi_q[SumHiW-1:CarryW]);
    y_carry_q <= carry_sum[CarryW];
    tag3_q    <= tag2_q;
  end

  // STAGE 4: 2^25 MINUS Y AND CLAMP
  // Y = y_part + y_carry. The range checks use y_part bits only, so they run beside the
  // subtract, and inside the range 2^25 - Y is the negation of the low 24 bits of Y.
  logic  y_high;  // Y >= 2^25
  logic  y_low;  // Y <= 2^24, or 2^24 + 1, which clamps to the same value
  frac_t frac_neg;
  frac_t frac_d;
  frac_t frac_q;

  assign y_high = (|y_part_q[YW-1:FracW+1]) | ((&y_part_q[FracW:0]) & y_carry_q);
  assign y_low = ~(|y_part_q[YW-1:FracW+1]) & (~y_part_q[FracW] | ~(|y_part_q[FracW-1:0]));
  assign frac_neg = frac_t'(0) - y_part_q[FracW-1:0] - frac_t'(y_carry_q);

  always_comb begin
    if (tag3_q.ovf || !valid3_q || y_high) begin
      frac_d = '0;
    end else if (y_low) begin
      frac_d = '1;
    end else begin
      frac_d = frac_neg;
    end
  end

  always_ff @(posedge clk_i) begin
    frac_q <= frac_d;
    tag4_q <= tag3_q;
  end

  // VALID BITS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
    end else begin
      valid1_q <= lane_i.valid;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
      valid4_q <= valid3_q;
    end
  end

  assign lane_o = '{
          valid: valid4_q,
          ovf: tag4_q.ovf,
          ch: tag4_q.ch,
          ver: tag4_q.ver,
          frac: frac_q
      };

  // ASSERTIONS
  if (YW != FracW + 4) begin : gen_bad_width
    $error("gain multiply expects Y of 28 bits");
  end

  `CTDC_ASSERT_KNOWN(GainMulValidKnown_A, lane_o.valid)
  `CTDC_ASSERT(GainMulOvfZero_A, lane_o.valid && lane_o.ovf |-> lane_o.frac == '0)

endmodule
