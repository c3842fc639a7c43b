// ADC model of the trigger engine: piecewise-linear waveforms sampled to 8-bit codes.
module ctdc_trig_adc_bfm
  import ctdc_pkg::cyc_t;
  import ctdc_trig_pkg::word_t;
#(
    parameter int unsigned NumCh = 4
) (
    input  logic              clk_i,
    output logic              adc_valid_o,
    output cyc_t              adc_cycle_o,
    output word_t [NumCh-1:0] adc_word_o
);

  timeunit 1fs; timeprecision 1fs;

  localparam longint TRefFs = 64'd2_222_222;
  localparam int unsigned Lanes = ctdc_trig_pkg::Lanes;
  localparam int unsigned SampleW = ctdc_trig_pkg::SampleW;
  localparam real CodeMax = real'((1 << SampleW) - 1);
  localparam longint unsigned CycleMask = (64'd1 << ctdc_pkg::CycW) - 1;
  localparam real TwoPi = 6.283185307179586;
  localparam longint HistoryWords = 4;  // points kept behind the next word
  localparam int unsigned LaneW = ctdc_trig_pkg::LaneW;
  localparam longint unsigned IndexMask = (64'd1 << (ctdc_pkg::CycW + LaneW)) - 1;

  typedef struct {
    longint t_fs;
    real    value;
  } point_t;

  typedef struct {
    longint unsigned first;
    int unsigned     count;
  } gap_t;

  // STATE
  bit started = 1'b0;
  longint unsigned base_cycle_q = 0;
  longint unsigned next_index = 0;  // words presented since start
  point_t points[NumCh][$];
  int cursor[NumCh];  // segment of the latest sample
  gap_t gaps[$];
  real noise_rms[NumCh];
  longint unsigned noise_state[NumCh];
  bit noise_spare_ok[NumCh];
  real noise_spare[NumCh];
  int dump_fd = 0;
  bit pattern_on = 1'b0;  // samples from pattern_value() instead of the waveforms
  int unsigned every = 1;  // one word presented every this many cycles
  int unsigned wait_left = 0;  // cycles without a word before the next one
  int unsigned pause_extra[longint unsigned];  // further cycles without a word before a word

  initial begin
    adc_valid_o = 1'b0;
    adc_cycle_o = '0;
    adc_word_o  = '0;
    for (int ch = 0; ch < NumCh; ch++) begin
      cursor[ch] = 0;
      noise_rms[ch] = 0.0;
      noise_state[ch] = 0;
      noise_spare_ok[ch] = 1'b0;
      noise_spare[ch] = 0.0;
    end
  end

  // TIME BASE
  function automatic longint index_time(longint unsigned index, int lane);
    return longint'(index) * TRefFs + (longint'(lane) * TRefFs) / Lanes;
  endfunction

  function automatic longint sample_time(longint unsigned cycle, int lane);
    return index_time((cycle - base_cycle_q) & CycleMask, lane);
  endfunction

  function automatic longint now_fs();
    return index_time(next_index, 0);
  endfunction

  // WAVEFORMS
  function automatic bit check_ch(int ch);
    if (ch < 0 || ch >= int'(NumCh)) begin
      $error("%m: channel %0d out of range", ch);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // The same operation order is used by the NumPy check, so both agree to the last bit.
  function automatic real interpolate(point_t from, point_t to, longint t_fs);
    if (to.t_fs == from.t_fs) return to.value;
    return from.value + (to.value - from.value) * real'(t_fs - from.t_fs) / real'(to.t_fs - from.t_fs);
  endfunction

  // Exact from HistoryWords words before the next word on, where older points are dropped
  function automatic real value_at(int ch, longint t_fs);
    int low;
    int high;
    int middle;
    if (!check_ch(ch)) return 0.0;
    if (points[ch].size() == 0) return 0.0;
    if (t_fs < points[ch][0].t_fs) return points[ch][0].value;
    high = points[ch].size() - 1;
    if (t_fs >= points[ch][high].t_fs) return points[ch][high].value;

    // last point at or before t_fs
    low = 0;
    while (low < high - 1) begin
      middle = (low + high) / 2;
      if (points[ch][middle].t_fs <= t_fs) low = middle;
      else high = middle;
    end
    return interpolate(points[ch][low], points[ch][low+1], t_fs);
  endfunction

  // Values are kept as printed in the dump, so the dump rebuilds every sample exactly.
  function automatic void add_point(int ch, longint t_fs, real value);
    point_t entry;
    string  text;
    int     size;
    size = points[ch].size();
    if (size != 0 && t_fs < points[ch][size-1].t_fs) begin
      $error("%m: channel %0d point at %0d fs before the last one at %0d fs", ch, t_fs,
             points[ch][size-1].t_fs);
      return;
    end
    text = $sformatf("%.6f", value);
    entry.t_fs = t_fs;
    entry.value = text.atoreal();
    if (size != 0 && points[ch][size-1].t_fs == t_fs && points[ch][size-1].value == entry.value) begin
      return;
    end
    points[ch].push_back(entry);
    if (dump_fd != 0) $fwrite(dump_fd, "p %0d %0d %s\n", ch, t_fs, text);
  endfunction

  // A point after a flat tail would tilt the samples already drawn, so the tail is pinned
  // just before the next sample first.
  function automatic void point(int ch, longint t_fs, real v);
    int size;
    if (!check_ch(ch)) return;
    if (t_fs < now_fs()) begin
      $error("%m: channel %0d point at %0d fs, already sampled up to %0d fs", ch, t_fs, now_fs());
      return;
    end
    size = points[ch].size();
    if (next_index != 0 && size != 0 && points[ch][size-1].t_fs < now_fs() - 1) begin
      add_point(ch, now_fs() - 1, points[ch][size-1].value);
    end
    add_point(ch, t_fs, v);
  endfunction

  // A second hold at the same time overrides the first.
  function automatic void hold(int ch, real v);
    int size;
    if (!check_ch(ch)) return;
    size = points[ch].size();
    if (size == 0 || points[ch][size-1].t_fs == now_fs()) begin
      add_point(ch, now_fs(), v);
      return;
    end
    if (points[ch][size-1].t_fs > now_fs() - 1) begin
      $error("%m: channel %0d hold at %0d fs while a point at %0d fs is pending", ch, now_fs(),
             points[ch][size-1].t_fs);
      return;
    end
    add_point(ch, now_fs() - 1, points[ch][size-1].value);
    add_point(ch, now_fs(), v);
  endfunction

  function automatic void ramp(int ch, longint t_fs, real v_to, longint rise_fs);
    real v_from;
    if (!check_ch(ch)) return;
    v_from = value_at(ch, t_fs);
    point(ch, t_fs, v_from);
    point(ch, t_fs + ((rise_fs > 0) ? rise_fs : 1), v_to);
  endfunction

  // The width must be at least the rise time.
  function automatic void pulse(int ch, longint t_fs, longint width_fs, real v_top,
                                longint rise_fs);
    real v_base;
    if (!check_ch(ch)) return;
    v_base = value_at(ch, t_fs);
    ramp(ch, t_fs, v_top, rise_fs);
    ramp(ch, t_fs + width_fs, v_base, rise_fs);
  endfunction

  // Edges are placed in time order, so clock and data may share a channel. The rise time must
  // be at most half a bit.
  function automatic void serial(int clk_ch, int data_ch, longint t0_fs, longint bit_fs,
                                 logic [63:0] bits, int count, real v_lo, real v_hi,
                                 longint rise_fs);
    longint bit_start;
    real    level;
    if (!check_ch(clk_ch) || !check_ch(data_ch)) return;
    if (count < 0 || count > 64) begin
      $error("%m: serial count %0d outside 0 to 64", count);
      return;
    end
    for (int j = 0; j < count; j++) begin
      bit_start = t0_fs + longint'(j) * bit_fs;
      level = bits[j] ? v_hi : v_lo;
      if (j == 0 || bits[j] != bits[j-1]) ramp(data_ch, bit_start, level, rise_fs);
      ramp(clk_ch, bit_start, v_lo, rise_fs);
      ramp(clk_ch, bit_start + bit_fs / 2, v_hi, rise_fs);
    end
    if (count > 0) ramp(clk_ch, t0_fs + longint'(count) * bit_fs, v_lo, rise_fs);
  endfunction

  // NOISE
  function automatic longint unsigned next_random(int ch);
    longint unsigned z;
    noise_state[ch] += 64'h9E37_79B9_7F4A_7C15;
    z = noise_state[ch];
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Uniform in (0, 1], so the logarithm below stays finite
  function automatic real next_uniform(int ch);
    return real'((next_random(ch) >> 11) + 1) / 9007199254740992.0;
  endfunction

  function automatic real next_gauss(int ch);
    real radius;
    real angle;
    if (noise_spare_ok[ch]) begin
      noise_spare_ok[ch] = 1'b0;
      return noise_spare[ch];
    end
    radius = $sqrt(-2.0 * $ln(next_uniform(ch)));
    angle = TwoPi * next_uniform(ch);
    noise_spare[ch] = radius * $sin(angle);
    noise_spare_ok[ch] = 1'b1;
    return radius * $cos(angle);
  endfunction

  function automatic void noise(int ch, real rms_codes, int unsigned seed);
    if (!check_ch(ch)) return;
    noise_rms[ch] = rms_codes;
    noise_state[ch] = {32'(seed), 32'(ch)};
    noise_spare_ok[ch] = 1'b0;
  endfunction

  // PATTERN
  // Every sample is a byte of a hash of its absolute index (32 x cycle + lane) and its channel,
  // so a few neighbouring samples name their place in the stream.
  function automatic logic [SampleW-1:0] pattern_value(longint unsigned index, int ch);
    longint unsigned z;
    z = ((index & IndexMask) << 3) + longint'(ch & 7) + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 33)) * 64'hFF51_AFD7_ED55_8CCD;
    z = (z ^ (z >> 33)) * 64'hC4CE_B9FE_1A85_EC53;
    z = z ^ (z >> 33);
    return z[SampleW-1:0];
  endfunction

  function automatic void pattern(bit on);
    pattern_on = on;
  endfunction

  // CYCLE JUMPS
  // The next word carries next_cycle, and the words after it count on from there.
  function automatic void jump(longint unsigned next_cycle);
    base_cycle_q = (next_cycle - next_index) & CycleMask;
    if (dump_fd != 0) $fwrite(dump_fd, "jump %0d %0d\n", next_index, base_cycle_q);
  endfunction

  function automatic longint unsigned next_cycle();
    return (base_cycle_q + next_index) & CycleMask;
  endfunction

  // PAUSED WORDS
  // Words as the decimator sends them: the next word in the coming cycle, then one word each
  // given number of cycles, with adc_valid_o low and the last word held in between. A pace of
  // 1 is the plain stream.
  function automatic void pace(int unsigned cycles);
    every = (cycles == 0) ? 1 : cycles;
    wait_left = 0;
    pause_extra.delete();
  endfunction

  // The word with this cycle comes the given number of cycles later than its pace.
  function automatic void pause(longint unsigned word_cycle, int unsigned cycles);
    if (cycles != 0) pause_extra[word_cycle & CycleMask] = cycles;
  endfunction

  function automatic void pause_clear();
    pause_extra.delete();
  endfunction

  // Cycles before the next word is presented, 0 when it is presented in the coming cycle
  function automatic int unsigned next_wait();
    longint unsigned cycle;
    cycle = (base_cycle_q + next_index) & CycleMask;
    if (wait_left == 0 && pause_extra.exists(cycle)) return pause_extra[cycle];
    return wait_left;
  endfunction

  // GAPS
  function automatic void gap(longint unsigned first_cycle, int unsigned count);
    gap_t entry;
    entry.first = first_cycle & CycleMask;
    entry.count = count;
    if (count != 0) gaps.push_back(entry);
  endfunction

  // A gap is dropped once its last word has been presented.
  function automatic bit in_gap(longint unsigned cycle);
    longint unsigned offset;
    bit              hit;
    hit = 1'b0;
    for (int i = gaps.size() - 1; i >= 0; i--) begin
      offset = (cycle - gaps[i].first) & CycleMask;
      if (offset < longint'(gaps[i].count)) begin
        hit = 1'b1;
        if (offset == longint'(gaps[i].count) - 1) gaps.delete(i);
      end
    end
    return hit;
  endfunction

  // DUMP
  function automatic void dump_open(string path);
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = $fopen(path, "w");
    if (dump_fd == 0) begin
      $error("%m: cannot open %s", path);
      return;
    end
    if (started) $fwrite(dump_fd, "base %0d %0d\n", base_cycle_q, TRefFs);
    for (int ch = 0; ch < NumCh; ch++) begin
      foreach (points[ch][i]) begin
        $fwrite(dump_fd, "p %0d %0d %.6f\n", ch, points[ch][i].t_fs, points[ch][i].value);
      end
    end
  endfunction

  function automatic void dump_close();
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;
  endfunction

  // START
  function automatic void start(longint unsigned base_cycle);
    started = 1'b1;
    base_cycle_q = base_cycle & CycleMask;
    next_index = 0;
    if (dump_fd != 0) $fwrite(dump_fd, "base %0d %0d\n", base_cycle_q, TRefFs);
  endfunction

  // SAMPLING
  function automatic void prune(int ch, longint keep_from_fs);
    while (cursor[ch] > 0 && points[ch][1].t_fs <= keep_from_fs) begin
      void'(points[ch].pop_front());
      cursor[ch]--;
    end
  endfunction

  function automatic logic [SampleW-1:0] draw(int ch, longint t_fs);
    real v;
    real code;
    int  at;
    if (points[ch].size() == 0) add_point(ch, t_fs, 0.0);
    at = cursor[ch];
    while (at + 1 < points[ch].size() && points[ch][at+1].t_fs <= t_fs) at++;
    cursor[ch] = at;
    if (at + 1 == points[ch].size() || t_fs < points[ch][at].t_fs) v = points[ch][at].value;
    else v = interpolate(points[ch][at], points[ch][at+1], t_fs);
    if (noise_rms[ch] != 0.0) v = v + noise_rms[ch] * next_gauss(ch);
    code = $floor(v + 0.5);
    if (code < 0.0) code = 0.0;
    if (code > CodeMax) code = CodeMax;
    return SampleW'(int'(code));
  endfunction

  always @(negedge clk_i) begin
    longint unsigned                     cycle;
    logic                                valid;
    word_t           [        NumCh-1:0] word;
    logic            [Lanes*SampleW-1:0] text_order;
    string                               line;
    if (started) begin
      cycle = (base_cycle_q + next_index) & CycleMask;
      if (wait_left == 0 && pause_extra.exists(cycle)) begin
        wait_left = pause_extra[cycle];
        pause_extra.delete(cycle);
      end
      if (wait_left != 0) begin
        wait_left--;
        adc_valid_o <= 1'b0;
      end else begin
        valid = !in_gap(cycle);
        for (int ch = 0; ch < NumCh; ch++) begin
          prune(ch, now_fs() - HistoryWords * TRefFs);
          for (int lane = 0; lane < Lanes; lane++) begin
            word[ch][lane] = draw(ch, index_time(next_index, lane));
            if (pattern_on) word[ch][lane] = pattern_value((cycle << LaneW) + lane, ch);
          end
        end
        adc_valid_o <= valid;
        adc_cycle_o <= cyc_t'(cycle);
        adc_word_o  <= word;
        if (dump_fd != 0) begin
          line = $sformatf("w %012h %0d", cycle, valid);
          for (int ch = 0; ch < NumCh; ch++) begin
            for (int lane = 0; lane < Lanes; lane++) begin
              text_order[(Lanes-1-lane)*SampleW+:SampleW] = word[ch][lane];
            end
            line = {line, $sformatf(" %064h", text_order)};
          end
          $fwrite(dump_fd, "%s\n", line);
        end
        next_index++;
        wait_left = every - 1;
      end
    end
  end

endmodule
