// Decimator packing: placement into the output word, word number, drops and the output register.
module ctdc_dec_pack
  import ctdc_pkg::cyc_t;
  import ctdc_pkg::CycW;
  import ctdc_trig_pkg::word_t;
  import ctdc_trig_pkg::lane_t;
  import ctdc_trig_pkg::lanes_t;
  import ctdc_trig_pkg::Lanes;
  import ctdc_dec_pkg::*;
#(
    parameter int unsigned NumCh = 4
) (
    input logic clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // INTERVAL STATE AND EXTENDED TIME
    input dec_t            slot_dec_i,
    input logic [KMax-1:0] slot_pos_i,
    input logic            slot_complete_i,
    input logic            slot_discard_i,
    input logic            slot_unsent_i,
    // seen is always set by the time an interval completes.
    // verilator lint_off UNUSEDSIGNAL
    input ext_t            ext_i,
    // verilator lint_on UNUSEDSIGNAL

    // SAMPLES, IN THE SAME CYCLE AS THEIR SLOT
    input logic              result_valid_i,
    input word_t [NumCh-1:0] result_i,

    // OUTPUT WORDS
    output logic              adc_valid_o,
    output cyc_t              adc_cycle_o,
    output word_t [NumCh-1:0] adc_word_o,

    // EVENTS
    output logic discard_o,
    output logic drop_o
);

  `include "ctdc_assert.svh"

  localparam int unsigned HalfW = CycW / 2;
  // Input register, two tree stages, accumulation, placement and output register
  localparam int unsigned PathStages = 6;
  localparam int unsigned PadStages = WordLatency - PathStages;
  // The word number, its compare and the decision take three stages after ext_i, so the samples
  // need at least two pad stages to meet them.
  localparam int unsigned DecidePad = 2;
  localparam int unsigned ShiftW = $clog2(WordLog2 + 1);

  if (PadStages < DecidePad) begin : gen_bad_latency
    $error("WordLatency is too short for the drop decision");
  end

  localparam int unsigned CtrlPad = PadStages - DecidePad;

  typedef logic [HalfW-1:0] half_t;
  typedef logic [ShiftW-1:0] shift_t;

  // Where a cycle's samples go
  typedef struct packed {
    lanes_t write;
    shift_t shift;  // lane j takes entry (j << shift) mod 32
  } place_t;

  // A cycle on the word-number path
  typedef struct packed {
    dec_t dec;
    logic complete;
    logic discard;
    logic unsent;
  } ctrl_t;

  // PLACEMENT CONTROL
  // A cycle writes 2^group_log2 lanes from lane (c mod D) x 32 / D, rounded down to a pair in peak
  // detect beyond one word.
  logic   peak;
  lane_t  target;
  shift_t group_log2;
  place_t place_in;

  assign peak   = slot_dec_i.mode == DecPeak;
  assign target = lane_t'({slot_pos_i, WordLog2'(0)} >> slot_dec_i.k);

  always_comb begin
    if (slot_dec_i.k >= k_t'(WordLog2 - 32'(peak))) begin
      group_log2     = shift_t'(peak);
      place_in.shift = shift_t'(WordLog2 - 32'(peak));
    end else begin
      group_log2     = shift_t'(k_t'(WordLog2) - slot_dec_i.k);
      place_in.shift = shift_t'(slot_dec_i.k);
    end
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      place_in.write[lane] = result_valid_i && ((lane_t'(lane) ^ target) >> group_log2) == '0;
    end
  end

  // PAD STAGES
  place_t [PadStages-1:0]            pad_place_q;
  word_t  [PadStages-1:0][NumCh-1:0] pad_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_place_q <= '0;
    end else begin
      pad_place_q[0] <= place_in;
      for (int unsigned stage = 1; stage < PadStages; stage++) begin
        pad_place_q[stage] <= pad_place_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pad_word_q[0] <= result_i;
    for (int unsigned stage = 1; stage < PadStages; stage++) begin
      pad_word_q[stage] <= pad_word_q[stage-1];
    end
  end

  // PLACEMENT
  // The shift is applied in steps of 1, 2 and 4 bits.
  place_t             place;
  word_t  [NumCh-1:0] placed;
  word_t  [NumCh-1:0] build_q;

  assign place = pad_place_q[PadStages-1];

  always_comb begin
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      word_t moved;
      moved = pad_word_q[PadStages-1][ch];
      for (int unsigned step = 0; step < ShiftW; step++) begin
        word_t staged;
        staged = moved;
        if (place.shift[step]) begin
          for (int unsigned lane = 0; lane < Lanes; lane++) begin
            moved[lane] = staged[(lane<<(1<<step))%Lanes];
          end
        end
      end
      placed[ch] = moved;
    end
  end

  // Lanes are written only by their own interval's words before it is sent, so they need no reset.
  always_ff @(posedge clk_i) begin
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (place.write[lane]) begin
          build_q[ch][lane] <= placed[ch][lane];
        end
      end
    end
  end

  // WORD NUMBER
  ctrl_t ctrl_in;
  ctrl_t number_ctrl_q;
  cyc_t  number_q;

  always_comb begin
    ctrl_in.dec      = slot_dec_i;
    ctrl_in.complete = slot_complete_i;
    ctrl_in.discard  = slot_discard_i;
    ctrl_in.unsent   = slot_unsent_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      number_ctrl_q <= '0;
    end else begin
      number_ctrl_q <= ctrl_in;
    end
  end

  always_ff @(posedge clk_i) begin
    number_q <= cyc_t'({ext_i.epoch, ext_i.cycle} >> slot_dec_i.k);
  end

  // CONTROL PAD
  ctrl_t delay_ctrl  [CtrlPad+1];
  cyc_t  delay_number[CtrlPad+1];

  assign delay_ctrl[0]   = number_ctrl_q;
  assign delay_number[0] = number_q;

  for (genvar stage = 1; stage <= CtrlPad; stage++) begin : gen_ctrl_pad
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        delay_ctrl[stage] <= '0;
      end else begin
        delay_ctrl[stage] <= delay_ctrl[stage-1];
      end
    end

    always_ff @(posedge clk_i) begin
      delay_number[stage] <= delay_number[stage-1];
    end
  end

  // COMPARE WITH w_last + 1
  // w_last + 1 is kept in halves, and the number compares with it one half at a time.
  ctrl_t compare_ctrl_q;
  cyc_t  compare_number_q;
  logic  equal_low_q;
  logic  equal_high_q;
  half_t plus_low_q;  // low half of w + 1
  logic  plus_carry_q;
  cyc_t  next_q;  // w_last + 1
  cyc_t  number;

  assign number = delay_number[CtrlPad];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_ctrl_q <= '0;
    end else begin
      compare_ctrl_q <= delay_ctrl[CtrlPad];
    end
  end

  always_ff @(posedge clk_i) begin
    compare_number_q <= number;
    equal_low_q      <= number[HalfW-1:0] == next_q[HalfW-1:0];
    equal_high_q     <= number[CycW-1:HalfW] == next_q[CycW-1:HalfW];
    plus_low_q       <= number[HalfW-1:0] + half_t'(1);
    plus_carry_q     <= &number[HalfW-1:0];
  end

  // DROP DECISION
  // The compare reads next_q a cycle before the decision, so it misses an update only when two
  // complete intervals are one cycle apart. That needs k = 0, where nothing is dropped.
  logic unsent_q;
  logic sent_q;  // a word was sent since reset
  logic drop;
  logic send;
  dec_t decide_dec_q;
  logic decide_discard_q;
  logic decide_unsent_q;
  cyc_t decide_number_q;
  logic send_q;
  logic drop_q;

  assign drop = compare_ctrl_q.complete && compare_ctrl_q.dec.k != '0 && sent_q && unsent_q &&
      equal_low_q && equal_high_q;
  assign send = compare_ctrl_q.complete && !drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_q         <= 1'b0;
      sent_q           <= 1'b0;
      next_q           <= '0;
      decide_dec_q     <= '0;
      decide_discard_q <= 1'b0;
      decide_unsent_q  <= 1'b0;
      send_q           <= 1'b0;
      drop_q           <= 1'b0;
    end else begin
      unsent_q <= drop || compare_ctrl_q.unsent || (unsent_q && !send);
      if (send) begin
        sent_q <= 1'b1;
        next_q <= {compare_number_q[CycW-1:HalfW] + half_t'(plus_carry_q), plus_low_q};
      end
      decide_dec_q     <= compare_ctrl_q.dec;
      decide_discard_q <= compare_ctrl_q.discard;
      decide_unsent_q  <= compare_ctrl_q.unsent;
      send_q           <= send;
      drop_q           <= drop;
    end
  end

  always_ff @(posedge clk_i) begin
    decide_number_q <= compare_number_q;
  end

  // OUTPUT REGISTER
  logic              out_valid_q;
  cyc_t              out_cycle_q;
  word_t [NumCh-1:0] out_word_q;
  logic              out_discard_q;
  logic              out_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_cycle_q   <= '0;
      out_word_q    <= '0;
      out_discard_q <= 1'b0;
      out_drop_q    <= 1'b0;
    end else begin
      out_valid_q <= send_q;
      if (send_q) begin
        out_cycle_q <= decide_number_q;
        out_word_q  <= build_q;
      end
      out_discard_q <= decide_discard_q;
      out_drop_q    <= drop_q;
    end
  end

  assign adc_valid_o = out_valid_q;
  assign adc_cycle_o = out_cycle_q;
  assign adc_word_o  = out_word_q;
  assign discard_o   = out_discard_q;
  assign drop_o      = out_drop_q;

  // ASSERTIONS
  `CTDC_ASSERT_KNOWN(OutValidKnown_A, adc_valid_o)
  `CTDC_ASSERT_KNOWN(OutWordKnown_A, {adc_cycle_o, adc_word_o})
  `CTDC_ASSERT_KNOWN(EventKnown_A, {discard_o, drop_o})
  `CTDC_ASSERT(SendOrDrop_A, !(send_q && drop_q))
  `CTDC_ASSERT(CompleteNotUnsent_A, !(compare_ctrl_q.complete && compare_ctrl_q.unsent))
  `CTDC_ASSERT(NextFollowsSent_A, sent_q && $past(send) |-> next_q == $past(compare_number_q)
                                  + cyc_t'(1))

`ifdef CTDC_ASSERTIONS_ON
  // Setting of the word on the output, and the cycles since the one before it
  typedef logic [KMax:0] since_t;

  dec_t   out_dec_q;
  since_t since_q;
  logic   unsent_seen_q;  // an interval went unsent since the last output word
  logic   unsent_out_q;
  logic   any_out_q;
  logic   pairs_ordered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_dec_q     <= '0;
      since_q       <= '1;
      unsent_seen_q <= 1'b0;
      unsent_out_q  <= 1'b0;
      any_out_q     <= 1'b0;
    end else begin
      if (send_q) begin
        out_dec_q <= decide_dec_q;
      end
      if (adc_valid_o) begin
        since_q <= since_t'(1);
      end else if (since_q != '1) begin
        since_q <= since_q + since_t'(1);
      end
      unsent_out_q  <= decide_unsent_q;
      unsent_seen_q <= (unsent_seen_q && !adc_valid_o) || unsent_out_q || drop_o;
      any_out_q     <= any_out_q || adc_valid_o;
    end
  end

  always_comb begin
    pairs_ordered = 1'b1;
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      for (int unsigned lane = 0; lane < Lanes; lane += 2) begin
        if (adc_word_o[ch][lane] > adc_word_o[ch][lane+1]) pairs_ordered = 1'b0;
      end
    end
  end

  `CTDC_ASSERT(OneWordPerInterval_A, adc_valid_o |-> 32'(since_q) >= (32'd1 << out_dec_q.k))
  `CTDC_ASSERT(
      JumpAfterUnsent_A,
      adc_valid_o && any_out_q && unsent_seen_q && out_dec_q.k != '0 |-> adc_cycle_o != $past
      (adc_cycle_o) + cyc_t'(1))
  `CTDC_ASSERT(PeakPairsOrdered_A, adc_valid_o && out_dec_q.mode == DecPeak |-> pairs_ordered)

  // Each mode at each class of k: one lane, in-word, the hand-over at 4, 5 and 6, across words
  // and the largest D.
  for (genvar mode = 0; mode < 3; mode++) begin : gen_mode_cover
    localparam dec_mode_e Mode = dec_mode_e'(mode);
    logic sent;
    k_t   k;

    assign sent = adc_valid_o && out_dec_q.mode == Mode;
    assign k    = out_dec_q.k;

    if (Mode != DecPeak) begin : gen_unit
      `CTDC_COVER(UnitD_C, sent && k == '0)
    end
    `CTDC_COVER(InWord_C, sent && k >= k_t'(1) && k <= k_t'(3))
    `CTDC_COVER(HandOver4_C, sent && k == k_t'(4))
    `CTDC_COVER(HandOver5_C, sent && k == k_t'(5))
    `CTDC_COVER(HandOver6_C, sent && k == k_t'(6))
    `CTDC_COVER(Across_C, sent && k >= k_t'(7) && k < k_t'(KMax))
    `CTDC_COVER(LargestD_C, sent && k == k_t'(KMax))
  end
`endif

  `CTDC_COVER(Drop_C, drop)
  `CTDC_COVER(DropAcrossWrap_C, drop && compare_number_q[HalfW-1:0] == '0)
  `CTDC_COVER(SendAfterUnsent_C, send && unsent_q && sent_q && compare_ctrl_q.dec.k != '0)

endmodule
