// Front words ahead of the first restart after reset, and crossings of invalid words.
module ctdc_trig_m41_front_formal
  import ctdc_pkg::cyc_t;
  import ctdc_trig_pkg::*;
#(
    parameter int unsigned NumCh = 2
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              adc_valid_i,
    input cyc_t              adc_cycle_i,
    input word_t [NumCh-1:0] adc_word_i,
    input cfg_t              cfg_i,
    input logic              apply_i
);
  front_t front;
  logic   gap;

  ctdc_trig_front #(
      .NumCh(NumCh)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .adc_valid_i(adc_valid_i),
      .adc_cycle_i(adc_cycle_i),
      .adc_word_i (adc_word_i),
      .cfg_i      (cfg_i),
      .apply_i    (apply_i),
      .front_o    (front),
      .gap_o      (gap)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // RESTART SEEN
  logic restarted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restarted_q <= 1'b0;
    end else if (front.restart) begin
      restarted_q <= 1'b1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      FirstValidRestart_A: assert (!front.valid || front.restart || restarted_q);
      InvalidNoCross_A: assert (front.valid || (front.a.rise | front.a.fall | front.b.rise
                                                | front.b.fall | front.c.rise | front.c.fall) == '0);
    end
  end

  // INDUCTION SUPPORT
  // A valid word that is no restart follows a valid word, one stage further on.
  always_comb begin
    if (rst_ni) begin
      assert (!u_dut.valid_q || u_dut.restart_q || u_dut.dec_valid_q);
      assert (!u_dut.dec_valid_q || u_dut.dec_restart_q || front.valid);
    end
  end

endmodule
