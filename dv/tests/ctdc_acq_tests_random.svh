/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Waits end_cycle neither trigger model holds an event and every record presented has been judged.
task automatic triggers_quiet();
  while (u_trig.pending() != 0 || u_tdc.pending() != 0) @(posedge clk);
  wait_cycles(JudgeLag + 4);
endtask

// Random register traffic for a number of cycles: reads of every kind, RD_MASK, IRQ_ENABLE and
// W1C writes, counter clears, and CLEAR, whose answer the model decides.
task automatic register_churn(int unsigned cycles);
  longint end_cycle;
  end_cycle = cyc + cycles;
  while (cyc < end_cycle) begin
    case ($urandom % 12)
      0, 1, 2: reg_access(1'b0, AddrStatus);
      3: reg_access(1'b0, AddrIrqStatus);
      4: reg_access(1'b0, AddrCounters + 4 * ($urandom % NumCnt));
      5: reg_access(1'b1, AddrRdMask, $urandom % (1 << NumCh), 4'($urandom));
      6: reg_access(1'b1, AddrIrqEnable, $urandom, 4'($urandom));
      7: reg_access(1'b1, AddrIrqStatus, $urandom, 4'($urandom));
      8: if ($urandom % 4 == 0) reg_access(1'b1, AddrCounters + 4 * ($urandom % NumCnt), $urandom);
      9: if ($urandom % 8 == 0) reg_access(1'b1, AddrCmd, 32'h1);
      10: reg_access(1'b0, AddrId + 4 * ($urandom % 16));
      default: wait_cycles($urandom % 20);
    endcase
  end
endtask

// RANDOM
// Phases of random layouts (some inconsistent), sources, lags, gaps, jumps, backpressure,
// ENABLE and RD_ENABLE changes and register traffic.
task automatic random_test();
  int unsigned     phases;
  int unsigned     k;
  int unsigned     sw;
  int unsigned     rec;
  int unsigned     pre;
  int unsigned     delay;
  int unsigned     lag;
  int unsigned     source;  // 0 engine-record model, 1 trigger engine, 2 TDC
  int unsigned     ch;
  longint unsigned count;
  longint unsigned word;
  bit              ok;
  start_run(random_base());
  if (!$value$plusargs("PHASES=%d", phases)) phases = 14;
  for (int phase = 0; phase < int'(phases); phase++) begin
    // Layout
    k = 3 + $urandom % 7;
    sw = 1 << k;
    rec = 32 * (1 + $urandom % ((sw - 1 < 12) ? sw - 1 : 12));
    pre = ($urandom % 3 == 0) ? 0 : $urandom % (rec + 1);
    count = ($urandom % 4 == 0) ? 1 + $urandom % 6 : 0;
    source = $urandom % 3;
    ch = $urandom % NumTdc;
    case (source)
      0: lag = 2 + $urandom % 60;
      1: lag = EngLag;
      default: lag = TdcLag + $urandom % 20;
    endcase
    delay = lag + 5;
    if ($urandom % 4 == 0) delay = (lag + 5 + $urandom % 8 > 127) ? 127 : lag + 5 + $urandom % 8;
    if (delay < 5 && $urandom % 2 == 0) delay = $urandom % 5;
    if ($urandom % 6 == 0) begin
      // one inconsistent setting, refused by ENABLE
      case ($urandom % 4)
        0: k = ($urandom % 2 == 0) ? 2 : 10;
        1: rec = rec + 16;
        2: pre = rec + 1 + $urandom % 40;
        default: rec = sw * 32;
      endcase
    end
    ok = layout_consistent(k, pre, rec, source == 2, ch);

    engine_enable(1'b0);
    triggers_quiet();
    use_engine = (source == 1);
    set_layout(k, pre, rec, count, delay, source == 2, ch);
    if ($urandom % 3 == 0) adc_jump(next_word() + ($urandom % 2 == 0 ? 5000 : 64'hFFFF_FFFF_F000));
    ctrl(1'b1, $urandom % 4 != 0, !ok);
    if (!ok) begin
      reg_write(AddrStatus, 32'h100, 4'b0010);
      reg_write(AddrIrqStatus, 32'h8);
      continue;
    end
    tb_info($sformatf("phase %0d: SEG_LOG2 %0d PRE %0d REC %0d REC_COUNT %0d DELAY %0d source %0d lag %0d",
                      phase, k, pre, rec, count, delay, source, lag));

    // Backpressure
    case ($urandom % 4)
      0: set_ready(100);
      1: set_ready(30 + $urandom % 60);
      2: begin
        set_ready(100);
        u_axis.stall_pct = 2;
        u_axis.stall_max = 200;
      end
      default: begin
        set_ready(80);
        u_axis.hold_low(500 + $urandom % 1500);
      end
    endcase

    // Traffic
    if (source == 1) begin
      engine_setup(64 + $urandom % (64 * sw), 100 + $urandom % 56);
      engine_enable(1'b1);
    end
    wait_cycles(delay + 10 + $urandom % (2 * sw));
    word = next_word() + lag + 10;
    for (int chunk = 0; chunk < 4; chunk++) begin
      if (source != 1) begin
        word = place_triggers(word, 8 + $urandom % 10, 1 + $urandom % (rec / 32 + 2),
                              rec / 32 + 4 + $urandom % (2 * sw), lag,
                              ($urandom % 3 == 0) ? 1 + $urandom % (sw + 4) : 0, source == 2,
                              ch);
      end
      if ($urandom % 3 == 0) begin
        for (int g = 0; g < 3; g++) adc_gap(next_word() + 20 + $urandom % 200, 1 + $urandom % 4);
      end
      register_churn(200 + $urandom % 400);
      if ($urandom % 5 == 0) begin
        ctrl(1'b0, 1'b1);
        wait_cycles($urandom % 40);
        ctrl(1'b1, 1'b1);
      end
      if ($urandom % 6 == 0) begin
        reg_access(1'b1, AddrCtrl, {30'd0, 1'b1, 1'b1});
      end
    end
    engine_enable(1'b0);
    ctrl(1'b0, 1'b1);
    u_axis.stall_pct = 0;
    u_axis.stall_until = -1;
    set_ready(100);
    triggers_quiet();
    drain();
    read_counters();
    read_status();
  end
  min_records = 40;
endtask

task automatic run_random_test(input string name, inout bit found);
  case (name)
    "acq_random": random_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
