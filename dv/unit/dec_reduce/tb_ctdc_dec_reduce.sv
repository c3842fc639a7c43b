// Unit testbench of the decimator reduction against a sequential model of each lane group.
module tb_ctdc_dec_reduce #(
    parameter int unsigned NumCh = 4
);
  import ctdc_trig_pkg::word_t;
  import ctdc_trig_pkg::Lanes;
  import ctdc_dec_pkg::*;

  // Random draws are wider than the fields they fill.
  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned Latency = 3;  // input register to result register
  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned NumSettings = 160;
  localparam int unsigned PeakEntry = Lanes / 2;

  typedef logic [KMax-1:0] pos_t;

  // Expected result of one cycle
  typedef struct {
    bit          valid;
    bit          checked;              // a group that started under this setting
    dec_t        dec;
    int unsigned count;                // values to check
    int unsigned entry[Lanes];
    logic [7:0]  value[NumCh][Lanes];
  } expect_t;

  // CLOCK AND DUT
  logic              clk;
  logic              rst_n;
  logic              word_valid;
  dec_t              word_dec;
  pos_t              word_pos;
  word_t [NumCh-1:0] word;
  logic              result_valid;
  word_t [NumCh-1:0] result;
  int                cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ctdc_dec_reduce #(
      .NumCh(NumCh)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .word_valid_i  (word_valid),
      .word_dec_i    (word_dec),
      .word_pos_i    (word_pos),
      .word_i        (word),
      .result_valid_o(result_valid),
      .result_o      (result)
  );

  ctdc_tb_watchdog #(
      .MaxCycles(MaxCycles)
  ) u_watchdog (
      .clk_i  (clk),
      .cycle_o(cycle)
  );

  `include "ctdc_tb_rng.svh"

  // REFERENCE MODEL
  // Across words, a group holds every valid word from its first position on.
  expect_t         pending        [    $];
  bit              group_open;
  longint unsigned group_sum      [NumCh];
  int unsigned     group_low      [NumCh];
  int unsigned     group_high     [NumCh];
  int unsigned     group_first    [NumCh];

  // COUNTS
  int              errors;
  int              checked_words;
  int              checked_values;
  int              class_seen     [    3] [KMax+1];

  function automatic logic [7:0] rounded_mean(longint unsigned sum, int unsigned k);
    return 8'((sum + ((64'd1 << k) >> 1)) >> k);
  endfunction

  function automatic bit spans_words(dec_t dec);
    return dec.mode == DecPeak ? dec.k >= 4 : dec.k >= 5;
  endfunction

  function automatic expect_t model(bit valid, dec_t dec, pos_t pos, word_t [NumCh-1:0] data);
    expect_t     result_expect;
    int unsigned span;
    int unsigned group_words;
    bit          first;
    bit          last;
    result_expect.valid   = 1'b0;
    result_expect.checked = 1'b0;
    result_expect.dec     = dec;
    result_expect.count   = 0;
    if (!valid) return result_expect;
    if (!spans_words(dec)) begin
      span = 1 << dec.k;
      result_expect.valid = 1'b1;
      result_expect.checked = 1'b1;
      result_expect.count = Lanes >> dec.k;
      for (int unsigned v = 0; v < result_expect.count; v++) begin
        result_expect.entry[v] = v << dec.k;
        for (int unsigned ch = 0; ch < NumCh; ch++) begin
          longint unsigned sum;
          int unsigned     low;
          int unsigned     high;
          int unsigned     base;
          sum  = 0;
          low  = 255;
          high = 0;
          base = dec.mode == DecPeak ? (v / 2) * 2 * span : v * span;
          for (
              int unsigned lane = base;
              lane < base + (dec.mode == DecPeak ? 2 * span : span);
              lane++
          ) begin
            sum += data[ch][lane];
            if (data[ch][lane] < low) low = data[ch][lane];
            if (data[ch][lane] > high) high = data[ch][lane];
          end
          case (dec.mode)
            DecBoxcar: result_expect.value[ch][v] = rounded_mean(sum, dec.k);
            DecPeak:   result_expect.value[ch][v] = 8'(v % 2 == 0 ? low : high);
            default:   result_expect.value[ch][v] = data[ch][base];
          endcase
        end
      end
      return result_expect;
    end

    group_words = 1 << (dec.k - (dec.mode == DecPeak ? 4 : 5));
    first = (pos % group_words) == 0;
    last = (pos % group_words) == group_words - 1;
    if (first) begin
      group_open = 1'b1;
      for (int unsigned ch = 0; ch < NumCh; ch++) begin
        group_sum[ch]   = 0;
        group_low[ch]   = 255;
        group_high[ch]  = 0;
        group_first[ch] = data[ch][0];
      end
    end
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        group_sum[ch] += data[ch][lane];
        if (data[ch][lane] < group_low[ch]) group_low[ch] = data[ch][lane];
        if (data[ch][lane] > group_high[ch]) group_high[ch] = data[ch][lane];
      end
    end
    if (!last) return result_expect;
    result_expect.valid = 1'b1;
    result_expect.checked = group_open;
    result_expect.count = dec.mode == DecPeak ? 2 : 1;
    result_expect.entry[0] = 0;
    result_expect.entry[1] = PeakEntry;
    for (int unsigned ch = 0; ch < NumCh; ch++) begin
      case (dec.mode)
        DecBoxcar: result_expect.value[ch][0] = rounded_mean(group_sum[ch], dec.k);
        DecPeak: begin
          result_expect.value[ch][0] = 8'(group_low[ch]);
          result_expect.value[ch][1] = 8'(group_high[ch]);
        end
        default:   result_expect.value[ch][0] = 8'(group_first[ch]);
      endcase
    end
    return result_expect;
  endfunction

  task automatic report(string what, int expected_value, int actual);
    errors++;
    if (errors <= 20) begin
      $display("cycle %0d: %s %0d, expected %0d", cycle, what, actual, expected_value);
    end
  endtask

  task automatic check(expect_t result_expect);
    if (result_valid !== result_expect.valid) begin
      report("result valid", int'(result_expect.valid), int'(result_valid));
      return;
    end
    if (!result_expect.valid || !result_expect.checked) return;
    checked_words++;
    class_seen[result_expect.dec.mode][result_expect.dec.k]++;
    for (int unsigned v = 0; v < result_expect.count; v++) begin
      for (int unsigned ch = 0; ch < NumCh; ch++) begin
        checked_values++;
        if (result[ch][result_expect.entry[v]] !== result_expect.value[ch][v]) begin
          report($sformatf(
                 "mode %0d k %0d channel %0d value %0d",
                 result_expect.dec.mode,
                 result_expect.dec.k,
                 ch,
                 v
                 ), int'(result_expect.value[ch][v]), int'(result[ch][result_expect.entry[v]]));
        end
      end
    end
  endtask

  // STIMULUS
  function automatic dec_t random_setting();
    dec_t dec;
    int   draw;
    draw = rnd_range(0, 99);
    dec.mode = dec_mode_e'(rnd_range(0, 2));
    if (draw < 55) begin
      dec.k = k_t'(rnd_range(0, 6));
    end else if (draw < 90) begin
      dec.k = k_t'(rnd_range(7, 11));
    end else begin
      dec.k = k_t'(rnd_range(12, KMax));
    end
    if (dec.mode == DecPeak && dec.k == '0) dec.k = k_t'(1);
    return dec;
  endfunction

  // Random lanes, or runs at the ends of the code range so that the largest sums occur.
  function automatic word_t random_word(int unsigned fill);
    word_t data;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      case (fill)
        0: data[lane] = 8'hFF;
        1: data[lane] = 8'h00;
        default: data[lane] = chance(10) ? 8'hFF : chance(10) ? 8'h00 : 8'(rnd());
      endcase
    end
    return data;
  endfunction

  initial begin
    int unsigned     seed;
    int unsigned     fill;
    longint unsigned position;
    dec_t            dec;
    int              words;

    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    rng_seed(32'h5EED_0D3C, seed);
    errors = 0;
    checked_words = 0;
    checked_values = 0;
    group_open = 1'b0;
    rst_n = 1'b0;
    word_valid = 1'b0;
    word_dec = '0;
    word_pos = '0;
    word = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned setting = 0; setting < NumSettings; setting++) begin
      // Every mode at k = 0 to 6 first, then random settings.
      if (setting < 3 * 7) begin
        dec.mode = dec_mode_e'(setting / 7);
        dec.k = k_t'(setting % 7);
        if (dec.mode == DecPeak && dec.k == '0) dec.k = k_t'(1);
      end else begin
        dec = random_setting();
      end
      fill = chance(15) ? rnd_range(0, 1) : 2;
      position = {rnd(), rnd()};
      group_open = 1'b0;
      words = (1 << dec.k) > 256 ? 3 * (1 << (dec.k - 5)) + rnd_range(0, 40) : rnd_range(20, 300);
      for (int n = 0; n < words; n++) begin
        bit valid;
        valid = !chance(8);
        if (chance(2)) position += rnd_range(2, 40);
        word_valid <= valid;
        word_dec   <= dec;
        word_pos   <= pos_t'(position) & pos_t'((32'd1 << dec.k) - 1);
        for (int unsigned ch = 0; ch < NumCh; ch++) word[ch] <= random_word(fill);
        @(posedge clk);
        pending.push_back(model(word_valid, word_dec, word_pos, word));
        if (pending.size() > Latency) check(pending.pop_front());
        if (valid) position++;
        @(negedge clk);
      end
    end

    word_valid <= 1'b0;
    repeat (Latency + 1) begin
      @(posedge clk);
      pending.push_back(model(1'b0, word_dec, word_pos, word));
      if (pending.size() > Latency) check(pending.pop_front());
      @(negedge clk);
    end

    for (int mode = 0; mode < 3; mode++) begin
      for (int k = (mode == 1) ? 1 : 0; k <= 6; k++) begin
        if (class_seen[mode][k] == 0) begin
          report($sformatf("no checked word in mode %0d at k %0d", mode, k), 1, 0);
        end
      end
    end
    if (checked_values == 0) report("no value checked", 1, 0);
    $display("%0d words and %0d values checked, %0d errors", checked_words, checked_values, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
