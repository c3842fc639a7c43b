/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Consistency rules of APPLY, written here apart from the model.
function automatic bit set_consistent(tb_set_t s);
  if (s.ha > s.ta || s.hb > s.tb || s.hc > s.tc) return 1'b0;
  if (s.mode == ModeRunt && int'(s.ta) - int'(s.ha) <= int'(s.tb)) return 1'b0;
  if (s.lo > s.hi) return 1'b0;
  if (s.primary >= NumCh || s.clock >= NumCh) return 1'b0;
  if (s.edge_slope > 2 || s.polarity > 2 || s.arming > 2) return 1'b0;
  return 1'b1;
endfunction

function automatic tb_set_t random_set(bit allow_bad);
  tb_set_t     s;
  int unsigned pattern_bits;
  int unsigned pick;
  s = default_set();
  random_levels(s);
  s.mode = $urandom % 4;
  s.edge_slope = $urandom % 3;
  s.polarity = $urandom % 3;
  s.cond = $urandom % 4;
  s.runt_width = $urandom % 2;
  pick = $urandom % 10;
  s.arming = (pick < 5) ? ArmNormal : (pick < 7) ? ArmSingle : ArmAuto;
  s.clock_fall = $urandom % 2;
  s.lo = $urandom % 100;
  s.hi = s.lo + $urandom % 150;
  s.holdoff = ($urandom % 4 == 0) ? $urandom % 64 : 64 + $urandom % 400;
  s.auto_timeout = ($urandom % 5 == 0) ? $urandom % 4 : 20 + $urandom % 300;
  pattern_bits = 1 + $urandom % 16;
  s.mask = 64'({$urandom} & ((32'd1 << pattern_bits) - 1)) | (64'd1 << (pattern_bits - 1));
  s.pattern = {$urandom, $urandom};
  if (s.mode == ModePattern && s.clock == s.primary) s.clock = (s.primary + 1) % NumCh;
  if (allow_bad && $urandom % 6 == 0) begin
    case ($urandom % 6)
      0: s.ha = s.ta + 1 + $urandom % 20;
      1: s.lo = s.hi + 1;
      2: s.primary = NumCh + $urandom % 4;
      3: s.edge_slope = 3;
      4: s.arming = 3;
      default: begin
        s.mode = ModeRunt;
        s.tb = s.ta - s.ha + $urandom % 4;
      end
    endcase
  end
  return s;
endfunction

// RANDOM SETTINGS, WAVEFORMS AND COMMANDS
// Phases of random settings with noisy waveforms and gaps, random commands and register reads in
// between. Every record, response and irq_o cycle is checked by the model.
task automatic random_test();
  tb_set_t     s;
  tb_set_t     active;
  longint      t;
  longint      walk_end;
  int unsigned phases;
  bit          enabled;
  bit          ok;
  logic [31:0] data;
  real         middle;
  if (!$value$plusargs("PHASES=%d", phases)) phases = 40;
  tb_reset();
  adc_start({$urandom, $urandom} & CycleMask, 10.0);
  walk_end = 0;
  enabled = 1'b0;
  active = default_set();
  reg_write(AddrIrqEnable, $urandom & 32'hF);
  for (int phase = 0; phase < phases; phase++) begin
    s = random_set(1'b1);
    ok = set_consistent(s);
    write_set(s);
    apply(ok);
    if (ok) active = s;
    if (!enabled || $urandom % 4 == 0) begin
      enabled = 1'b1;
      enable(1'b1);
    end

    // Waveform of the phase
    for (int ch = 0; ch < NumCh; ch++) u_adc.noise(ch, random_real(0.0, 1.5), seed + phase * 8 + ch);
    t = now_fs() + 2 * TRefFs;
    if (t < walk_end) t = walk_end;
    if (active.mode == ModePattern) begin
      walk_end = serial_frames(active.clock, active.primary, t, 4, active.pattern, 16,
                               6 + $urandom % 10, 10.0, 245.0, $urandom % 3);
    end else begin
      middle = (active.mode == ModeRunt) ? real'(active.tb + active.ta - active.ha) / 2.0 :
          real'(active.ta) - real'(active.ha) / 2.0;
      walk_end = level_walk(active.primary, t, 60, 12.0, middle, 243.0, 2, 150, 4);
    end
    for (int g = $urandom % 3; g > 0; g--) u_adc.gap(next_adc_cycle() + 4 + $urandom % 100, 1 + $urandom % 3);

    // Commands and reads while it runs
    while (now_fs() < walk_end) begin
      wait_cycles(5 + $urandom % 50);
      case ($urandom % 12)
        0: command(1'b0, 1'b1);
        1: if (enabled) command(1'b1, $urandom % 2);
        2: begin
          enabled = !enabled;
          enable(enabled);
        end
        3: reg_write(AddrIrqEnable, $urandom & 32'hF);
        4: reg_write(AddrIrqStatus, $urandom & 32'hF);
        5: reg_read(AddrLastTs0, data);
        6: begin
          reg_read(AddrLastTs1, data);
          reg_read(AddrLastTs2, data);
          reg_read(AddrLastInfo, data);
          reg_read(AddrLastWidth, data);
        end
        7: reg_read(AddrTrigCount + 4 * ($urandom % 3), data);
        8: reg_write(AddrTrigCount + 4 * ($urandom % 3), $urandom, 4'($urandom));
        9: reg_read(AddrIrqStatus, data);
        default: reg_read(AddrStatus, data);
      endcase
    end
  end
  if (!enabled) enable(1'b1);
  run_until(walk_end);
  min_records = 200;
endtask

// DISPATCH
task automatic run_random_test(input string name, inout bit found);
  case (name)
    "trig_random": random_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
