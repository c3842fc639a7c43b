// Interval order of the lookup: codes k and k + 1 looked up together in two copies of one channel.
module ctdc_lut_order_formal
  import ctdc_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            fill_i,
    input code_t           fill_addr_i,
    input lut_word_t       fill_data_i,
    input logic            lookup_i,
    input code_t           code_i,  // code of the low copy, the high copy looks up code_i + 1
    input gain_t           gain_i,
    input logic            eng_we_i,
    input code_t           eng_addr_i,
    input lut_word_t       eng_data_i,
    input logic            cal_load_i,
    input logic            cal_pass_i,
    input lut_edge_t       cal_bounds_i,
    input logic            cal_start_i,
    input logic            swap_req_i,
    input lut_window_req_t win_req_i,
    input logic            win_sel_i
);
  localparam int unsigned WideW = LutW + 2;  // sums of a word and a step without wrap
  localparam int unsigned ProductW = CodeW + StepW;

  lookup_req_t    lookup_low;
  lookup_req_t    lookup_high;
  interval_lane_t lane_low;
  interval_lane_t lane_high;

  assign lookup_low  = '{valid: lookup_i, ovf: 1'b0, code: code_i};
  assign lookup_high = '{valid: lookup_i, ovf: 1'b0, code: code_i + 1'b1};

  // COPIES
  // No copy starts a check of a loaded table, which would read its own free RAM and could leave
  // the copies with different shadow states. Swaps still come from calibration results.
  for (genvar copy = 0; copy < 2; copy++) begin : gen_copy
    logic           swap;
    logic           active_bank;
    ver_t           version;
    logic           shadow_valid;
    logic           check_busy;
    logic           check_fail;
    logic           win_issue;
    lut_word_t      win_rdata;
    interval_lane_t lane;

    ctdc_lut_channel #(
        .Channel(0)
    ) u_channel (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .fill_i         (fill_i),
        .fill_addr_i    (fill_addr_i),
        .fill_data_i    (fill_data_i),
        .lookup_i       (copy == 0 ? lookup_low : lookup_high),
        .gain_i         (gain_i),
        .lane_o         (lane),
        .eng_we_i       (eng_we_i),
        .eng_addr_i     (eng_addr_i),
        .eng_data_i     (eng_data_i),
        .cal_load_i     (cal_load_i),
        .cal_pass_i     (cal_pass_i),
        .cal_bounds_i   (cal_bounds_i),
        .cal_start_i    (cal_start_i),
        .swap_req_i     (swap_req_i),
        .swap_o         (swap),
        .shadow_loaded_i(1'b0),
        .active_bank_o  (active_bank),
        .version_o      (version),
        .shadow_valid_o (shadow_valid),
        .check_busy_o   (check_busy),
        .check_fail_o   (check_fail),
        .win_req_i      (win_req_i),
        .win_sel_i      (win_sel_i),
        .win_issue_o    (win_issue),
        .win_rdata_o    (win_rdata)
    );
  end

  assign lane_low  = gen_copy[0].lane;
  assign lane_high = gen_copy[1].lane;

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  always_comb begin
    assume (!lookup_i || code_i != '1);
  end

  // TABLE CONDITIONS
  // The code pair and the active edges are kept from the address cycle. In the data cycle the
  // two words read stand for one table that meets the conditions of a valid table.
  logic      pair_q;
  code_t     code_q;
  lut_edge_t edge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= 1'b0;
      code_q <= '0;
      edge_q <= '0;
    end else begin
      pair_q <= lookup_i;
      code_q <= code_i;
      edge_q <= gen_copy[0].u_channel.edge_q[gen_copy[0].u_channel.bank_q];
    end
  end

  lut_word_t word_low;
  lut_word_t word_high;
  logic      low_inside;
  logic      high_inside;

  assign word_low    = gen_copy[0].u_channel.ram_rdata[gen_copy[0].u_channel.read_bank_q];
  assign word_high   = gen_copy[1].u_channel.ram_rdata[gen_copy[1].u_channel.read_bank_q];
  assign low_inside  = code_q >= edge_q.k_lo && code_q <= edge_q.k_hi;
  assign high_inside = code_q + 1'b1 >= edge_q.k_lo && code_q + 1'b1 <= edge_q.k_hi;

  always_comb begin
    if (rst_ni && pair_q) begin
      assume (edge_q.k_lo <= edge_q.k_hi);
      assume (!(low_inside && high_inside) || word_low <= word_high);
      assume (code_q + 1'b1 != edge_q.k_lo
              || WideW'(edge_q.l_lo) <= WideW'(word_high) + WideW'(edge_q.step));
      assume (code_q != edge_q.k_hi
              || WideW'(word_low) <= WideW'(edge_q.l_hi) + WideW'(edge_q.step));
    end
  end

  // PRODUCT ABSTRACTION
  // The proof script cuts the registered product of both copies, which leaves it free. It is
  // tied to the operands by the facts of an unsigned product that fits its 27 bits:
  // distance 0 gives 0, and one more distance adds one step. A separate proof checks the step
  // identity on the same expression, modulo 2^27, in
  // ctdc_lut_product_formal.
  code_t distance_low_q;
  code_t distance_high_q;
  step_t step_q;

  always_ff @(posedge clk_i) begin
    distance_low_q  <= gen_copy[0].u_channel.read_distance_q;
    distance_high_q <= gen_copy[1].u_channel.read_distance_q;
    step_q          <= gen_copy[0].u_channel.read_step_q;
  end

  logic [ProductW-1:0] product_low;
  logic [ProductW-1:0] product_high;
  logic [  ProductW:0] step_wide;

  assign product_low  = gen_copy[0].u_channel.mul_product_q;
  assign product_high = gen_copy[1].u_channel.mul_product_q;
  assign step_wide    = (ProductW + 1)'(step_q);

  always_comb begin
    if (rst_ni && gen_copy[0].u_channel.mul_valid_q) begin
      assume (distance_low_q != '0 || product_low == '0);
      assume (distance_high_q != '0 || product_high == '0);
      assume (distance_low_q != distance_high_q + 1'b1 || distance_high_q == '1
              || {1'b0, product_low} == {1'b0, product_high} + step_wide);
      assume (distance_high_q != distance_low_q + 1'b1 || distance_low_q == '1
              || {1'b0, product_high} == {1'b0, product_low} + step_wide);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      CopiesTogether_A: assert (lane_low.valid == lane_high.valid);
      if (lane_low.valid) begin
        IntervalOrder_A: assert (lane_low.x <= lane_high.x);
      end
    end
  end

  // INDUCTION SUPPORT
  always_comb begin
    if (rst_ni) begin
      assert (gen_copy[0].u_channel.bank_q == gen_copy[1].u_channel.bank_q);
      assert (gen_copy[0].u_channel.edge_q == gen_copy[1].u_channel.edge_q);
      assert (gen_copy[0].u_channel.shadow_valid_q == gen_copy[1].u_channel.shadow_valid_q);
      assert (!gen_copy[0].check_busy && !gen_copy[1].check_busy);
      assert (gen_copy[0].u_channel.read_valid_q == gen_copy[1].u_channel.read_valid_q);
      assert (gen_copy[0].u_channel.mul_valid_q == gen_copy[1].u_channel.mul_valid_q);
      if (gen_copy[0].u_channel.mul_valid_q) begin
        assert (gen_copy[0].u_channel.x <= gen_copy[1].u_channel.x);
      end
    end
  end

endmodule
