// Acquisition decimator, top level.
module ctdc_dec_top
  import ctdc_pkg::cyc_t;
  import ctdc_pkg::tp_lane_t;
  import ctdc_trig_pkg::word_t;
  import ctdc_trig_pkg::trig_rec_t;
  import ctdc_dec_pkg::*;
#(
    parameter int unsigned NumCh  = 4,
    parameter int unsigned NumTdc = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // ADC WORDS
    input logic              adc_valid_i,
    input cyc_t              adc_cycle_i,
    input word_t [NumCh-1:0] adc_word_i,

    // TRIGGERS
    input tp_lane_t  [NumTdc-1:0] tp_i,
    input trig_rec_t              trig_i,

    // DECIMATED WORDS
    output logic              adc_valid_o,
    output cyc_t              adc_cycle_o,
    output word_t [NumCh-1:0] adc_word_o,

    // CONVERTED TRIGGERS
    output tp_lane_t  [NumTdc-1:0] tp_o,
    output trig_rec_t              trig_o,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o
);

  `include "ctdc_assert.svh"

  // BUILD CHECKS
  if (!((NumCh == 4 && NumTdc == 8) || (NumCh == 2 && NumTdc == 2))) begin : gen_bad_build
    $error("NumCh and NumTdc must be 4 and 8 or 2 and 2");
  end

  // RESET
  logic rst_n;

  ctdc_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // INTERCONNECT
  logic                                enable;
  dec_t                                dec;
  logic                                word_valid;
  dec_t                                word_dec;
  logic       [              KMax-1:0] word_pos;
  word_t      [             NumCh-1:0] word;
  dec_t                                slot_dec;
  logic       [              KMax-1:0] slot_pos;
  logic                                slot_complete;
  logic                                slot_discard;
  logic                                slot_unsent;
  ext_t                                ext;
  logic                                building;
  logic                                result_valid;
  word_t      [             NumCh-1:0] result;
  logic                                discard;
  logic                                drop;
  logic       [$clog2(MaxTdc + 2)-1:0] trigs;
  dec_event_t                          dec_event;

  // INPUT AND EXTENDED TIME
  ctdc_dec_in #(
      .NumCh(NumCh)
  ) u_in (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .adc_valid_i    (adc_valid_i),
      .adc_cycle_i    (adc_cycle_i),
      .adc_word_i     (adc_word_i),
      .enable_i       (enable),
      .dec_i          (dec),
      .word_valid_o   (word_valid),
      .word_dec_o     (word_dec),
      .word_pos_o     (word_pos),
      .word_o         (word),
      .slot_dec_o     (slot_dec),
      .slot_pos_o     (slot_pos),
      .slot_complete_o(slot_complete),
      .slot_discard_o (slot_discard),
      .slot_unsent_o  (slot_unsent),
      .ext_o          (ext),
      .building_o     (building)
  );

  // REDUCTION
  ctdc_dec_reduce #(
      .NumCh(NumCh)
  ) u_reduce (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .word_valid_i  (word_valid),
      .word_dec_i    (word_dec),
      .word_pos_i    (word_pos),
      .word_i        (word),
      .result_valid_o(result_valid),
      .result_o      (result)
  );

  // PACKING
  ctdc_dec_pack #(
      .NumCh(NumCh)
  ) u_pack (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .slot_dec_i     (slot_dec),
      .slot_pos_i     (slot_pos),
      .slot_complete_i(slot_complete),
      .slot_discard_i (slot_discard),
      .slot_unsent_i  (slot_unsent),
      .ext_i          (ext),
      .result_valid_i (result_valid),
      .result_i       (result),
      .adc_valid_o    (adc_valid_o),
      .adc_cycle_o    (adc_cycle_o),
      .adc_word_o     (adc_word_o),
      .discard_o      (discard),
      .drop_o         (drop)
  );

  // TRIGGER CONVERSION
  ctdc_dec_ts #(
      .NumTdc(NumTdc)
  ) u_ts (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .tp_i    (tp_i),
      .trig_i  (trig_i),
      .enable_i(enable),
      .dec_i   (dec),
      .ext_i   (ext),
      .tp_o    (tp_o),
      .trig_o  (trig_o),
      .trigs_o (trigs)
  );

  // REGISTERS
  always_comb begin
    dec_event.word    = adc_valid_o;
    dec_event.discard = discard;
    dec_event.drop    = drop;
    dec_event.trigs   = trigs;
  end

  ctdc_dec_regs #(
      .NumCh (NumCh),
      .NumTdc(NumTdc)
  ) u_regs (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .psel_i    (psel_i),
      .penable_i (penable_i),
      .pwrite_i  (pwrite_i),
      .paddr_i   (paddr_i),
      .pwdata_i  (pwdata_i),
      .pstrb_i   (pstrb_i),
      .pprot_i   (pprot_i),
      .prdata_o  (prdata_o),
      .pready_o  (pready_o),
      .pslverr_o (pslverr_o),
      .enable_o  (enable),
      .dec_o     (dec),
      .building_i(building),
      .event_i   (dec_event),
      .irq_o     (irq_o)
  );

  // ASSERTIONS
  `CTDC_ASSERT_KNOWN(WordOutKnown_A, {adc_valid_o, adc_cycle_o, adc_word_o})
  `CTDC_ASSERT_KNOWN(TriggersOutKnown_A, {tp_o, trig_o})
  `CTDC_ASSERT_KNOWN(ApbKnown_A, {pready_o, pslverr_o, irq_o})
  `CTDC_ASSERT(ApbDataKnown_A, pready_o |-> !$isunknown(prdata_o))
  `CTDC_ASSERT(SettingsHeldWhileEnabled_A, enable && $past(enable) |-> $stable(dec))
  `CTDC_ASSERT(EnabledSettingValid_A, enable |-> dec_valid(dec))

endmodule
