// Width unit against its copy with the negative runt flag reset to 0, fed as the front feeds it.
module ctdc_trig_m41_formal
  import ctdc_trig_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input front_t front_i,
    input cfg_t   cfg_i
);
  width_out_t width;
  width_out_t width_mutant;

  ctdc_trig_width u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .front_i(front_i),
      .cfg_i  (cfg_i),
      .width_o(width)
  );

  ctdc_trig_width_m41 u_mutant (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .front_i(front_i),
      .cfg_i  (cfg_i),
      .width_o(width_mutant)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // FRONT CONTRACT
  // The front task of this proof shows both on ctdc_trig_front.
  logic restarted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restarted_q <= 1'b0;
    end else if (front_i.restart) begin
      restarted_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      FirstValidRestart_M: assume (!front_i.valid || front_i.restart || restarted_q);
      InvalidNoCross_M: assume (front_i.valid || (front_i.a.rise | front_i.a.fall | front_i.b.rise
                                                  | front_i.b.fall | front_i.c.rise
                                                  | front_i.c.fall) == '0);
    end
  end

  // PROPERTY
  always_comb begin
    if (rst_ni) begin
      SameOutput_A: assert (width == width_mutant);
    end
  end

  // INDUCTION SUPPORT
  // Every register agrees, and the negative runt flag does from the first restart on.
  always_comb begin
    if (rst_ni) begin
      assert (u_dut.copy_q == u_mutant.copy_q);
      assert (u_dut.age_a_q == u_mutant.age_a_q);
      assert (u_dut.age_b_q == u_mutant.age_b_q);
      assert (u_dut.seen_a_q == u_mutant.seen_a_q);
      assert (u_dut.runt_pos_q == u_mutant.runt_pos_q);
      assert (!restarted_q || u_dut.runt_neg_q == u_mutant.runt_neg_q);
      assert (u_dut.scan_q == u_mutant.scan_q);
      assert (u_dut.measure_q == u_mutant.measure_q);
      assert (u_dut.width_q == u_mutant.width_q);
      assert (u_dut.valid_q == u_mutant.valid_q);
    end
  end

endmodule
