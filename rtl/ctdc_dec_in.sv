// Decimator input: ADC register, contiguity, extended time and partial-word state.
module ctdc_dec_in
  import ctdc_pkg::cyc_t;
  import ctdc_pkg::CycW;
  import ctdc_trig_pkg::word_t;
  import ctdc_dec_pkg::*;
#(
    parameter int unsigned NumCh = 4
) (
    input logic clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // ADC WORDS
    input logic              adc_valid_i,
    input cyc_t              adc_cycle_i,
    input word_t [NumCh-1:0] adc_word_i,

    // SETTINGS
    input logic enable_i,
    input dec_t dec_i,

    // WORDS, IN THE INPUT REGISTER
    output logic              word_valid_o,
    output dec_t              word_dec_o,
    output logic  [ KMax-1:0] word_pos_o,
    output word_t [NumCh-1:0] word_o,

    // INTERVAL STATE, ALIGNED WITH ext_o
    output dec_t            slot_dec_o,
    output logic [KMax-1:0] slot_pos_o,
    output logic            slot_complete_o,
    output logic            slot_discard_o,
    output logic            slot_unsent_o,

    // EXTENDED TIME AND STATUS
    output ext_t ext_o,
    output logic building_o
);

  `include "ctdc_assert.svh"

  localparam int unsigned HalfW = CycW / 2;
  // The state register holds a word two cycles after its presentation, ext_o four.
  localparam int unsigned SlotStages = ExtLag - 2;

  typedef logic [HalfW-1:0] half_t;
  typedef logic [KMax-1:0] pos_t;

  // Interval state of one cycle
  typedef struct packed {
    dec_t dec;
    pos_t pos;
    logic complete;  // last word of a partial word, or a word at k = 0
    logic discard;   // a gap or jump broke a partial word
    logic unsent;    // discard, orphaned word or ENABLE clear
  } slot_t;

  // INPUT REGISTER
  logic              in_valid_q;
  cyc_t              in_cycle_q;
  word_t [NumCh-1:0] in_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= adc_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_cycle_q <= adc_cycle_i;
    in_word_q  <= adc_word_i;
  end

  // CONTIGUITY
  // The successor of the previous word is formed in halves a cycle ahead, so the input stage only
  // compares.
  logic  prev_valid_q;
  half_t next_low_q;
  logic  low_wrap_q;  // the low half of the previous cycle was all ones
  half_t prev_high_q;
  half_t next_high_q;
  logic  cont;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
    end else begin
      prev_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    next_low_q  <= in_cycle_q[HalfW-1:0] + half_t'(1);
    low_wrap_q  <= &in_cycle_q[HalfW-1:0];
    prev_high_q <= in_cycle_q[CycW-1:HalfW];
    next_high_q <= in_cycle_q[CycW-1:HalfW] + half_t'(1);
  end

  assign cont = in_valid_q && prev_valid_q && in_cycle_q[HalfW-1:0] == next_low_q &&
      in_cycle_q[CycW-1:HalfW] == (low_wrap_q ? next_high_q : prev_high_q);

  // INTERVAL POSITION
  pos_t pos_mask;  // D - 1
  pos_t pos;
  logic first;
  logic last;

  assign pos_mask = pos_t'((32'd1 << dec_i.k) - 32'd1);
  assign pos      = in_cycle_q[KMax-1:0] & pos_mask;
  assign first    = pos == '0;
  assign last     = pos == pos_mask;

  // PARTIAL WORD
  logic  building_q;
  logic  grows;
  logic  building_d;
  slot_t slot_in;
  slot_t slot_q;

  assign grows = building_q && cont;

  always_comb begin
    if (!enable_i || !in_valid_q) begin
      building_d = 1'b0;
    end else if (grows) begin
      building_d = !last;
    end else begin
      building_d = first && !last;
    end
  end

  always_comb begin
    slot_in.dec      = dec_i;
    slot_in.pos      = pos;
    slot_in.complete = enable_i && in_valid_q && (grows || first) && last;
    slot_in.discard  = enable_i && building_q && !cont;
    slot_in.unsent   = !enable_i || slot_in.discard || (in_valid_q && !grows && !first);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      building_q <= 1'b0;
      slot_q     <= '0;
    end else begin
      building_q <= building_d;
      slot_q     <= slot_in;
    end
  end

  // SLOT ALIGNMENT
  slot_t [SlotStages-1:0] slot_pipe_q;
  logic  [SlotStages-1:0] building_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_pipe_q     <= '0;
      building_pipe_q <= '0;
    end else begin
      slot_pipe_q[0]     <= slot_q;
      building_pipe_q[0] <= building_q;
      for (int unsigned stage = 1; stage < SlotStages; stage++) begin
        slot_pipe_q[stage]     <= slot_pipe_q[stage-1];
        building_pipe_q[stage] <= building_pipe_q[stage-1];
      end
    end
  end

  // WRAP STEP, LOW HALF
  // delta = c - c_last is formed in halves, and its borrow and top bit give the step.
  cyc_t  last_q;  // cycle of the newest valid word before the input register's
  logic  step_a_valid_q;
  logic  step_a_borrow_q;
  cyc_t  step_a_cycle_q;
  half_t step_a_last_high_q;
  logic  step_borrow;

  assign step_borrow = in_cycle_q[HalfW-1:0] < last_q[HalfW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q         <= '0;
      step_a_valid_q <= 1'b0;
    end else begin
      if (in_valid_q) begin
        last_q <= in_cycle_q;
      end
      step_a_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    step_a_borrow_q    <= step_borrow;
    step_a_cycle_q     <= in_cycle_q;
    step_a_last_high_q <= last_q[CycW-1:HalfW];
  end

  // WRAP STEP, HIGH HALF
  logic  step_b_valid_q;
  logic  step_b_up_q;
  logic  step_b_down_q;
  cyc_t  step_b_cycle_q;
  half_t step_high;
  logic  step_below;  // c < c_last

  assign {step_below, step_high} = {1'b0, step_a_cycle_q[CycW-1:HalfW]} -
      {1'b0, step_a_last_high_q} - {{HalfW{1'b0}}, step_a_borrow_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_b_valid_q <= 1'b0;
    end else begin
      step_b_valid_q <= step_a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    step_b_up_q    <= step_below && !step_high[HalfW-1];
    step_b_down_q  <= !step_below && step_high[HalfW-1];
    step_b_cycle_q <= step_a_cycle_q;
  end

  // EXTENDED TIME
  ext_t   ext_q;
  epoch_t epoch_step;

  assign epoch_step = step_b_down_q ? '1 : epoch_t'(step_b_up_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_q <= '0;
    end else if (step_b_valid_q) begin
      ext_q.seen  <= 1'b1;
      ext_q.cycle <= step_b_cycle_q;
      // The first valid word after reset keeps the count at 0.
      if (ext_q.seen) begin
        ext_q.epoch <= ext_q.epoch + epoch_step;
      end
    end
  end

  // OUTPUTS
  assign word_valid_o    = in_valid_q;
  assign word_dec_o      = dec_i;
  assign word_pos_o      = pos;
  assign word_o          = in_word_q;

  assign slot_dec_o      = slot_pipe_q[SlotStages-1].dec;
  assign slot_pos_o      = slot_pipe_q[SlotStages-1].pos;
  assign slot_complete_o = slot_pipe_q[SlotStages-1].complete;
  assign slot_discard_o  = slot_pipe_q[SlotStages-1].discard;
  assign slot_unsent_o   = slot_pipe_q[SlotStages-1].unsent;

  assign ext_o           = ext_q;
  assign building_o      = building_pipe_q[SlotStages-1];

  // ASSERTIONS
  `CTDC_ASSERT_KNOWN(ValidKnown_A, in_valid_q)
  `CTDC_ASSERT_KNOWN(ExtKnown_A, ext_o)
  `CTDC_ASSERT_KNOWN(SlotKnown_A, {slot_complete_o, slot_discard_o, slot_unsent_o})
  `CTDC_ASSERT_KNOWN(BuildingKnown_A, building_o)
  `CTDC_ASSERT(WordKnownWhenValid_A, in_valid_q |-> !$isunknown({in_cycle_q, in_word_q}))
  `CTDC_ASSERT(ExtFollowsWord_A, in_valid_q |-> ##(ExtLag-1) ext_o.seen && ext_o.cycle == $past
                                 (in_cycle_q, ExtLag - 1))
  `CTDC_ASSERT(ExtHeldInGap_A, !in_valid_q && ext_q.seen |-> ##(ExtLag-1) $stable(ext_o))
  `CTDC_ASSERT(ContFollowsCycle_A, cont |-> in_cycle_q == $past(in_cycle_q) + cyc_t'(1))
  `CTDC_ASSERT(OneStep_A, !(step_b_up_q && step_b_down_q))
  `CTDC_ASSERT(NoPartialAtUnitD_A, dec_i.k == '0 |-> !building_q || !enable_i)
  `CTDC_ASSERT(CompleteNotUnsent_A, !(slot_in.complete && slot_in.unsent))
  `CTDC_ASSERT(DiscardOnlyWhenBuilding_A, slot_in.discard |-> building_q)

  `CTDC_COVER(WrapUp_C, step_b_valid_q && ext_q.seen && step_b_up_q)
  `CTDC_COVER(WrapDown_C, step_b_valid_q && ext_q.seen && step_b_down_q)
  `CTDC_COVER(DiscardGap_C, slot_in.discard && !in_valid_q)
  `CTDC_COVER(DiscardJump_C, slot_in.discard && in_valid_q && !first)
  `CTDC_COVER(DiscardJumpToFirst_C, slot_in.discard && in_valid_q && first)
  `CTDC_COVER(Orphan_C, enable_i && in_valid_q && !grows && !first)
  `CTDC_COVER(AbandonAtEnable_C, !enable_i && building_q)
  `CTDC_COVER(ContAcrossWrap_C, cont && in_cycle_q == '0)

endmodule
