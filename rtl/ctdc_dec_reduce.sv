// Decimator reduction: in-word tree, accumulation across words and boxcar rounding per channel.
module ctdc_dec_reduce
  import ctdc_trig_pkg::word_t;
  import ctdc_trig_pkg::sample_t;
  import ctdc_trig_pkg::Lanes;
  import ctdc_trig_pkg::SampleW;
  import ctdc_dec_pkg::*;
#(
    parameter int unsigned NumCh = 4
) (
    input logic clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // WORDS
    input logic              word_valid_i,
    input dec_t              word_dec_i,
    input logic  [ KMax-1:0] word_pos_i,
    input word_t [NumCh-1:0] word_i,

    // SAMPLES
    // Value v of a word sits in entry v << min(k, 5), or v << min(k, 4) in peak detect.
    output logic              result_valid_o,
    output word_t [NumCh-1:0] result_o
);

  `include "ctdc_assert.svh"

  localparam int unsigned Groups8 = Lanes / 8;  // entries that hold a sum of eight lanes
  localparam int unsigned PeakEntry = Lanes / 2;  // maximum of a whole word in peak detect

  typedef logic [KMax-1:0] pos_t;
  typedef logic [SampleW:0] sum1_t;  // two lanes
  typedef logic [SampleW+1:0] sum2_t;  // four lanes
  typedef logic [SampleW+2:0] sum3_t;  // eight lanes
  typedef logic [SampleW+3:0] sum4_t;  // sixteen lanes
  typedef logic [SampleW+2:SampleW] top_t;  // bits of an eight-lane sum above the sample

  // Setting and position of a word in the reduction
  typedef struct packed {
    logic      valid;
    dec_mode_e mode;
    k_t        k;
    logic      across;       // one sample takes more than one word
    logic      group_first;
    logic      group_last;
  } ctrl_t;

  // Compared in two halves, which maps to fewer cells than one 8-bit compare
  function automatic logic below(sample_t left, sample_t right);
    localparam int unsigned HalfW = SampleW / 2;
    logic high_below;
    logic high_equal;
    logic low_below;
    high_below = left[SampleW-1:HalfW] < right[SampleW-1:HalfW];
    high_equal = left[SampleW-1:HalfW] == right[SampleW-1:HalfW];
    low_below  = left[HalfW-1:0] < right[HalfW-1:0];
    return high_below || (high_equal && low_below);
  endfunction

  function automatic sample_t smaller(sample_t left, sample_t right);
    return below(right, left) ? right : left;
  endfunction

  function automatic sample_t larger(sample_t left, sample_t right);
    return below(left, right) ? right : left;
  endfunction

  // CONTROL AT THE INPUT
  ctrl_t ctrl_in;
  pos_t  group_mask;
  logic  peak;

  assign peak = word_dec_i.mode == DecPeak;

  always_comb begin
    ctrl_in.valid = word_valid_i;
    ctrl_in.mode = word_dec_i.mode;
    ctrl_in.k = word_dec_i.k;
    ctrl_in.across = word_dec_i.k >= k_t'(peak ? WordLog2 - 1 : WordLog2);
    // Words per group are 2^(k - 5), or 2^(k - 4) in peak detect.
    group_mask = pos_t'((32'd1 << (word_dec_i.k - k_t'(peak ? WordLog2 - 1 : WordLog2))) - 32'd1);
    ctrl_in.group_first = (word_pos_i & group_mask) == '0;
    ctrl_in.group_last = (word_pos_i & group_mask) == group_mask;
  end

  // TREE, LEVELS 1 TO 3
  // While a sample fits in a word, every level-1 sum carries an extra 1, so a level-l sum exceeds
  // its lanes by 2^(l-1) and its rounded mean is a bit select. The 1 comes in through a low bit
  // on both operands, so the add stays one add. Across words the sums are exact and the
  // accumulator adds D/2 instead. The entries between the values are never read.
  logic                             box_a;
  logic                             carry_in;
  sample_t [NumCh-1:0][  Lanes-1:0] tree_a_d;
  top_t    [NumCh-1:0][Groups8-1:0] tree_a_top_d;
  ctrl_t                            tree_a_ctrl_q;
  sample_t [NumCh-1:0][  Lanes-1:0] tree_a_q;
  top_t    [NumCh-1:0][Groups8-1:0] tree_a_top_q;

  assign box_a    = word_dec_i.mode == DecBoxcar && word_dec_i.k != '0;
  assign carry_in = !ctrl_in.across;

  always_comb begin
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      sum1_t   [Lanes/2-1:0] sum1;
      sum2_t   [Lanes/4-1:0] sum2;
      sum3_t   [Lanes/8-1:0] sum3;
      sample_t [Lanes/2-1:0] low1;
      sample_t [Lanes/2-1:0] high1;
      sample_t [Lanes/4-1:0] low2;
      sample_t [Lanes/4-1:0] high2;
      sample_t [Lanes/8-1:0] low3;
      sample_t [Lanes/8-1:0] high3;

      for (int unsigned pair = 0; pair < Lanes / 2; pair++) begin
        sum1[pair] = sum1_t'((sum2_t'({word_i[ch][2*pair], carry_in}) +
            sum2_t'({word_i[ch][2*pair+1], carry_in})) >> 1);
        low1[pair] = smaller(word_i[ch][2*pair], word_i[ch][2*pair+1]);
        high1[pair] = larger(word_i[ch][2*pair], word_i[ch][2*pair+1]);
      end
      for (int unsigned quad = 0; quad < Lanes / 4; quad++) begin
        sum2[quad]  = sum2_t'(sum1[2*quad]) + sum2_t'(sum1[2*quad+1]);
        low2[quad]  = smaller(low1[2*quad], low1[2*quad+1]);
        high2[quad] = larger(high1[2*quad], high1[2*quad+1]);
      end
      for (int unsigned oct = 0; oct < Lanes / 8; oct++) begin
        sum3[oct]  = sum3_t'(sum2[2*oct]) + sum3_t'(sum2[2*oct+1]);
        low3[oct]  = smaller(low2[2*oct], low2[2*oct+1]);
        high3[oct] = larger(high2[2*oct], high2[2*oct+1]);
      end

      // Odd entries only ever hold their own lane.
      tree_a_d[ch] = word_i[ch];
      tree_a_top_d[ch] = '0;
      for (int unsigned entry = 2; entry < Lanes; entry += 4) begin
        if (box_a) begin
          tree_a_d[ch][entry] = sample_t'(sum1[entry/2] >> 1);
        end else if (peak) begin
          tree_a_d[ch][entry] = high2[entry/4];
        end
      end
      for (int unsigned entry = 4; entry < Lanes; entry += 8) begin
        if (box_a) begin
          tree_a_d[ch][entry] = word_dec_i.k == k_t'(1) ? sample_t'(sum1[entry/2] >> 1) :
              sample_t'(sum2[entry/4] >> 2);
        end else if (peak) begin
          tree_a_d[ch][entry] = word_dec_i.k == k_t'(1) ? low2[entry/4] : high3[entry/8];
        end
      end
      for (int unsigned oct = 0; oct < Groups8; oct++) begin
        if (box_a) begin
          if (word_dec_i.k == k_t'(1)) begin
            tree_a_d[ch][8*oct] = sample_t'(sum1[4*oct] >> 1);
          end else if (word_dec_i.k == k_t'(2)) begin
            tree_a_d[ch][8*oct] = sample_t'(sum2[2*oct] >> 2);
          end else begin
            {tree_a_top_d[ch][oct], tree_a_d[ch][8*oct]} = sum3[oct];
          end
        end else if (peak) begin
          tree_a_d[ch][8*oct] = word_dec_i.k == k_t'(1) ? low2[2*oct] : low3[oct];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_a_ctrl_q <= '0;
    end else begin
      tree_a_ctrl_q <= ctrl_in;
    end
  end

  always_ff @(posedge clk_i) begin
    tree_a_q     <= tree_a_d;
    tree_a_top_q <= tree_a_top_d;
  end

  // TREE, LEVELS 4 AND 5
  // Only entries 0, 8, 16 and 24 change. Entry 0 keeps the whole 13-bit sum for the accumulator.
  logic                           box_b;
  logic                           peak_b;
  sample_t [NumCh-1:0][Lanes-1:0] tree_b_d;
  sum_t    [NumCh-1:0]            tree_b_sum_d;
  ctrl_t                          tree_b_ctrl_q;
  sample_t [NumCh-1:0][Lanes-1:0] tree_b_q;
  sum_t    [NumCh-1:0]            tree_b_sum_q;  // entry 0 with its upper bits

  assign box_b  = tree_a_ctrl_q.mode == DecBoxcar && tree_a_ctrl_q.k >= k_t'(3);
  assign peak_b = tree_a_ctrl_q.mode == DecPeak && tree_a_ctrl_q.k >= k_t'(3);

  always_comb begin
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      sum3_t   [Groups8-1:0] sum3;
      sum4_t   [        1:0] sum4;
      sum_t                  sum5;
      sample_t [        1:0] low4;
      sample_t [        1:0] high4;
      sample_t               low5;
      sample_t               high5;

      for (int unsigned oct = 0; oct < Groups8; oct++) begin
        sum3[oct] = {tree_a_top_q[ch][oct], tree_a_q[ch][8*oct]};
      end
      for (int unsigned half = 0; half < 2; half++) begin
        sum4[half]  = sum4_t'(sum3[2*half]) + sum4_t'(sum3[2*half+1]);
        low4[half]  = smaller(tree_a_q[ch][16*half], tree_a_q[ch][16*half+8]);
        high4[half] = larger(tree_a_q[ch][16*half+4], tree_a_q[ch][16*half+12]);
      end
      sum5 = sum_t'(sum4[0]) + sum_t'(sum4[1]);
      low5 = smaller(low4[0], low4[1]);
      high5 = larger(high4[0], high4[1]);

      tree_b_d[ch] = tree_a_q[ch];
      tree_b_sum_d[ch] = sum_t'(tree_a_q[ch][0]);
      for (int unsigned half = 0; half < 2; half++) begin
        if (box_b) begin
          tree_b_d[ch][16*half+8] = sample_t'(sum3[2*half+1] >> 3);
        end else if (peak_b) begin
          tree_b_d[ch][16*half+8] = high4[half];
        end
      end
      if (box_b) begin
        if (tree_a_ctrl_q.k == k_t'(3)) begin
          tree_b_d[ch][PeakEntry] = sample_t'(sum3[2] >> 3);
          tree_b_sum_d[ch]        = sum_t'(sample_t'(sum3[0] >> 3));
        end else if (tree_a_ctrl_q.k == k_t'(4)) begin
          tree_b_d[ch][PeakEntry] = sample_t'(sum4[1] >> 4);
          tree_b_sum_d[ch]        = sum_t'(sample_t'(sum4[0] >> 4));
        end else begin
          tree_b_sum_d[ch] = sum5;
        end
      end else if (peak_b) begin
        if (tree_a_ctrl_q.k == k_t'(3)) begin
          tree_b_d[ch][PeakEntry] = low4[1];
          tree_b_sum_d[ch]        = sum_t'(low4[0]);
        end else begin
          tree_b_d[ch][PeakEntry] = high5;
          tree_b_sum_d[ch]        = sum_t'(low5);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_b_ctrl_q <= '0;
    end else begin
      tree_b_ctrl_q <= tree_a_ctrl_q;
    end
  end

  // Entry 0 lives in tree_b_sum_q.
  always_ff @(posedge clk_i) begin
    tree_b_q     <= tree_b_d;
    tree_b_sum_q <= tree_b_sum_d;
  end

  // ACCUMULATION
  // A boxcar group starts from D/2, so its sum is rounded by the bit select alone.
  ctrl_t               ctrl;
  acc_t                bias;
  acc_t    [NumCh-1:0] acc_low_q;  // sum, minimum or first sample so far
  sample_t [NumCh-1:0] acc_high_q;  // maximum so far in peak detect
  acc_t    [NumCh-1:0] acc_low_d;
  sample_t [NumCh-1:0] acc_high_d;
  word_t   [NumCh-1:0] result_d;
  word_t   [NumCh-1:0] result_q;
  logic                result_valid_q;

  assign ctrl = tree_b_ctrl_q;
  assign bias = acc_t'(1) << (ctrl.k - k_t'(1));

  always_comb begin
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      sample_t word_low;
      sample_t word_high;
      acc_t    sum;
      word_low       = sample_t'(tree_b_sum_q[ch]);
      word_high      = tree_b_q[ch][PeakEntry];
      sum            = (ctrl.group_first ? bias : acc_low_q[ch]) + acc_t'(tree_b_sum_q[ch]);
      acc_high_d[ch] = word_high;
      if (ctrl.mode == DecBoxcar) begin
        acc_low_d[ch] = sum;
      end else if (ctrl.mode == DecPeak) begin
        if (!ctrl.group_first && below(sample_t'(acc_low_q[ch]), word_low)) begin
          acc_low_d[ch] = acc_low_q[ch];
        end else begin
          acc_low_d[ch] = acc_t'(word_low);
        end
        if (!ctrl.group_first && below(word_high, acc_high_q[ch])) begin
          acc_high_d[ch] = acc_high_q[ch];
        end
      end else begin
        acc_low_d[ch] = ctrl.group_first ? acc_t'(word_low) : acc_low_q[ch];
      end

      result_d[ch]    = tree_b_q[ch];
      result_d[ch][0] = word_low;
      if (ctrl.across) begin
        result_d[ch][0] = ctrl.mode == DecBoxcar ? sample_t'(sum >> ctrl.k) :
            sample_t'(acc_low_d[ch]);
        result_d[ch][PeakEntry] = acc_high_d[ch];
      end
    end
  end

  // The accumulator is read only after a group's first word has loaded it.
  always_ff @(posedge clk_i) begin
    if (ctrl.valid && ctrl.across) begin
      acc_low_q  <= acc_low_d;
      acc_high_q <= acc_high_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= ctrl.valid && (!ctrl.across || ctrl.group_last);
    end
  end

  always_ff @(posedge clk_i) begin
    result_q <= result_d;
  end

  assign result_valid_o = result_valid_q;
  assign result_o       = result_q;

  // ASSERTIONS
  `CTDC_ASSERT_KNOWN(ResultValidKnown_A, result_valid_o)
  `CTDC_ASSERT(ResultKnownWhenValid_A, result_valid_o |-> !$isunknown(result_o))

`ifdef CTDC_ASSERTIONS_ON
  // Every boxcar sample lies between the smallest and largest of its D input samples. The bounds
  // are formed from the input word beside the tree and follow it through the stages. Beyond one
  // word only groups that saw every position from their first word under one setting are checked,
  // because the others belong to intervals that are never sent.
  word_t     [NumCh-1:0] bound_low_d;
  word_t     [NumCh-1:0] bound_high_d;
  word_t     [NumCh-1:0] bound_low_a_q;
  word_t     [NumCh-1:0] bound_high_a_q;
  word_t     [NumCh-1:0] bound_low_b_q;
  word_t     [NumCh-1:0] bound_high_b_q;
  word_t     [NumCh-1:0] bound_low_q;
  word_t     [NumCh-1:0] bound_high_q;
  sample_t   [NumCh-1:0] span_low_q;
  sample_t   [NumCh-1:0] span_high_q;
  logic                  boxcar_q;
  k_t                    bound_k_q;
  logic                  across_q;
  logic                  bounds_ok;
  pos_t                  bound_pos_a_q;
  pos_t                  bound_pos_b_q;
  logic                  group_whole;
  logic                  group_whole_q;
  pos_t                  group_pos_q;
  k_t                    group_k_q;
  dec_mode_e             group_mode_q;
  logic                  whole_q;

  assign group_whole = ctrl.group_first || (group_whole_q && ctrl.k == group_k_q &&
      ctrl.mode == group_mode_q && bound_pos_b_q == group_pos_q + pos_t'(1));

  always_comb begin
    int unsigned span;
    span = ctrl_in.k >= k_t'(WordLog2) ? Lanes : 1 << ctrl_in.k;
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      for (int unsigned entry = 0; entry < Lanes; entry++) begin
        bound_low_d[ch][entry]  = word_i[ch][entry];
        bound_high_d[ch][entry] = word_i[ch][entry];
        if (entry % span == 0) begin
          for (int unsigned lane = entry; lane < entry + span; lane++) begin
            if (word_i[ch][lane] < bound_low_d[ch][entry]) begin
              bound_low_d[ch][entry] = word_i[ch][lane];
            end
            if (word_i[ch][lane] > bound_high_d[ch][entry]) begin
              bound_high_d[ch][entry] = word_i[ch][lane];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    bound_low_a_q  <= bound_low_d;
    bound_high_a_q <= bound_high_d;
    bound_low_b_q  <= bound_low_a_q;
    bound_high_b_q <= bound_high_a_q;
    bound_low_q    <= bound_low_b_q;
    bound_high_q   <= bound_high_b_q;
    boxcar_q       <= ctrl.mode == DecBoxcar;
    bound_k_q      <= ctrl.k;
    across_q       <= ctrl.across;
    bound_pos_a_q  <= word_pos_i;
    bound_pos_b_q  <= bound_pos_a_q;
    whole_q        <= !ctrl.across || group_whole;
    if (ctrl.valid && ctrl.across) begin
      group_pos_q  <= bound_pos_b_q;
      group_k_q    <= ctrl.k;
      group_mode_q <= ctrl.mode;
    end
    if (ctrl.valid && ctrl.across) begin
      for (int unsigned ch = 0; ch < NumCh; ch++) begin
        if (ctrl.group_first || bound_low_b_q[ch][0] < span_low_q[ch]) begin
          span_low_q[ch] <= bound_low_b_q[ch][0];
        end
        if (ctrl.group_first || bound_high_b_q[ch][0] > span_high_q[ch]) begin
          span_high_q[ch] <= bound_high_b_q[ch][0];
        end
      end
    end
    if (ctrl.valid && ctrl.across) begin
      for (int unsigned ch = 0; ch < NumCh; ch++) begin
        bound_low_q[ch][0]  <= ctrl.group_first || bound_low_b_q[ch][0] < span_low_q[ch] ?
            bound_low_b_q[ch][0] : span_low_q[ch];
        bound_high_q[ch][0] <= ctrl.group_first || bound_high_b_q[ch][0] > span_high_q[ch] ?
            bound_high_b_q[ch][0] : span_high_q[ch];
      end
    end
  end

  // A reset clears the accumulator, so a group is whole again only from its next first word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_whole_q <= 1'b0;
    end else if (ctrl.valid && ctrl.across) begin
      group_whole_q <= group_whole;
    end
  end

  always_comb begin
    int unsigned span;
    span = across_q ? Lanes : 1 << bound_k_q;
    bounds_ok = 1'b1;
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      for (int unsigned entry = 0; entry < Lanes; entry += span) begin
        if (result_q[ch][entry] < bound_low_q[ch][entry] ||
            result_q[ch][entry] > bound_high_q[ch][entry]) begin
          bounds_ok = 1'b0;
        end
      end
    end
  end

  `CTDC_ASSERT(BoxcarWithinBounds_A,
               result_valid_o && boxcar_q && whole_q && bound_k_q <= k_t'(KMax) |-> bounds_ok)
`endif

  `CTDC_COVER(InWordPeak_C, ctrl.valid && ctrl.mode == DecPeak && !ctrl.across)
  `CTDC_COVER(
      AcrossPeak_C,
      ctrl.valid && ctrl.mode == DecPeak && ctrl.across && ctrl.group_last && !ctrl.group_first)
  `CTDC_COVER(
      AcrossBoxcar_C,
      ctrl.valid && ctrl.mode == DecBoxcar && ctrl.across && ctrl.group_last && !ctrl.group_first)
  `CTDC_COVER(LargestSum_C,
              ctrl.valid && ctrl.mode == DecBoxcar && ctrl.k == k_t'(KMax) && ctrl.group_last)

endmodule
