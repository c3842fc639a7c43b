// Conversion of trigger-position lanes and engine records to the decimated time base.
module ctdc_dec_ts
  import ctdc_pkg::CycW;
  import ctdc_pkg::FracW;
  import ctdc_pkg::TsW;
  import ctdc_pkg::cyc_t;
  import ctdc_pkg::frac_t;
  import ctdc_pkg::ts_t;
  import ctdc_pkg::ch_t;
  import ctdc_pkg::ver_t;
  import ctdc_pkg::tp_lane_t;
  import ctdc_trig_pkg::trig_rec_t;
  import ctdc_trig_pkg::mode_e;
  import ctdc_trig_pkg::width_t;
  import ctdc_trig_pkg::seq_t;
  import ctdc_dec_pkg::*;
#(
    parameter int unsigned NumTdc = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input tp_lane_t  [NumTdc-1:0] tp_i,
    input trig_rec_t              trig_i,

    input logic enable_i,
    input dec_t dec_i,
    input ext_t ext_i,

    output tp_lane_t  [            NumTdc-1:0] tp_o,
    output trig_rec_t                          trig_o,
    output logic      [$clog2(MaxTdc + 2)-1:0] trigs_o
);

  `include "ctdc_assert.svh"

  // STAGES
  // Cycles after presentation. E of the words up to the presentation cycle is on ext_i in cycle
  // StExt, and the converted timestamp is held in cycle StConv.
  localparam int unsigned StIn = 1;
  localparam int unsigned StExt = ExtLag;
  localparam int unsigned StConv = 7;
  localparam int unsigned StLast = TrigLatency - 1;  // last stage before the output register

  localparam int unsigned NumConv = NumTdc + 1;  // TDC lanes, then the engine record
  localparam int unsigned RecLane = NumTdc;
  localparam int unsigned HalfW = CycW / 2;  // cycle compared and decremented in halves
  localparam int unsigned OffsetLsb = PhaseW - 1;  // B is (D - 1) half samples
  localparam int unsigned WideW = EpochW + TsW;  // T, 88 bits
  localparam int unsigned TrigsW = $clog2(MaxTdc + 2);

  if (StExt != 4 || StLast < StConv) begin : gen_bad_stages
    $error("the conversion reads E in cycle 4 and needs TrigLatency of at least 8");
  end

  if (NumTdc > MaxTdc) begin : gen_bad_tdc
    $error("NumTdc exceeds MaxTdc");
  end

  typedef logic [HalfW-1:0] half_t;
  typedef logic [WideW-1:0] wide_t;
  typedef logic [NumConv-1:0] conv_mask_t;

  // Fields carried unchanged
  typedef struct packed {
    logic ovf;
    ch_t  ch;
    ver_t ver;
  } tdc_side_t;

  typedef struct packed {
    mode_e  mode;
    logic   negative;
    logic   forced;
    width_t width;
    seq_t   seq;
  } rec_side_t;

  // Setting of the lanes in one stage
  typedef struct packed {
    logic peak;
    k_t   shift;   // k, or k + 1 in peak detect
    ts_t  offset;  // B
  } conv_set_t;

  // Boxcar subtraction after the fraction
  typedef struct packed {
    logic  borrow;
    cyc_t  cycle;
    frac_t frac;
  } sub_frac_t;

  // Boxcar subtraction after the low half of the cycle
  typedef struct packed {
    logic  borrow;
    half_t high;
    half_t low;
    frac_t frac;
  } sub_low_t;

  // Nearest rule after the low half of the compare
  typedef struct packed {
    logic borrow;
    ts_t  a;
  } cmp_low_t;

  // Epoch step chosen by the nearest rule
  typedef struct packed {
    logic up;
    logic down;
    ts_t  a;
  } epoch_step_t;

  // Extended time after the low half of the compare
  typedef struct packed {
    logic   seen;
    epoch_t epoch;
    half_t  high;
  } ext_high_t;

  // Epoch candidates {count - 1, count, count + 1}, all 0 before the first word
  typedef struct packed {
    epoch_t prev;
    epoch_t same;
    epoch_t next;
  } epoch_set_t;

  // INPUT REGISTER
  conv_mask_t               in_valid_q;
  ts_t        [NumConv-1:0] in_ts_q;
  tdc_side_t  [ NumTdc-1:0] in_tdc_side_q;
  rec_side_t                in_rec_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NumTdc; l++) begin
        in_valid_q[l] <= tp_i[l].valid;
      end
      in_valid_q[RecLane] <= trig_i.valid;
    end
  end

  // The payload is used only under the reset valid bits.
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumTdc; l++) begin
      in_ts_q[l]           <= tp_i[l].ts;
      in_tdc_side_q[l].ovf <= tp_i[l].ovf;
      in_tdc_side_q[l].ch  <= tp_i[l].ch;
      in_tdc_side_q[l].ver <= tp_i[l].ver;
    end
    in_ts_q[RecLane]       <= trig_i.ts;
    in_rec_side_q.mode     <= trig_i.mode;
    in_rec_side_q.negative <= trig_i.negative;
    in_rec_side_q.forced   <= trig_i.forced;
    in_rec_side_q.width    <= trig_i.width;
    in_rec_side_q.seq      <= trig_i.seq;
  end

  // TAKE AND SETTING
  conv_mask_t            taken;
  logic       [KMax-1:0] box_mask;  // D - 1 in boxcar, else 0
  conv_set_t             in_set;

  assign taken = enable_i ? in_valid_q : '0;

  for (genvar b = 0; b < KMax; b++) begin : gen_box_mask
    assign box_mask[b] = dec_i.mode == DecBoxcar && dec_i.k > k_t'(b);
  end

  assign in_set.peak   = dec_i.mode == DecPeak;
  assign in_set.shift  = dec_i.k + k_t'(dec_i.mode == DecPeak);
  assign in_set.offset = ts_t'(box_mask) << OffsetLsb;

  // CARRIED FIELDS
  // Taken bits and unchanged fields from the first stage to the output register.
  conv_mask_t              taken_q   [  StLast:StIn+1];
  tdc_side_t  [NumTdc-1:0] tdc_side_q[  StLast:StIn+1];
  rec_side_t               rec_side_q[  StLast:StIn+1];
  conv_set_t               set_q     [StConv-1:StIn+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = StIn + 1; s <= StLast; s++) begin
        taken_q[s] <= '0;
      end
    end else begin
      taken_q[StIn+1] <= taken;
      for (int unsigned s = StIn + 2; s <= StLast; s++) begin
        taken_q[s] <= taken_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tdc_side_q[StIn+1] <= in_tdc_side_q;
    rec_side_q[StIn+1] <= in_rec_side_q;
    for (int unsigned s = StIn + 2; s <= StLast; s++) begin
      tdc_side_q[s] <= tdc_side_q[s-1];
      rec_side_q[s] <= rec_side_q[s-1];
    end
    set_q[StIn+1] <= in_set;
    for (int unsigned s = StIn + 2; s < StConv; s++) begin
      set_q[s] <= set_q[s-1];
    end
  end

  // BOXCAR OFFSET
  // a = ts - B in three subtractions of at most 24 bits, while E of the lane's cycle is not yet
  // on ext_i.
  sub_frac_t [NumConv-1:0] sub_frac_d, sub_frac_q;
  sub_low_t [NumConv-1:0] sub_low_d, sub_low_q;
  ts_t [NumConv-1:0] a_d, a_q;

  for (genvar l = 0; l < NumConv; l++) begin : gen_offset
    assign sub_frac_d[l].cycle = in_ts_q[l][FracW+:CycW];
    assign {sub_frac_d[l].borrow, sub_frac_d[l].frac} = {1'b0, in_ts_q[l][FracW-1:0]}
        - {1'b0, in_set.offset[FracW-1:0]};

    assign sub_low_d[l].frac = sub_frac_q[l].frac;
    assign sub_low_d[l].high = sub_frac_q[l].cycle[HalfW+:HalfW];
    assign {sub_low_d[l].borrow, sub_low_d[l].low} = {1'b0, sub_frac_q[l].cycle[HalfW-1:0]}
        - {1'b0, set_q[StIn+1].offset[FracW+:HalfW]} - (HalfW + 1)'(sub_frac_q[l].borrow);

    assign a_d[l] = {
      sub_low_q[l].high - set_q[StIn+2].offset[FracW+HalfW+:HalfW] - HalfW'(sub_low_q[l].borrow),
      sub_low_q[l].low,
      sub_low_q[l].frac
    };
  end

  always_ff @(posedge clk_i) begin
    sub_frac_q <= sub_frac_d;
    sub_low_q  <= sub_low_d;
    a_q        <= a_d;
  end

  // EXTENDED CYCLE
  // The 48-bit compare of a.cycle with the cycle of E is split in halves. Its borrow says
  // x < c_last and bit 47 of the difference says delta >= 2^47.
  cmp_low_t [NumConv-1:0] cmp_low_d, cmp_low_q;
  epoch_step_t [NumConv-1:0] step_d, step_q;
  ext_high_t ext_high_d, ext_high_q;
  epoch_set_t epoch_set_d, epoch_set_q;

  assign ext_high_d.seen  = ext_i.seen;
  assign ext_high_d.epoch = ext_i.epoch;
  assign ext_high_d.high  = ext_i.cycle[HalfW+:HalfW];

  for (genvar l = 0; l < NumConv; l++) begin : gen_compare
    logic  behind;  // x < c_last
    half_t delta_high;

    assign cmp_low_d[l].a = a_q[l];
    assign cmp_low_d[l].borrow = a_q[l][FracW+:HalfW] < ext_i.cycle[HalfW-1:0];

    assign {behind, delta_high} = {1'b0, cmp_low_q[l].a[FracW+HalfW+:HalfW]}
        - {1'b0, ext_high_q.high} - (HalfW + 1)'(cmp_low_q[l].borrow);

    assign step_d[l].a = cmp_low_q[l].a;
    assign step_d[l].up = ext_high_q.seen && !delta_high[HalfW-1] && behind;
    assign step_d[l].down = ext_high_q.seen && delta_high[HalfW-1] && !behind;
  end

  assign epoch_set_d.same = ext_high_q.seen ? ext_high_q.epoch : '0;
  assign epoch_set_d.next = ext_high_q.epoch + epoch_t'(1);
  assign epoch_set_d.prev = ext_high_q.epoch - epoch_t'(1);

  always_ff @(posedge clk_i) begin
    cmp_low_q   <= cmp_low_d;
    ext_high_q  <= ext_high_d;
    step_q      <= step_d;
    epoch_set_q <= epoch_set_d;
  end

  // SHIFT BY K
  // T = {X, a.frac} counts input samples with 19 bits of phase. Peak detect shifts by k + 1 and
  // puts the phase within the pair below a zero bit.
  epoch_t [NumConv-1:0] epoch;
  wide_t  [NumConv-1:0] wide;
  wide_t  [NumConv-1:0] shifted;
  wide_t  [NumConv-1:0] formatted;
  ts_t    [NumConv-1:0] conv_d;
  ts_t    [NumConv-1:0] conv_q   [StLast:StConv];

  for (genvar l = 0; l < NumConv; l++) begin : gen_shift
    always_comb begin
      if (step_q[l].up) begin
        epoch[l] = epoch_set_q.next;
      end else if (step_q[l].down) begin
        epoch[l] = epoch_set_q.prev;
      end else begin
        epoch[l] = epoch_set_q.same;
      end
    end

    assign wide[l] = {epoch[l], step_q[l].a};
    assign shifted[l] = wide[l] >> set_q[StConv-1].shift;
    assign formatted[l] = set_q[StConv-1].peak
        ? {shifted[l][WideW-2:PhaseW], 1'b0, shifted[l][PhaseW-1:0]} : shifted[l];
    assign conv_d[l] = formatted[l][TsW-1:0];
  end

  always_ff @(posedge clk_i) begin
    conv_q[StConv] <= conv_d;
    for (int unsigned s = StConv + 1; s <= StLast; s++) begin
      conv_q[s] <= conv_q[s-1];
    end
  end

  // OUTPUT REGISTER
  // Lanes not taken leave with every field 0.
  tp_lane_t [NumTdc-1:0] tp_d, tp_q;
  trig_rec_t trig_d, trig_q;
  logic [TrigsW-1:0] trigs_d, trigs_q;

  always_comb begin
    tp_d = '0;
    for (int unsigned l = 0; l < NumTdc; l++) begin
      if (taken_q[StLast][l]) begin
        tp_d[l].valid = 1'b1;
        tp_d[l].ovf   = tdc_side_q[StLast][l].ovf;
        tp_d[l].ch    = tdc_side_q[StLast][l].ch;
        tp_d[l].ver   = tdc_side_q[StLast][l].ver;
        tp_d[l].ts    = conv_q[StLast][l];
      end
    end

    trig_d = '0;
    if (taken_q[StLast][RecLane]) begin
      trig_d.valid    = 1'b1;
      trig_d.ts       = conv_q[StLast][RecLane];
      trig_d.mode     = rec_side_q[StLast].mode;
      trig_d.negative = rec_side_q[StLast].negative;
      trig_d.forced   = rec_side_q[StLast].forced;
      trig_d.width    = rec_side_q[StLast].width;
      trig_d.seq      = rec_side_q[StLast].seq;
    end

    trigs_d = '0;
    for (int unsigned l = 0; l < NumConv; l++) begin
      trigs_d = trigs_d + TrigsW'(taken_q[StLast][l]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tp_q   <= '0;
      trig_q <= '0;
      trigs_q    <= '0;
    end else begin
      tp_q   <= tp_d;
      trig_q <= trig_d;
      trigs_q    <= trigs_d;
    end
  end

  assign tp_o    = tp_q;
  assign trig_o  = trig_q;
  assign trigs_o = trigs_q;

  // ASSERTIONS
`ifdef CTDC_ASSERTIONS_ON
  localparam logic [ExtW-1:0] HalfRange = ExtW'(1) << (CycW - 1);
  localparam int unsigned FillW = $clog2(TrigLatency + 1);

  // The checks against earlier inputs wait until the pipeline holds only cycles after reset.
  logic       [FillW-1:0] fill_q;
  logic                   primed;
  conv_mask_t             out_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (!primed) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign primed = fill_q == FillW'(TrigLatency);

  for (genvar l = 0; l < NumTdc; l++) begin : gen_tdc_checks
    assign out_valid[l] = tp_o[l].valid;

    `CTDC_ASSERT(TdcValidFromInput_A, primed && tp_o[l].valid |-> $past(tp_i[l].valid, TrigLatency))
    `CTDC_ASSERT(TdcFieldsKept_A,
                 primed && tp_o[l].valid |-> {tp_o[l].ovf, tp_o[l].ch, tp_o[l].ver} == $past(
                     {tp_i[l].ovf, tp_i[l].ch, tp_i[l].ver}, TrigLatency
                 ))
    `CTDC_ASSERT(TdcIdleZero_A, !tp_o[l].valid |-> tp_o[l] == '0)
  end

  assign out_valid[RecLane] = trig_o.valid;

  `CTDC_ASSERT(FixedLatency_A, primed |-> out_valid == $past(taken, TrigLatency - StIn))
  `CTDC_ASSERT(RecValidFromInput_A, primed && trig_o.valid |-> $past(trig_i.valid, TrigLatency))
  `CTDC_ASSERT(
      RecFieldsKept_A,
      primed && trig_o.valid |-> {trig_o.mode, trig_o.negative, trig_o.forced, trig_o.width, trig_o.seq} == $past
      ({trig_i.mode, trig_i.negative, trig_i.forced, trig_i.width, trig_i.seq}, TrigLatency))
  `CTDC_ASSERT(RecIdleZero_A, !trig_o.valid |-> trig_o == '0)
  `CTDC_ASSERT(TrigCount_A, trigs_o == TrigsW'(unsigned'($countones(out_valid))))

  // The extended cycle lies within 2^47 cycles of the E it was compared with.
  ext_t ext_cmp_q;  // E of the lanes in the compare stage
  ext_t ext_shift_q;  // E of the lanes in the shift stage

  always_ff @(posedge clk_i) begin
    ext_cmp_q   <= ext_i;
    ext_shift_q <= ext_cmp_q;
  end

  for (genvar l = 0; l < NumConv; l++) begin : gen_nearest_checks
    logic [ExtW-1:0] distance;

    assign distance = {epoch[l], step_q[l].a[FracW+:CycW]} - {ext_shift_q.epoch, ext_shift_q.cycle}
        + HalfRange;

    `CTDC_ASSERT(NearestEpoch_A,
                 taken_q[StConv-1][l] && ext_shift_q.seen |-> distance < (HalfRange << 1))
    `CTDC_ASSERT(FirstEpochZero_A, taken_q[StConv-1][l] && !ext_shift_q.seen |-> epoch[l] == '0)
    `CTDC_ASSERT(OneStep_A, !(step_q[l].up && step_q[l].down))
  end

  // Two lanes of one cycle keep their order on the extended time base.
  for (genvar i = 0; i < NumConv; i++) begin : gen_order_checks
    for (genvar j = i + 1; j < NumConv; j++) begin : gen_pair
      `CTDC_ASSERT(OrderKept_A,
                   taken_q[StConv-1][i] && taken_q[StConv-1][j] |->
                   (wide[i] <= wide[j] ? formatted[i] <= formatted[j]
                                       : formatted[j] <= formatted[i]))
    end
  end

  `CTDC_COVER(
      BoxcarFracBorrow_C,
      taken_q[StIn+1] != '0 && set_q[StIn+1].offset != '0 && (sub_frac_q[0].borrow || sub_frac_q[RecLane].borrow))
  `CTDC_COVER(BoxcarCycleBorrow_C,
              taken_q[StIn+2][0] && set_q[StIn+2].offset != '0 && sub_low_q[0].borrow)
  `CTDC_COVER(EpochUp_C, taken_q[StConv-1][0] && step_q[0].up)
  `CTDC_COVER(EpochDown_C, taken_q[StConv-1][0] && step_q[0].down)
  `CTDC_COVER(RecordEpochUp_C, taken_q[StConv-1][RecLane] && step_q[RecLane].up)
  `CTDC_COVER(
      PeakWidest_C,
      taken_q[StConv-1] != '0 && set_q[StConv-1].peak && set_q[StConv-1].shift == k_t'(KMax + 1))
  `CTDC_COVER(AllLanes_C, trigs_o == TrigsW'(NumConv))
  `CTDC_COVER(Refused_C, in_valid_q != '0 && !enable_i)
`endif

  `CTDC_ASSERT_KNOWN(OutKnown_A, {tp_o, trig_o, trigs_o})

endmodule
