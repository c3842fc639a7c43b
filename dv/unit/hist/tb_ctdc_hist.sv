// Unit testbench of the histogram engine with its table scan behind it.
module tb_ctdc_hist;
  import ctdc_pkg::*;

  // Integer arguments and loop indices are wider than the fields they fill.
  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned SpanMaxAll = (1 << SpanW) - 1;
  localparam int unsigned WordMax = (1 << LutW) - 1;
  localparam int unsigned StepMax = (1 << StepW) - 1;
  localparam int unsigned MacroLo = 556;  // nominal code span of the macro
  localparam int unsigned MacroHi = 1112;
  localparam int unsigned ClearCycles = NumBins;
  localparam int unsigned ScanStartMax = 10;  // done to first bin
  localparam int unsigned ResultMax = 64;  // last bin to result
  localparam int unsigned WaitLimit = 300000;

  // CLOCK AND DUT
  logic                        clk;
  logic                        rst_n = 1'b0;

  logic                        clear_done;
  logic                        idle;
  logic                        start = 1'b0;
  logic        [       MW-1:0] m = MW'(MMin);
  logic        [BinShiftW-1:0] bin_shift = '0;
  logic        [ TimeoutW-1:0] timeout = TimeoutW'(16);
  logic                        win_tick = 1'b0;
  cal_hit_t                    hit = '0;
  logic                        collect;
  logic                        hit_counted;
  logic                        done;
  logic                        sat;
  logic                        abort;
  logic                        excess;
  logic        [       MW-1:0] hist_m;
  hist_bin_t                   hist_bin;

  logic                        cdf_direct = 1'b0;
  hist_bin_t                   direct_bin = '0;
  logic        [       MW-1:0] direct_m = MW'(MMin);
  logic                        direct_sat = 1'b0;
  ch_t                         cdf_ch = '0;
  logic        [    SpanW-1:0] span_min = SpanW'(400);
  logic        [    SpanW-1:0] span_max = SpanW'(720);
  hist_bin_t                   cdf_bin;
  logic        [       MW-1:0] cdf_m;
  logic                        cdf_sat;
  lut_write_t                  lut_wr;
  cal_result_t                 result;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ctdc_hist u_hist (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_done_o(clear_done),
      .idle_o      (idle),
      .start_i     (start),
      .m_i         (m),
      .bin_shift_i (bin_shift),
      .timeout_i   (timeout),
      .win_tick_i  (win_tick),
      .hit_i       (hit),
      .collect_o   (collect),
      .hit_o       (hit_counted),
      .done_o      (done),
      .sat_o       (sat),
      .abort_o     (abort),
      .excess_o    (excess),
      .m_o         (hist_m),
      .bin_o       (hist_bin)
  );

  assign cdf_bin = cdf_direct ? direct_bin : hist_bin;
  assign cdf_m   = cdf_direct ? direct_m : hist_m;
  assign cdf_sat = cdf_direct ? direct_sat : sat;

  ctdc_cdf u_cdf (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .m_i       (cdf_m),
      .ch_i      (cdf_ch),
      .sat_i     (cdf_sat),
      .span_min_i(span_min),
      .span_max_i(span_max),
      .bin_i     (cdf_bin),
      .lut_wr_o  (lut_wr),
      .result_o  (result)
  );

  `include "ctdc_tb_rng.svh"

  // MONITOR
  // Every port is sampled once a cycle. From the start of a collection each cycle is
  // kept, so the model can replay the inputs exactly as the engine saw them.
  int          cycle;  // cycles since reset
  bit          arm_record;
  bit          recording;
  int          rec_base;
  bit          rec_hit_v                    [      $];
  int          rec_hit_code                 [      $];
  bit          rec_tick                     [      $];
  bit          rec_hit_o                    [      $];
  bit          rec_excess_o                 [      $];
  bit          rec_collect_o                [      $];
  bit          rec_done_o                   [      $];
  bit          rec_sat_o                    [      $];
  bit          rec_abort_o                  [      $];
  bit          rec_idle_o                   [      $];

  int          got_bin                      [NumBins];
  int          bins_seen;
  int          first_bin_j;
  int          last_bin_j;
  int          last_bin_cycle;
  int          prev_bin_cycle;
  int          got_word                     [NumBins];
  int          words_seen;
  cal_result_t got_result;
  int          results_seen;
  int          result_cycle;

  task automatic clear_records();
    rec_hit_v.delete();
    rec_hit_code.delete();
    rec_tick.delete();
    rec_hit_o.delete();
    rec_excess_o.delete();
    rec_collect_o.delete();
    rec_done_o.delete();
    rec_sat_o.delete();
    rec_abort_o.delete();
    rec_idle_o.delete();
    bins_seen    = 0;
    first_bin_j  = -1;
    last_bin_j   = -1;
    words_seen   = 0;
    results_seen = 0;
  endtask

  initial begin
    cycle      = 0;
    arm_record = 1'b0;
    recording  = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        cycle <= 0;
        continue;
      end
      if (arm_record && start) begin
        arm_record = 1'b0;
        recording  = 1'b1;
        rec_base   = cycle;
      end
      if (recording) begin
        rec_hit_v.push_back(hit.valid);
        rec_hit_code.push_back(int'(hit.code));
        rec_tick.push_back(win_tick);
        rec_hit_o.push_back(hit_counted);
        rec_excess_o.push_back(excess);
        rec_collect_o.push_back(collect);
        rec_done_o.push_back(done);
        rec_sat_o.push_back(sat);
        rec_abort_o.push_back(abort);
        rec_idle_o.push_back(idle);
      end

      if (cdf_bin.valid) begin
        if (int'(cdf_bin.bin) != bins_seen) begin
          $fatal(1, "bin %0d presented where bin %0d was due", cdf_bin.bin, bins_seen);
        end
        if (bins_seen > 0 && cycle - prev_bin_cycle != 2) begin
          $fatal(1, "bin %0d came %0d cycles after the one before", cdf_bin.bin,
                 cycle - prev_bin_cycle);
        end
        if (cdf_bin.last != (bins_seen == NumBins - 1)) begin
          $fatal(1, "last flag wrong on bin %0d", cdf_bin.bin);
        end
        got_bin[bins_seen] = int'(cdf_bin.count);
        if (bins_seen == 0) begin
          first_bin_j = cycle - rec_base;
        end
        if (cdf_bin.last) begin
          last_bin_j     = cycle - rec_base;
          last_bin_cycle = cycle;
        end
        prev_bin_cycle = cycle;
        bins_seen++;
      end

      if (lut_wr.valid) begin
        if (int'(lut_wr.addr) != words_seen) begin
          $fatal(1, "table word %0d written where word %0d was due", lut_wr.addr, words_seen);
        end
        if (lut_wr.ch != cdf_ch) begin
          $fatal(1, "table word %0d for channel %0d, expected %0d", lut_wr.addr, lut_wr.ch, cdf_ch);
        end
        got_word[words_seen] = int'(lut_wr.data);
        words_seen++;
      end

      if (result.valid) begin
        got_result   = result;
        result_cycle = cycle;
        results_seen++;
      end

      cycle <= cycle + 1;
    end
  end

  // SCHEDULE
  // One entry per cycle from the start cycle on: a code, or -1 for no hit.
  int sched_code[$];
  bit sched_tick[$];
  int sched_hits;  // hits after the start cycle

  task automatic sched_reset();
    sched_code.delete();
    sched_tick.delete();
    sched_hits = 0;
  endtask

  task automatic sched_add(int code, bit tick = 1'b0);
    if (sched_code.size() > 0 && code >= 0) begin
      sched_hits++;
    end
    sched_code.push_back(code);
    sched_tick.push_back(tick);
  endtask

  function automatic bit sched_next_odd();
    return sched_code.size() % 2 == 1;
  endfunction

  // Codes with a random share of repeats of the last three codes.
  int recent[3] = '{0, 0, 0};

  function automatic int random_code(int unsigned lo, int unsigned hi, int unsigned repeat_pct);
    int unsigned draw;
    int code;
    draw = rnd() % 100;
    if (draw < repeat_pct / 2) begin
      code = recent[0];
    end else if (draw < repeat_pct * 3 / 4) begin
      code = recent[1];
    end else if (draw < repeat_pct) begin
      code = recent[2];
    end else begin
      code = int'(rnd_range(lo, hi));
    end
    recent[2] = recent[1];
    recent[1] = recent[0];
    recent[0] = code;
    return code;
  endfunction

  // Random hits at a given rate until the collection holds total hits, then extra ones.
  task automatic sched_fill(int total, int extra, int unsigned lo, int unsigned hi,
                            int unsigned repeat_pct, int unsigned rate_pct);
    while (sched_hits < total + extra) begin
      if (rnd() % 100 < rate_pct) begin
        sched_add(random_code(lo, hi, repeat_pct));
      end else begin
        sched_add(-1);
      end
    end
  endtask

  // DRIVERS
  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle();
    int waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > WaitLimit) begin
        $fatal(1, "engine not idle after %0d cycles", waited);
      end
    end while (!idle);
  endtask

  task automatic play(int mm, int shift, int watchdog, int lead);
    wait_idle();
    cycles(lead);
    clear_records();
    arm_record = 1'b1;
    for (int i = 0; i < sched_code.size(); i++) begin
      @(posedge clk);
      start     <= i == 0;
      m         <= MW'(mm);
      bin_shift <= BinShiftW'(shift);
      timeout   <= TimeoutW'(watchdog);
      hit.valid <= sched_code[i] >= 0;
      hit.code  <= code_t'(sched_code[i] < 0 ? 0 : sched_code[i]);
      win_tick  <= sched_tick[i];
    end
    @(posedge clk);
    start     <= 1'b0;
    hit.valid <= 1'b0;
    win_tick  <= 1'b0;
  endtask

  // Keep recording until the table result, or the clear after an abort, is in.
  task automatic finish_recording(bit expect_abort);
    int waited = 0;
    if (expect_abort) begin
      while (!(rec_idle_o.size() > 2 && rec_idle_o[rec_idle_o.size()-1])) begin
        @(posedge clk);
        waited++;
        if (waited > WaitLimit) $fatal(1, "no idle after abort");
      end
    end else begin
      while (results_seen == 0) begin
        @(posedge clk);
        waited++;
        if (waited > WaitLimit) $fatal(1, "no table result");
      end
    end
    cycles(2);
    recording = 1'b0;
  endtask

  // MODEL
  // Hits arriving on even cycles count in bank 0, on odd cycles in bank 1. A hit that
  // brings its bank count to half the bin limit saturates, and counting stops after the
  // two hits behind it. The 2^M-th hit stops counting at once. Either way done follows
  // three cycles after the first of the two.
  int exp_hist[NumBins];
  bit exp_sat;
  bit exp_abort;
  int exp_done_j;
  int exp_abort_j;
  int exp_accepted;

  task automatic check_collection(int mm, int shift, int watchdog);
    int n;
    int half;
    int target;
    int limit;
    int bank_count[2][NumBins];
    int end_j;
    int sat_j;
    int count_j;
    int ticks;
    int last_accept_j;
    bit accepted[];
    int idle_rise;

    n             = rec_hit_v.size();
    half          = 1 << (mm - shift - 1);
    target        = 1 << mm;
    limit         = (watchdog == 0) ? 1 : watchdog;
    end_j         = n + 1;
    sat_j         = -1;
    count_j       = -1;
    exp_done_j    = -1;
    exp_abort_j   = -1;
    ticks         = 0;
    last_accept_j = -1;
    exp_accepted  = 0;
    accepted      = new[n];
    for (int k = 0; k < NumBins; k++) begin
      exp_hist[k]      = 0;
      bank_count[0][k] = 0;
      bank_count[1][k] = 0;
    end

    for (int j = 1; j < n; j++) begin
      if (j >= end_j) continue;
      if (rec_hit_v[j]) begin
        int bank;
        int code;
        bank        = (rec_base + j) % 2;
        code        = rec_hit_code[j];
        accepted[j] = 1'b1;
        exp_accepted++;
        exp_hist[code]++;
        bank_count[bank][code]++;
        ticks         = 0;
        last_accept_j = j;
        if (bank_count[bank][code] == half && sat_j < 0) begin
          sat_j = j;
          if (j + 3 < end_j) end_j = j + 3;
        end
        if (exp_accepted == target) begin
          count_j = j;
          if (j + 1 < end_j) end_j = j + 1;
        end
      end else if (rec_tick[j] && !(sat_j >= 0 && j >= sat_j + 2)) begin
        ticks++;
        if (ticks == limit) begin
          exp_abort_j = j;
          end_j       = j + 1;
        end
      end
    end

    // A strobe can still abort in the two cycles before a saturating hit is detected.
    exp_abort = exp_abort_j >= 0;
    exp_sat   = sat_j >= 0 && !exp_abort;
    if (exp_abort) begin
      exp_done_j = -1;
    end else if (sat_j >= 0 && (count_j < 0 || sat_j < count_j)) begin
      exp_done_j = sat_j + 3;
    end else if (count_j >= 0) begin
      exp_done_j = count_j + 3;
    end

    // Port activity, cycle by cycle
    for (int j = 1; j < n; j++) begin
      bit exp_hit_o;
      bit exp_excess_o;
      exp_hit_o    = accepted[j-1];
      exp_excess_o = rec_hit_v[j-1] && !accepted[j-1];
      if (rec_hit_o[j] != exp_hit_o) begin
        $fatal(1, "hit_o %0d in cycle %0d after start, expected %0d", rec_hit_o[j], j, exp_hit_o);
      end
      if (rec_excess_o[j] != exp_excess_o) begin
        $fatal(1, "excess_o %0d in cycle %0d after start, expected %0d", rec_excess_o[j], j,
               exp_excess_o);
      end
      if (rec_collect_o[j] != (j < end_j)) begin
        $fatal(1, "collect_o %0d in cycle %0d after start, collection ends at %0d",
               rec_collect_o[j], j, end_j);
      end
      if (rec_done_o[j] != (j == exp_done_j)) begin
        $fatal(1, "done_o %0d in cycle %0d after start, expected done at %0d", rec_done_o[j], j,
               exp_done_j);
      end
      if (rec_abort_o[j] != (exp_abort && j == exp_abort_j + 1)) begin
        $fatal(1, "abort_o %0d in cycle %0d after start, expected abort at %0d", rec_abort_o[j], j,
               exp_abort_j + 1);
      end
      if (rec_sat_o[j] != (exp_sat && exp_done_j >= 0 && j >= exp_done_j)) begin
        $fatal(1, "sat_o %0d in cycle %0d after start (saturating hit at %0d)", rec_sat_o[j], j,
               sat_j);
      end
    end

    // Idle, scan and clear timing
    idle_rise = -1;
    for (int j = 1; j < n; j++) begin
      if (rec_idle_o[j] && idle_rise < 0) idle_rise = j;
      if (idle_rise >= 0 && !rec_idle_o[j]) begin
        $fatal(1, "idle_o fell again in cycle %0d after start", j);
      end
    end
    if (exp_abort) begin
      int purge_end;
      purge_end = exp_abort_j + 1;
      if (last_accept_j + 4 > purge_end) purge_end = last_accept_j + 4;
      if (idle_rise != purge_end + ClearCycles + 1) begin
        $fatal(1, "idle after abort in cycle %0d after start, expected %0d", idle_rise,
               purge_end + ClearCycles + 1);
      end
      if (bins_seen != 0 || results_seen != 0) begin
        $fatal(1, "an aborted collection was scanned");
      end
    end else begin
      if (exp_done_j < 0) $fatal(1, "model expects neither done nor abort");
      if (first_bin_j <= exp_done_j || first_bin_j > exp_done_j + ScanStartMax) begin
        $fatal(1, "scan began %0d cycles after done", first_bin_j - exp_done_j);
      end
      if (bins_seen != NumBins) $fatal(1, "scan gave %0d bins", bins_seen);
      if (idle_rise != last_bin_j) begin
        $fatal(1, "idle in cycle %0d after start, last bin in %0d", idle_rise, last_bin_j);
      end
      for (int k = 0; k < NumBins; k++) begin
        if (got_bin[k] != exp_hist[k]) begin
          $fatal(1, "bin %0d holds %0d, model %0d", k, got_bin[k], exp_hist[k]);
        end
      end
    end
  endtask

  // TABLE REFERENCE
  task automatic check_table(int h[NumBins], int mm, bit sat_flag);
    longint cum;
    longint prev;
    longint pair;
    longint word;
    int     k_lo;
    int     k_hi;
    longint l_lo;
    longint l_hi;
    int     span;
    int     step;
    int     floor_span;
    bit     f_span;
    bit     f_total;
    bit     pass;

    cum  = 0;
    k_lo = -1;
    k_hi = -1;
    l_lo = 0;
    l_hi = 0;
    if (words_seen != NumBins) $fatal(1, "%0d table words written", words_seen);
    for (int k = 0; k < NumBins; k++) begin
      prev = cum;
      cum  = cum + longint'(h[k]);
      pair = (prev + cum) << (23 - mm);
      word = (pair > longint'(WordMax)) ? longint'(WordMax) : pair;
      if (got_word[k] != int'(word)) begin
        $fatal(1, "L[%0d] = %0d, reference %0d", k, got_word[k], word);
      end
      if (h[k] > 0) begin
        if (k_lo < 0) begin
          k_lo = k;
          l_lo = word;
        end
        k_hi = k;
        l_hi = word;
      end
    end

    if (k_lo < 0) begin
      span = 0;
      step = 0;
      k_lo = 0;
      k_hi = 0;
    end else begin
      span = k_hi - k_lo + 1;
      step = (span < SpanFloor) ? StepMax : (1 << LutW) / span;
    end
    floor_span = (int'(span_min) > SpanFloor) ? int'(span_min) : SpanFloor;
    f_span     = span == 0 || span < floor_span || span > int'(span_max);
    f_total    = cum != (longint'(1) << mm);
    pass       = !sat_flag && !f_span && !f_total;

    if (results_seen != 1) $fatal(1, "%0d table results", results_seen);
    if (result_cycle - last_bin_cycle > ResultMax) begin
      $fatal(1, "result %0d cycles after the last bin", result_cycle - last_bin_cycle);
    end
    if (got_result.pass != pass || got_result.fail_sat != sat_flag ||
        got_result.fail_span != f_span || got_result.fail_total != f_total) begin
      $fatal(1, "flags pass %0d sat %0d span %0d total %0d, reference %0d %0d %0d %0d",
             got_result.pass, got_result.fail_sat, got_result.fail_span, got_result.fail_total,
             pass, sat_flag, f_span, f_total);
    end
    if (got_result.ch != cdf_ch) $fatal(1, "result for channel %0d", got_result.ch);
    if (int'(got_result.bounds.k_lo) != k_lo || int'(got_result.bounds.k_hi) != k_hi ||
        longint'(got_result.bounds.l_lo) != l_lo || longint'(got_result.bounds.l_hi) != l_hi ||
        int'(got_result.bounds.step) != step) begin
      $fatal(1, "bounds %0d %0d %0d %0d %0d, reference %0d %0d %0d %0d %0d",
             got_result.bounds.k_lo, got_result.bounds.k_hi, got_result.bounds.l_lo,
             got_result.bounds.l_hi, got_result.bounds.step, k_lo, k_hi, l_lo, l_hi, step);
    end
  endtask

  // One collection through the engine, checked from start to table result.
  task automatic run_case(string name, int mm, int shift, int watchdog, int lead);
    play(mm, shift, watchdog, lead);
    finish_recording(1'b0);
    check_collection(mm, shift, watchdog);
    if (exp_abort) $fatal(1, "%s: model expects an abort", name);
    check_table(exp_hist, mm, exp_sat);
    $display("%s: %0d hits counted, sat %0d, pass %0d, step %0d, %0d cycles", name, exp_accepted,
             exp_sat, got_result.pass, got_result.bounds.step, rec_hit_v.size());
  endtask

  task automatic run_abort_case(string name, int mm, int shift, int watchdog, int lead);
    play(mm, shift, watchdog, lead);
    finish_recording(1'b1);
    check_collection(mm, shift, watchdog);
    if (!exp_abort) $fatal(1, "%s: model expects no abort", name);
    if (!clear_done) $fatal(1, "%s: clear_done fell", name);
    $display("%s: abort %0d cycles after start, %0d hits before it", name, exp_abort_j + 1,
             exp_accepted);
  endtask

  // CASES
  // Every 4-cycle pattern over {idle, bin A, bin B}, three times over, at both start
  // parities, then long runs in one bin, then random hits to exactly 2^16 and on.
  task automatic case_patterns();
    sched_reset();
    sched_add(700);  // in the start cycle, so not counted
    for (int parity = 0; parity < 2; parity++) begin
      for (int pattern = 0; pattern < 81; pattern++) begin
        int bin_a;
        int digits;
        bin_a = 2 + 2 * pattern + 170 * parity;
        while (sched_next_odd() != bit'(parity)) sched_add(-1);
        for (int rep = 0; rep < 3; rep++) begin
          digits = pattern;
          for (int slot = 0; slot < 4; slot++) begin
            case (digits % 3)
              0: sched_add(-1);
              1: sched_add(bin_a);
              default: sched_add(bin_a + 1);
            endcase
            digits = digits / 3;
          end
        end
        sched_add(-1);
        sched_add(-1);
      end
    end
    for (int gap = 1; gap <= 4; gap++) begin
      for (int run = 0; run < 50; run++) begin
        sched_add(1500 + gap);
        for (int idle_slot = 1; idle_slot < gap; idle_slot++) sched_add(-1);
      end
    end
    for (int run = 0; run < 200; run++) sched_add(0);
    for (int run = 0; run < 200; run++) sched_add(2047);
    sched_fill(1 << MMin, 40, MacroLo, MacroHi, 40, 100);
    span_min = SpanW'(0);
    span_max = SpanW'(SpanMaxAll);
    run_case("patterns", MMin, 0, 16, 0);
  endtask

  task automatic case_random();
    sched_reset();
    sched_add(-1);
    for (int j = 0; sched_hits < (1 << MMin) + 25; j++) begin
      if (rnd() % 100 < 85) begin
        sched_add(random_code(MacroLo, MacroHi, 30), j % 3000 == 2999);
      end else begin
        sched_add(-1, j % 3000 == 2999);
      end
    end
    span_min = SpanW'(400);
    span_max = SpanW'(720);
    cdf_ch   = ch_t'(5);
    run_case("random M=16", MMin, 6, 2, 1);

    sched_reset();
    sched_add(-1);
    sched_fill(1 << (MMin + 1), 10, 600, 900, 60, 95);
    span_max = SpanW'(280);
    cdf_ch   = ch_t'(2);
    run_case("random M=17 narrow", MMin + 1, 6, 2, 0);
  endtask

  task automatic case_saturation();
    sched_reset();
    sched_add(-1);
    for (int j = 0; j < 20000; j++) begin
      if (rnd() % 8 == 0) begin
        sched_add(800);
      end else begin
        sched_add(random_code(MacroLo, MacroHi, 0));
      end
    end
    span_min = SpanW'(400);
    span_max = SpanW'(720);
    cdf_ch   = ch_t'(1);
    run_case("saturation", MMin, 8, 16, 0);
    if (!exp_sat || got_result.pass || !got_result.fail_sat) begin
      $fatal(1, "saturation case did not saturate");
    end
  endtask

  // The saturating hit lands offset hits before the 2^16-th.
  task automatic case_saturation_at_end(int offset);
    int hot;
    int filler;
    hot    = 100;
    filler = 0;
    sched_reset();
    sched_add(-1);
    for (int j = 0; j < 62; j++) sched_add(hot);
    while (sched_hits < (1 << MMin) + 8) begin
      if (sched_hits == (1 << MMin) - 1 - offset) begin
        sched_add(hot);
      end else begin
        sched_add(200 + filler);
        filler = (filler + 1) % 1799;
      end
    end
    span_min = SpanW'(0);
    span_max = SpanW'(SpanMaxAll);
    run_case($sformatf("saturation %0d before the last hit", offset), MMin, 10, 16, 0);
    if (!exp_sat) $fatal(1, "saturation at the end did not saturate");
  endtask

  task automatic case_watchdog();
    // Strobes keep coming while hits flow. Two pass without a hit and a hit arrives with the
    // third, which must not abort. Then the hits stop and the third strobe aborts.
    sched_reset();
    sched_add(-1);
    for (int j = 0; j < 3000; j++) begin
      int code;
      code = (rnd() % 4 == 0) ? -1 : int'(rnd_range(0, NumBins - 1));
      if (j == 1000) code = 5;
      sched_add(code, j % 200 == 0 || j == 1000);
    end
    for (int j = 0; j < 40; j++) sched_add(-1, j % 20 == 19);
    sched_add(333, 1'b1);
    for (int j = 0; j < 100; j++) sched_add(-1, j % 20 == 19);
    for (int j = 0; j < 40; j++) sched_add(-1, j % 13 == 0);
    sched_add(900);
    sched_add(-1);
    run_abort_case("watchdog", MMin, 6, 3, 0);

    // With a one-window timeout the abort lands while the last hits are still being written.
    sched_reset();
    sched_add(-1);
    for (int j = 0; j < 500; j++) sched_add(int'(rnd_range(0, NumBins - 1)));
    sched_add(-1, 1'b1);
    for (int j = 0; j < 20; j++) sched_add(777);
    run_abort_case("watchdog with writes in flight", MMin, 6, 1, 1);

    // The next collection must find every bin empty.
    sched_reset();
    sched_add(-1);
    sched_fill(1 << MMin, 0, 0, NumBins - 1, 20, 90);
    span_min = SpanW'(0);
    span_max = SpanW'(SpanMaxAll);
    run_case("after abort", MMin, 0, 16, 0);
  endtask

  task automatic case_reset();
    int waited;
    sched_reset();
    sched_add(-1);
    for (int j = 0; j < 3000; j++) sched_add(int'(rnd_range(0, 99)));
    wait_idle();
    fork
      play(MMin, 6, 16, 0);
    join_none
    cycles(1500);
    #3 rst_n = 1'b0;
    cycles(3);
    if (clear_done || idle || collect || hit_counted || done || sat || abort || excess
        || hist_bin.valid) begin
      $fatal(1, "outputs not low in reset");
    end
    #4 rst_n = 1'b1;
    disable fork;
    recording  = 1'b0;
    arm_record = 1'b0;
    start     <= 1'b0;
    hit.valid <= 1'b0;
    win_tick  <= 1'b0;
    waited = 0;
    while (!clear_done) begin
      @(posedge clk);
      waited++;
      if (idle && !clear_done) $fatal(1, "idle before the clear pass ended");
      if (waited > ClearCycles + 10) $fatal(1, "no clear_done after reset");
    end
    if (cycle != ClearCycles) begin
      $fatal(1, "clear_done seen after %0d cycles", cycle);
    end
    sched_reset();
    sched_add(-1);
    sched_fill(1 << MMin, 0, 0, 199, 30, 100);
    span_min = SpanW'(0);
    span_max = SpanW'(SpanMaxAll);
    run_case("after reset mid-collection", MMin, 0, 16, 0);
  endtask

  // Bins driven straight into the table scan.
  int direct_hist[NumBins];

  task automatic direct_scan(string name, int mm, bit sat_flag);
    wait_idle();
    clear_records();
    rec_base   = cycle;
    cdf_direct = 1'b1;
    direct_m   = MW'(mm);
    direct_sat = sat_flag;
    for (int k = 0; k < NumBins; k++) begin
      @(posedge clk);
      direct_bin.valid <= 1'b1;
      direct_bin.last  <= k == NumBins - 1;
      direct_bin.bin   <= code_t'(k);
      direct_bin.count <= (HistW)'(direct_hist[k]);
      @(posedge clk);
      direct_bin.valid <= 1'b0;
    end
    while (results_seen == 0) begin
      @(posedge clk);
      if (cycle - last_bin_cycle > 100) $fatal(1, "%s: no result", name);
    end
    cycles(2);
    check_table(direct_hist, mm, sat_flag);
    cdf_direct = 1'b0;
    $display("%s: pass %0d, flags %0d%0d%0d, step %0d", name, got_result.pass, got_result.fail_sat,
             got_result.fail_span, got_result.fail_total, got_result.bounds.step);
  endtask

  // Spread total hits over bins lo to hi, with both ends occupied.
  task automatic direct_fill(int lo, int hi, int total);
    int left;
    for (int k = 0; k < NumBins; k++) direct_hist[k] = 0;
    if (total == 0) return;
    direct_hist[lo] = 1;
    direct_hist[hi] += 1;
    left = total - ((lo == hi) ? 1 : 2);
    while (left > 0) begin
      int k;
      int share;
      k = int'(rnd_range(lo, hi));
      share = int'(rnd_range(1, 64));
      if (share > left) share = left;
      direct_hist[k] += share;
      left -= share;
    end
  endtask

  task automatic case_direct();
    cdf_ch   = ch_t'(7);
    span_min = SpanW'(0);
    span_max = SpanW'(SpanMaxAll);
    direct_fill(0, 0, 0);
    direct_scan("no hits", MMin, 1'b0);
    if (got_result.pass || !got_result.fail_span || !got_result.fail_total) begin
      $fatal(1, "an empty histogram passed");
    end

    direct_fill(0, NumBins - 1, 1 << MMax);
    direct_scan("full span at M=22", MMax, 1'b0);

    direct_fill(300, 556, 1 << 18);
    direct_scan("span at the floor", 18, 1'b0);

    direct_fill(300, 555, 1 << 18);
    direct_scan("span below the floor", 18, 1'b0);

    direct_fill(1000, 1000, 1 << 19);
    direct_scan("one bin", 19, 1'b0);

    span_min = SpanW'(500);
    span_max = SpanW'(600);
    direct_fill(100, 599, 1 << 20);
    direct_scan("span at the minimum", 20, 1'b0);
    direct_fill(100, 598, 1 << 20);
    direct_scan("span below the minimum", 20, 1'b0);
    direct_fill(100, 699, 1 << 20);
    direct_scan("span at the maximum", 20, 1'b0);
    direct_fill(100, 700, 1 << 20);
    direct_scan("span above the maximum", 20, 1'b0);

    direct_fill(600, 1150, (1 << 21) - 1);
    direct_scan("total one short", 21, 1'b0);
    direct_fill(600, 1150, (1 << 16) + 1);
    direct_scan("total one over", 16, 1'b0);
    direct_fill(600, 1150, 1 << 16);
    direct_scan("saturated", 16, 1'b1);
  endtask

  // MAIN
  string only;

  initial begin
    if (!$value$plusargs("only=%s", only)) only = "";
    cycles(4);
    #2 rst_n = 1'b1;
    wait_idle();
    if (!clear_done) $fatal(1, "idle before clear_done");
    if (cycle != ClearCycles) $fatal(1, "idle first seen in cycle %0d", cycle);

    if (only == "" || only == "patterns") case_patterns();
    if (only == "" || only == "random") case_random();
    if (only == "" || only == "saturation") begin
      case_saturation();
      for (int offset = 0; offset < 4; offset++) case_saturation_at_end(offset);
    end
    if (only == "" || only == "watchdog") case_watchdog();
    if (only == "" || only == "direct") case_direct();
    if (only == "" || only == "reset") case_reset();

    $display("TEST PASSED");
    $finish;
  end

endmodule
