// Unit testbench of the trigger interpolation against the timestamp formula.
module tb_ctdc_trig_interp;
  import ctdc_pkg::*;
  import ctdc_trig_pkg::*;

  localparam int unsigned NumWinners = 200000;
  localparam int unsigned MaxCycles = 2 * NumWinners + 1000;

  logic clk;
  logic rst_n;
  winner_t winner;
  trig_rec_t trig;

  ctdc_trig_interp dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .winner_i(winner),
      .trig_o  (trig)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // MODEL
  function automatic longint unsigned phase_of(int unsigned num, int unsigned den);
    longint unsigned recip;
    recip = ((64'd1 << RecipK) + 64'(den) - 1) / 64'(den);
    return (64'(num) * recip) >> RecipShift;
  endfunction

  function automatic trig_rec_t expect_of(winner_t w);
    trig_rec_t rec;
    int unsigned x_cur;
    int unsigned x_prev;
    int unsigned num;
    int unsigned den;
    logic [TsW:0] ts;

    rec = '0;
    if (!w.valid) return rec;
    rec.valid    = 1'b1;
    rec.mode     = w.mode;
    rec.negative = w.negative;
    rec.forced   = w.forced;
    rec.width    = w.width;
    rec.seq      = w.seq;
    if (w.forced) begin
      rec.ts = {w.cycle, 24'd0};
      return rec;
    end
    x_cur  = w.source[w.lane];
    x_prev = w.lane == 0 ? w.source_prev : w.source[w.lane-1];
    if (w.fall) begin
      num = x_prev - w.level;
      den = x_prev - x_cur;
    end else begin
      num = w.level - x_prev;
      den = x_cur - x_prev;
    end
    ts = (TsW + 1)'(w.cycle) * (TsW + 1)'(1 << 24) + (TsW + 1)'(w.lane) * (TsW + 1)'(1 << 19)
        + (TsW + 1)'(phase_of(num, den));
    ts = ts - (TsW + 1)'(1 << 19);
    rec.ts = ts[TsW-1:0];
    return rec;
  endfunction

  // STIMULUS
  function automatic cyc_t random_cycle();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return cyc_t'($urandom_range(3));
      2: return {cyc_t'($urandom) << 24};
      3: return '1;
      default: return {$urandom, $urandom};
    endcase
  endfunction

  function automatic winner_t random_winner();
    winner_t w;
    int unsigned lo;
    int unsigned hi;
    int unsigned level;

    w = winner_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      w.source[lane] = sample_t'($urandom);
    end
    w.source_prev = sample_t'($urandom);
    w.valid = $urandom_range(3) != 0;
    w.forced = $urandom_range(7) == 0;
    w.cycle = random_cycle();
    w.lane = $urandom_range(3) == 0 ? lane_t'(0) : lane_t'($urandom);
    w.fall = $urandom_range(1) != 0;

    lo = $urandom_range(254);
    hi = $urandom_range(255, lo + 1);
    if ($urandom_range(7) == 0) hi = lo + 1;
    if (w.fall) begin
      level = $urandom_range(hi, lo + 1);
      if ($urandom_range(7) == 0) level = hi;
      if (w.lane == 0) w.source_prev = sample_t'(hi);
      else w.source[w.lane-1] = sample_t'(hi);
      w.source[w.lane] = sample_t'(lo);
      w.level = sample_t'(level);
    end else begin
      level = $urandom_range(hi, lo + 1);
      if ($urandom_range(7) == 0) level = hi;
      if (w.lane == 0) w.source_prev = sample_t'(lo);
      else w.source[w.lane-1] = sample_t'(lo);
      w.source[w.lane] = sample_t'(hi);
      w.level = sample_t'(level);
    end
    return w;
  endfunction

  // CHECK
  trig_rec_t expected[$];
  int unsigned errors = 0;
  int unsigned records = 0;
  int unsigned borrows = 0;
  int unsigned wraps = 0;
  int unsigned cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycles++;
      if (cycles > MaxCycles) begin
        $display("TEST FAILED: cycle watchdog after %0d cycles", cycles);
        $fatal(1);
      end
    end
  end

  initial begin
    int unsigned seed;
    winner_t next;
    trig_rec_t want;

    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));

    winner = '0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    for (int unsigned i = 0; i < NumWinners + InterpStages; i++) begin
      @(posedge clk);
      #0.5;
      if (expected.size() == InterpStages) begin
        want = expected.pop_front();
        if (trig !== want) begin
          errors++;
          if (errors <= 10) begin
            $display("mismatch at %0d: got %h want %h", i, trig, want);
          end
        end
        if (want.valid) records++;
      end
      next = i < NumWinners ? random_winner() : '0;
      want = expect_of(next);
      if (next.valid && !next.forced && next.lane == 0) begin
        if (want.ts[TsW-1:FracW] != next.cycle) borrows++;
        if (next.cycle == '0 && want.ts[TsW-1:FracW] == '1) wraps++;
      end
      winner = next;
      expected.push_back(want);
    end

    $display("records %0d, lane 0 borrows %0d, wraps %0d, errors %0d", records, borrows, wraps,
             errors);
    if (errors == 0 && records > NumWinners / 2 && borrows > 0 && wraps > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
