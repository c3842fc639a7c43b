// Step identity of the extrapolation product, written as the lookup writes it.
module ctdc_lut_product_formal
  import ctdc_pkg::*;
#(
    parameter bit CheckStep = 1'b1  // else the zero product; yices does not finish the two in one query
) (
    input logic  clk_i,
    input code_t distance_i,
    input step_t step_i
);
  localparam int unsigned ProductW = CodeW + StepW;

  logic [ProductW-1:0] product;
  logic [ProductW-1:0] product_next;

  assign product      = ProductW'(distance_i) * ProductW'(step_i);
  assign product_next = ProductW'(distance_i + 1'b1) * ProductW'(step_i);

  if (CheckStep) begin : gen_step
    always_comb begin
      if (distance_i != '1) begin
        OneMoreStep_A: assert (product_next == product + ProductW'(step_i));
      end
    end
  end else begin : gen_zero
    always_comb begin
      ZeroDistance_A: assert (distance_i != '0 || product == '0);
    end
  end

endmodule
