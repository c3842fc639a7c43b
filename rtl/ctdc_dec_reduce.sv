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

  localparam int unsigned Levels = WordLog2;
  localparam int unsigned FirstLevels = 3;  // levels in the first tree stage
  localparam int unsigned PeakEntry = Lanes / 2;  // maximum of a whole word in peak detect

  typedef sum_t [Lanes-1:0] tree_t;
  typedef logic [KMax-1:0] pos_t;
  typedef logic [SampleW:0] top_t;  // an in-word sum shifted to 9 bits for rounding

  // Setting and position of a word in the reduction
  typedef struct packed {
    logic      valid;
    dec_mode_e mode;
    k_t        k;
    logic      across;       // one sample takes more than one word
    logic      group_first;
    logic      group_last;
  } ctrl_t;

  // Merges adjacent groups of 2^(level - 1) entries. A sum stays in the group's first entry. In
  // peak detect the minimum stays there and the maximum moves to the entry half a group on.
  function automatic tree_t merge_level(tree_t entry, int unsigned level, dec_mode_e mode);
    tree_t       merged;
    int unsigned span;
    int unsigned half;
    int unsigned quarter;
    sample_t     left;
    sample_t     right;
    sample_t     low;
    sample_t     high;
    merged  = entry;
    span    = 1 << level;
    half    = span >> 1;
    quarter = half >> 1;
    for (int unsigned base = 0; base < Lanes; base += span) begin
      if (mode == DecBoxcar) begin
        merged[base] = entry[base] + entry[base+half];
      end else if (mode == DecPeak && level == 1) begin
        left = sample_t'(entry[base]);
        right = sample_t'(entry[base+1]);
        low = right < left ? right : left;
        high = right < left ? left : right;
        merged[base] = sum_t'(low);
        merged[base+1] = sum_t'(high);
      end else if (mode == DecPeak) begin
        left              = sample_t'(entry[base]);
        right             = sample_t'(entry[base+half]);
        low               = right < left ? right : left;
        left              = sample_t'(entry[base+quarter]);
        right             = sample_t'(entry[base+half+quarter]);
        high              = right > left ? right : left;
        merged[base]      = sum_t'(low);
        merged[base+half] = sum_t'(high);
      end
    end
    return merged;
  endfunction

  // (sum + D/2) >> k for an in-word sum, as ((sum >> (k - 1)) + 1) >> 1 so the add is 9 bits
  function automatic sample_t round_word(sum_t sum, k_t k);
    logic [1:0] shift;
    top_t       top;
    shift = 2'(k - k_t'(1));
    top   = top_t'(sum >> shift);
    return sample_t'((top + top_t'(1)) >> 1);
  endfunction

  // Largest in-word k for which an entry holds a boxcar sum
  function automatic int unsigned in_word_level(int unsigned entry);
    int unsigned level;
    level = 0;
    for (int unsigned step = 1; step < WordLog2; step++) begin
      if (entry % (1 << step) == 0) level = step;
    end
    return level;
  endfunction

  // CONTROL AT THE INPUT
  ctrl_t            ctrl_in;
  logic  [Levels:1] combine;  // tree levels that merge their two halves
  pos_t             group_mask;
  logic             peak;

  assign peak = word_dec_i.mode == DecPeak;

  always_comb begin
    ctrl_in.valid = word_valid_i;
    ctrl_in.mode  = word_dec_i.mode;
    ctrl_in.k     = word_dec_i.k;
    for (int unsigned level = 1; level <= Levels; level++) begin
      combine[level] = (word_dec_i.mode == DecBoxcar && word_dec_i.k >= k_t'(level)) ||
          (peak && word_dec_i.k >= k_t'(level - 1));
    end
    ctrl_in.across = word_dec_i.k >= k_t'(peak ? WordLog2 - 1 : WordLog2);
    // Words per group are 2^(k - 5), or 2^(k - 4) in peak detect.
    group_mask = pos_t'((32'd1 << (word_dec_i.k - k_t'(peak ? WordLog2 - 1 : WordLog2))) - 32'd1);
    ctrl_in.group_first = (word_pos_i & group_mask) == '0;
    ctrl_in.group_last = (word_pos_i & group_mask) == group_mask;
  end

  // TREE, FIRST STAGE
  ctrl_t             tree_a_ctrl_q;
  logic  [ Levels:1] tree_a_combine_q;
  tree_t [NumCh-1:0] tree_a_q;
  tree_t [NumCh-1:0] tree_a_d;

  always_comb begin
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        tree_a_d[ch][lane] = sum_t'(word_i[ch][lane]);
      end
      for (int unsigned level = 1; level <= FirstLevels; level++) begin
        if (combine[level]) begin
          tree_a_d[ch] = merge_level(tree_a_d[ch], level, ctrl_in.mode);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_a_ctrl_q    <= '0;
      tree_a_combine_q <= '0;
    end else begin
      tree_a_ctrl_q    <= ctrl_in;
      tree_a_combine_q <= combine;
    end
  end

  always_ff @(posedge clk_i) begin
    tree_a_q <= tree_a_d;
  end

  // TREE, SECOND STAGE
  ctrl_t             tree_b_ctrl_q;
  tree_t [NumCh-1:0] tree_b_q;
  tree_t [NumCh-1:0] tree_b_d;

  always_comb begin
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      tree_b_d[ch] = tree_a_q[ch];
      for (int unsigned level = FirstLevels + 1; level <= Levels; level++) begin
        if (tree_a_combine_q[level]) begin
          tree_b_d[ch] = merge_level(tree_b_d[ch], level, tree_a_ctrl_q.mode);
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

  always_ff @(posedge clk_i) begin
    tree_b_q <= tree_b_d;
  end

  // ACCUMULATION AND ROUNDING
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
      word_low       = sample_t'(tree_b_q[ch][0]);
      word_high      = sample_t'(tree_b_q[ch][PeakEntry]);
      sum            = (ctrl.group_first ? bias : acc_low_q[ch]) + acc_t'(tree_b_q[ch][0]);
      acc_high_d[ch] = word_high;
      if (ctrl.mode == DecBoxcar) begin
        acc_low_d[ch] = sum;
      end else if (ctrl.mode == DecPeak) begin
        if (!ctrl.group_first && sample_t'(acc_low_q[ch]) < word_low) begin
          acc_low_d[ch] = acc_low_q[ch];
        end else begin
          acc_low_d[ch] = acc_t'(word_low);
        end
        if (!ctrl.group_first && acc_high_q[ch] > word_high) begin
          acc_high_d[ch] = acc_high_q[ch];
        end
      end else begin
        acc_low_d[ch] = ctrl.group_first ? acc_t'(word_low) : acc_low_q[ch];
      end

      // Only entries that hold an in-word boxcar sum for some k get a rounder, sized for that k.
      for (int unsigned entry = 0; entry < Lanes; entry++) begin
        k_t round_k;
        round_k = ctrl.k > k_t'(in_word_level(entry)) ? k_t'(in_word_level(entry)) : ctrl.k;
        if (in_word_level(entry) != 0 && ctrl.mode == DecBoxcar && ctrl.k != '0) begin
          result_d[ch][entry] = round_word(tree_b_q[ch][entry], round_k);
        end else begin
          result_d[ch][entry] = sample_t'(tree_b_q[ch][entry]);
        end
      end
      if (ctrl.across) begin
        result_d[ch][0] = ctrl.mode == DecBoxcar ? sample_t'(sum >> ctrl.k) :
            sample_t'(acc_low_d[ch]);
        result_d[ch][PeakEntry] = acc_high_d[ch];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_low_q      <= '0;
      acc_high_q     <= '0;
      result_valid_q <= 1'b0;
    end else begin
      if (ctrl.valid && ctrl.across) begin
        acc_low_q  <= acc_low_d;
        acc_high_q <= acc_high_d;
      end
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
