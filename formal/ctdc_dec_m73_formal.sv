// Packing unit against its copy with the placement threshold compared by > instead of >=.
module ctdc_dec_m73_formal
  import ctdc_pkg::cyc_t;
  import ctdc_trig_pkg::word_t;
  import ctdc_dec_pkg::*;
#(
    parameter int unsigned NumCh = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input dec_t                          slot_dec_i,
    input logic              [ KMax-1:0] slot_pos_i,
    input logic                          slot_complete_i,
    input logic                          slot_discard_i,
    input logic                          slot_unsent_i,
    input ext_t                          ext_i,
    input logic                          result_valid_i,
    input word_t             [NumCh-1:0] result_i
);

  // The outputs of both copies are left unread. The changed line only forms the placement of a
  // cycle's samples, so the proof compares that placement.
  ctdc_dec_pack #(
      .NumCh(NumCh)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slot_dec_i     (slot_dec_i),
      .slot_pos_i     (slot_pos_i),
      .slot_complete_i(slot_complete_i),
      .slot_discard_i (slot_discard_i),
      .slot_unsent_i  (slot_unsent_i),
      .ext_i          (ext_i),
      .result_valid_i (result_valid_i),
      .result_i       (result_i),
      .adc_valid_o    (),
      .adc_cycle_o    (),
      .adc_word_o     (),
      .discard_o      (),
      .drop_o         ()
  );

  ctdc_dec_pack_m73 #(
      .NumCh(NumCh)
  ) u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slot_dec_i     (slot_dec_i),
      .slot_pos_i     (slot_pos_i),
      .slot_complete_i(slot_complete_i),
      .slot_discard_i (slot_discard_i),
      .slot_unsent_i  (slot_unsent_i),
      .ext_i          (ext_i),
      .result_valid_i (result_valid_i),
      .result_i       (result_i),
      .adc_valid_o    (),
      .adc_cycle_o    (),
      .adc_word_o     (),
      .discard_o      (),
      .drop_o         ()
  );

  // PROPERTY
  // The placement is a function of this cycle's inputs alone, so equality in every cycle makes
  // every register and output of the two copies equal from reset on.
  always_comb begin
    SamePlacement_A: assert (u_dut.place_in == u_mutant.place_in);
  end

endmodule
