// Test arithmetic mixes 32- and 64-bit counts, which widen with zero extension on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// SETTINGS OF A TEST
typedef struct {
  int unsigned     mode;
  int unsigned     edge_slope;
  int unsigned     polarity;
  int unsigned     cond;
  bit              runt_width;
  int unsigned     arming;
  bit              clock_fall;
  int unsigned     primary;
  int unsigned     clock;
  int unsigned     ta;
  int unsigned     ha;
  int unsigned     tb;
  int unsigned     hb;
  int unsigned     tc;
  int unsigned     hc;
  longint unsigned lo;
  longint unsigned hi;
  longint unsigned holdoff;
  longint unsigned auto_timeout;
  logic [63:0]     pattern;
  logic [63:0]     mask;
} tb_set_t;

function automatic tb_set_t default_set();
  tb_set_t s;
  s.mode = ModeEdge;
  s.edge_slope = SlopeRise;
  s.polarity = SlopeRise;
  s.cond = CondBelow;
  s.runt_width = 1'b0;
  s.arming = ArmNormal;
  s.clock_fall = 1'b0;
  s.primary = 0;
  s.clock = (NumCh > 1) ? 1 : 0;
  s.ta = 128;
  s.ha = 16;
  s.tb = 64;
  s.hb = 8;
  s.tc = 128;
  s.hc = 16;
  s.lo = 0;
  s.hi = WidthMax;
  s.holdoff = 64;
  s.auto_timeout = 32'h0001_0000;
  s.pattern = '0;
  s.mask = '0;
  return s;
endfunction

// Random channels and levels that make a consistent set in every mode.
function automatic void random_levels(ref tb_set_t s);
  s.primary = $urandom % NumCh;
  s.clock = $urandom % NumCh;
  s.ta = 150 + $urandom % 50;
  s.ha = $urandom % 24;
  s.tb = 50 + $urandom % 50;
  s.hb = $urandom % 24;
  s.tc = 100 + $urandom % 60;
  s.hc = $urandom % 30;
endfunction

task automatic write_set(tb_set_t s);
  set_source(s.primary, s.clock);
  set_level(0, s.ta, s.ha);
  set_level(1, s.tb, s.hb);
  set_level(2, s.tc, s.hc);
  set_widths(s.lo, s.hi);
  reg_write(AddrHoldoff, 32'(s.holdoff));
  reg_write(AddrAutoTimeout, 32'(s.auto_timeout));
  set_pattern(s.pattern, s.mask);
  set_mode(s.mode, s.edge_slope, s.polarity, s.cond, s.runt_width, s.arming, s.clock_fall);
endtask

// Reset, stream start on the first call, one APPLY and ENABLE.
task automatic start_engine(tb_set_t s, string dump_name = "", longint unsigned base = 0,
                            bit random_base = 1'b1, real level = 10.0);
  tb_reset();
  if (dump_name != "") dump_open(dump_name);
  if (random_base) base = {$urandom, $urandom} & 64'h0000_FFFF_FFFF_FFFF;
  if (!adc_running) adc_start(base, level);
  write_set(s);
  apply();
  enable(1'b1);
endtask

// STIMULUS
function automatic real random_real(real lo, real hi);
  return lo + (hi - lo) * real'($urandom % 10001) / 10000.0;
endfunction

// Whole samples plus a random part of one, so crossings fall at every phase.
function automatic longint samples_fs(int unsigned samples);
  return longint'(samples) * SampleFs + longint'($urandom % 32'(SampleFs));
endfunction

// Random walk between a low, a middle and a high zone of one channel. The middle zone lies
// between B and the low threshold of A, so visits to it are runts. Returns the end time.
function automatic longint level_walk(int ch, longint t, int steps, real low, real middle,
                                      real high, int unsigned min_dwell, int unsigned max_dwell,
                                      int unsigned max_rise);
  int     zone;
  int     last_zone;
  real    target;
  longint rise;
  last_zone = 0;
  for (int k = 0; k < steps; k++) begin
    do zone = $urandom % 3; while (zone == last_zone);
    last_zone = zone;
    target = (zone == 0) ? low : (zone == 1) ? middle : high;
    target = target + random_real(-4.0, 4.0);
    rise = ($urandom % 4 == 0) ? 0 : samples_fs($urandom % (max_rise + 1));
    u_adc.ramp(ch, t, target, rise);
    t = t + rise + samples_fs(min_dwell + $urandom % (max_dwell - min_dwell + 1));
  end
  return t;
endfunction

// Random serial frames with the pattern placed in each one.
function automatic longint serial_frames(int clock_ch, int data_ch, longint t, int frames,
                                         logic [63:0] pattern, int unsigned pattern_bits,
                                         int unsigned bit_samples, real low, real high,
                                         int unsigned rise_samples);
  logic [63:0] bits;
  int unsigned place;
  longint      bit_fs;
  bit_fs = longint'(bit_samples) * SampleFs + longint'($urandom % 32'(SampleFs));
  for (int f = 0; f < frames; f++) begin
    bits  = {$urandom, $urandom};
    place = $urandom % (64 - pattern_bits + 1);
    for (int b = 0; b < pattern_bits; b++) bits[place+pattern_bits-1-b] = pattern[b];
    u_adc.serial(clock_ch, data_ch, t, bit_fs, bits, 64, low, high,
                 longint'(rise_samples) * SampleFs);
    t = t + 64 * bit_fs + samples_fs(40 + $urandom % 200);
  end
  return t;
endfunction

// Runs the stream until the time t has been sampled.
task automatic run_until(longint t);
  while (u_adc.now_fs() <= t) @(posedge clk);
endtask

// MODE TESTS
// Each run is checked by the model and, from the dumped samples, by the NumPy check.
task automatic mode_test(string name, int unsigned mode, int unsigned choice, int unsigned cond,
                         bit runt_width);
  tb_set_t s;
  longint  t;
  real     middle;
  s = default_set();
  random_levels(s);
  s.mode = mode;
  s.edge_slope = choice;
  s.polarity = choice;
  s.cond = cond;
  s.runt_width = runt_width;
  s.lo = 30 + $urandom % 40;
  s.hi = s.lo + 20 + $urandom % 80;
  s.holdoff = 64 + $urandom % 64;
  start_engine(s, name);
  t = now_fs() + 4 * TRefFs;
  middle = (mode == ModeRunt) ? real'(s.tb + s.ta - s.ha) / 2.0 : real'(s.ta) - real'(s.ha) / 2.0;
  t = level_walk(s.primary, t, (mode == ModeRunt) ? 1000 : 500, 12.0, middle, 243.0, 2, 180, 4);
  run_until(t);
  min_records = 8;
endtask

// Serial settings use the clock channel beside the primary one, which the set must name too.
task automatic serial_test(string name, bit clock_fall);
  tb_set_t s;
  longint  t;
  s = default_set();
  random_levels(s);
  s.clock = (s.primary + 1) % NumCh;
  s.mode = ModePattern;
  s.clock_fall = clock_fall;
  s.holdoff = 64 + $urandom % 64;
  s.pattern = 64'({$urandom} & 32'h0000_0FFF);
  s.mask = 64'h0000_0000_0000_0FFF;
  start_engine(s, name);
  t = now_fs() + 4 * TRefFs;
  t = serial_frames(s.clock, s.primary, t, 16, s.pattern, 12, 8 + $urandom % 8, 10.0, 245.0,
                    $urandom % 3);
  run_until(t);
  min_records = 10;
endtask

// DISPATCH
task automatic run_modes_test(input string name, inout bit found);
  case (name)
    "trig_edge_rise": mode_test(name, ModeEdge, SlopeRise, 0, 0);
    "trig_edge_fall": mode_test(name, ModeEdge, SlopeFall, 0, 0);
    "trig_edge_either": mode_test(name, ModeEdge, SlopeEither, 0, 0);
    "trig_width_below": mode_test(name, ModeWidth, SlopeRise, CondBelow, 0);
    "trig_width_above": mode_test(name, ModeWidth, SlopeFall, CondAbove, 0);
    "trig_width_inside": mode_test(name, ModeWidth, SlopeEither, CondInside, 0);
    "trig_width_outside": mode_test(name, ModeWidth, SlopeFall, CondOutside, 0);
    "trig_runt_pos": mode_test(name, ModeRunt, SlopeRise, 0, 0);
    "trig_runt_neg": mode_test(name, ModeRunt, SlopeFall, 0, 0);
    "trig_runt_either": mode_test(name, ModeRunt, SlopeEither, 0, 0);
    "trig_runt_below": mode_test(name, ModeRunt, SlopeRise, CondBelow, 1);
    "trig_runt_above": mode_test(name, ModeRunt, SlopeFall, CondAbove, 1);
    "trig_runt_inside": mode_test(name, ModeRunt, SlopeEither, CondInside, 1);
    "trig_runt_outside": mode_test(name, ModeRunt, SlopeEither, CondOutside, 1);
    "trig_serial_rise": serial_test(name, 1'b0);
    "trig_serial_fall": serial_test(name, 1'b1);
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
