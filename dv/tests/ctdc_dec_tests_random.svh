/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// RANDOM
// Settings, gaps, jumps both ways, wraps, ENABLE toggles, resets, register traffic and
// triggers mixed at random. +ROUNDS sets the number of actions.
task automatic random_test();
  int unsigned     rounds;
  int unsigned     m;
  int unsigned     k;
  int unsigned     d;
  int unsigned     action;
  longint unsigned c;
  longint          n;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 150;
  dump_start(test_name);
  start_run(2, 2, random_base());
  k = 2;
  u_trig.junk = 1'b1;
  for (int unsigned round = 0; round < rounds; round++) begin
    d = 1 << k;
    random_triggers(cyc + 2, cyc + 120, 15);
    action = $urandom % 100;
    if (u_sb.verbose) tb_info($sformatf("action %0d, word %012h", action, word_at(cyc)));
    if (action < 15) begin
      // new setting
      m = $urandom % 3;
      k = ($urandom % 8 == 0) ? 9 + $urandom % 3 : $urandom % 7;
      if (m == 1 && k == 0) k = 1;
      enable(1'b0);
      set_dec(mode_of(m), k);
      enable(1'b1);
    end else if (action < 30) begin
      adc_gap(word_at(cyc + 3 + $urandom % 40), 1 + $urandom % 6);
    end else if (action < 45) begin
      // jump forward or back by up to three intervals, or onto an interval's first word
      n = cyc + 2 + $urandom % 20;
      c = word_at(n);
      case ($urandom % 3)
        0: c = c + 1 + $urandom % (3 * d);
        1: c = c - 1 - $urandom % (3 * d);
        default: c = ((c >> k) + $urandom % 5 - 2) << k;
      endcase
      if (u_sb.verbose) tb_info($sformatf("jump in cycle %0d to %012h", n, c & CycMask));
      adc_jump_at(n, c & CycMask);
    end else if (action < 50) begin
      // near the wrap, to cross it
      adc_jump_at(cyc + 2, (CycMask - 32 * d - $urandom % 64) & CycMask);
    end else if (action < 60) begin
      enable(1'b0);
      wait_cycles($urandom % (2 * d + 4));
      enable(1'b1);
    end else if (action < 63) begin
      tb_reset(2 + $urandom % 3);
      reg_write(AddrIrqEnable, 32'h3);
      m = $urandom % 3;
      k = 1 + $urandom % 6;
      set_dec(mode_of(m), k);
      enable(1'b1);
    end else if (action < 73) begin
      read_status();
      read_counters();
    end else if (action < 78) begin
      reg_access(1'b1, AddrIrqStatus, $urandom, 4'($urandom));
      reg_access(1'b1, AddrCounters + 12'(4 * ($urandom % NumCnt)), $urandom, 4'($urandom));
      reg_access(1'b1, ($urandom % 2) ? AddrMode : AddrK, $urandom % 4);
    end else if (action < 85) begin
      fill = fill_e'($urandom % 5);
      ramp_shift = $urandom % 8;
      fill_low = 8'($urandom);
      fill_high = 8'($urandom);
      fill_at = ({16'd0, word_at(cyc + 20)} << 5) + $urandom % 512;
    end
    wait_cycles(20 + $urandom % (100 + 2 * d));
  end
  enable(1'b0);
  wait_cycles(20);
  read_status();
  read_counters();
  min_words = rounds / 2;
  min_lanes = rounds;
  dump_check();
endtask

task automatic run_random_test(input string name, inout bit found);
  case (name)
    "dec_random": random_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
