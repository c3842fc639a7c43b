// Self-test of the trigger engine's ADC model against waveforms built here.
module tb_ctdc_trig_bfm;
  import ctdc_pkg::cyc_t;
  import ctdc_trig_pkg::word_t;

  timeunit 1fs; timeprecision 1fs;

  localparam int unsigned NumCh = 4;
  localparam int unsigned Lanes = 32;
  localparam longint TRefFs = 64'd2_222_222;
  localparam longint unsigned CycleSpan = 64'd1 << 48;
  localparam longint unsigned Base = CycleSpan - 40;  // wraps 40 words in
  localparam int unsigned RunWords = 240;
  localparam int unsigned MaxCycles = 400;

  // Serial frame on channels 2 (clock) and 3 (data)
  localparam logic [63:0] Frame = 64'h0000_0000_0000_0B5D;
  localparam int FrameBits = 13;
  localparam longint BitFs = 1_000_000;
  localparam longint SerialRiseFs = 100_000;
  localparam real SerialLo = 30.0;
  localparam real SerialHi = 210.0;

  // Noise on channel 1 at the end
  localparam real NoiseLevel = 128.0;
  localparam real NoiseRms = 2.5;
  localparam int unsigned NoiseWords = 120;

  typedef struct {
    longint t_fs;
    real    value;
  } model_point_t;

  typedef struct {
    logic              valid;
    cyc_t              cycle;
    word_t [NumCh-1:0] word;
  } capture_t;

  // CLOCK AND MODEL
  logic clk = 1'b0;
  logic adc_valid;
  cyc_t adc_cycle;
  word_t [NumCh-1:0] adc_word;

  always #(TRefFs / 2) clk = !clk;

  ctdc_trig_adc_bfm #(
      .NumCh(NumCh)
  ) u_adc (
      .clk_i      (clk),
      .adc_valid_o(adc_valid),
      .adc_cycle_o(adc_cycle),
      .adc_word_o (adc_word)
  );

  // EXPECTED WAVEFORMS
  model_point_t model[NumCh][$];
  longint unsigned gap_cycles[$];
  bit noisy[NumCh];
  int errors = 0;
  int checked = 0;

  function automatic void expect_point(int ch, longint t_fs, real value);
    model_point_t entry;
    entry.t_fs  = t_fs;
    entry.value = value;
    model[ch].push_back(entry);
  endfunction

  function automatic real expected_value(int ch, longint t_fs);
    real slope;
    if (model[ch].size() == 0) return 0.0;
    if (t_fs < model[ch][0].t_fs) return model[ch][0].value;
    for (int i = model[ch].size() - 1; i >= 0; i--) begin
      if (model[ch][i].t_fs <= t_fs) begin
        if (i == model[ch].size() - 1) return model[ch][i].value;
        slope = (model[ch][i+1].value - model[ch][i].value)
            / real'(model[ch][i+1].t_fs - model[ch][i].t_fs);
        return model[ch][i].value + slope * real'(t_fs - model[ch][i].t_fs);
      end
    end
    return 0.0;
  endfunction

  function automatic int expected_code(real value);
    int code;
    code = int'($floor(value + 0.5));
    if (code < 0) code = 0;
    if (code > 255) code = 255;
    return code;
  endfunction

  // A value on a ramp within rounding noise of a half code may round either way. An exact half
  // must round up.
  function automatic bit code_ok(int code, real value);
    real above;
    above = value - $floor(value);
    if (above == 0.5 || above < 0.5 - 1e-9 || above > 0.5 + 1e-9) begin
      return code == expected_code(value);
    end
    return code == expected_code(value - 1e-9) || code == expected_code(value + 1e-9);
  endfunction

  // Time of lane k of the word at distance words from the base, straight from the definition
  function automatic longint lane_time(longint unsigned distance, int lane);
    return ((longint'(distance) * 32 + lane) * TRefFs) / 32;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %s", message);
  endfunction

  // CAPTURE AND CHECK
  capture_t captured[$];
  longint unsigned distance = 0;
  bit running = 1'b0;
  real noise_sum = 0.0;
  real noise_square = 0.0;
  int noise_count = 0;

  function automatic void check_word(capture_t word);
    longint t_fs;
    real    value;
    real    bfm_value;
    int     code;
    cyc_t   cycle_expected;
    bit     valid_expected;
    cycle_expected = cyc_t'((Base + distance) % CycleSpan);
    if (word.cycle !== cycle_expected) begin
      fail($sformatf("word %0d: cycle %h, expected %h", distance, word.cycle, cycle_expected));
    end
    valid_expected = 1'b1;
    foreach (gap_cycles[i]) if (gap_cycles[i] == longint'(cycle_expected)) valid_expected = 1'b0;
    if (word.valid !== valid_expected) begin
      fail($sformatf("word %0d: valid %b, expected %b", distance, word.valid, valid_expected));
    end
    if (lane_time(distance, 0) != u_adc.sample_time(64'(cycle_expected), 0)) begin
      fail($sformatf(
           "word %0d: sample_time %0d, expected %0d",
           distance,
           u_adc.sample_time(
               64'(cycle_expected), 0
           ),
           lane_time(
               distance, 0
           )
           ));
    end
    for (int ch = 0; ch < NumCh; ch++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        t_fs = lane_time(distance, lane);
        code = int'(word.word[ch][lane]);
        if (noisy[ch]) begin
          value = real'(code) - NoiseLevel;
          noise_sum += value;
          noise_square += value * value;
          noise_count++;
          continue;
        end
        value = expected_value(ch, t_fs);
        bfm_value = u_adc.value_at(ch, t_fs);
        if (bfm_value - value > 1e-9 || value - bfm_value > 1e-9) begin
          fail($sformatf(
               "word %0d channel %0d lane %0d: value_at %f, expected %f",
               distance,
               ch,
               lane,
               bfm_value,
               value
               ));
        end
        if (!code_ok(code, value)) begin
          fail($sformatf(
               "word %0d channel %0d lane %0d at %0d fs: code %0d, expected %0d (%f)",
               distance,
               ch,
               lane,
               t_fs,
               code,
               expected_code(
                   value
               ),
               value
               ));
        end
        checked++;
      end
    end
  endfunction

  always @(posedge clk) begin
    capture_t word;
    if (running) begin
      word.valid = adc_valid;
      word.cycle = adc_cycle;
      word.word  = adc_word;
      check_word(word);
      captured.push_back(word);
      distance++;
    end else if (adc_valid !== 1'b0) begin
      fail("valid high before start");
    end
  end

  // DUMP READBACK
  function automatic string lanes_text(word_t word);
    string text;
    text = "";
    for (int lane = 0; lane < Lanes; lane++) text = {text, $sformatf("%02h", word[lane])};
    return text;
  endfunction

  task automatic check_dump(string path);
    int fd;
    int fields;
    int base_lines;
    int words;
    int points;
    string line;
    string key;
    string hex[NumCh];
    longint unsigned number;
    longint t_fs;
    longint last_t[NumCh];
    int ch;
    int valid;
    real value;
    for (int i = 0; i < NumCh; i++) last_t[i] = -(64'sd1 <<< 62);
    base_lines = 0;
    words = 0;
    points = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read back %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      fields = $sscanf(line, "%s", key);
      if (key == "base") begin
        fields = $sscanf(line, "base %d %d", number, t_fs);
        if (fields != 2 || number != Base || t_fs != TRefFs) fail($sformatf("dump line: %s", line));
        if (words != 0) fail("base line after a word");
        base_lines++;
      end else if (key == "p") begin
        fields = $sscanf(line, "p %d %d %f", ch, t_fs, value);
        if (fields != 3 || ch < 0 || ch >= NumCh) begin
          fail($sformatf("dump line: %s", line));
          continue;
        end
        if (t_fs < last_t[ch]) fail($sformatf("channel %0d points out of order: %s", ch, line));
        last_t[ch] = t_fs;
        if (expected_value(
                ch, t_fs
            ) - value > 1e-6 || value - expected_value(
                ch, t_fs
            ) > 1e-6) begin
          fail($sformatf("point off the waveform (%f expected): %s", expected_value(ch, t_fs), line
               ));
        end
        points++;
      end else if (key == "w") begin
        fields =
            $sscanf(line, "w %h %d %s %s %s %s", number, valid, hex[0], hex[1], hex[2], hex[3]);
        if (fields != 2 + NumCh || words >= captured.size()) begin
          fail($sformatf("dump line: %s", line));
          continue;
        end
        if (number != 64'(captured[words].cycle) || valid != int'(captured[words].valid)) begin
          fail($sformatf("dump word %0d: %s", words, line));
        end
        for (int i = 0; i < NumCh; i++) begin
          if (hex[i].len() != 64 || hex[i].tolower() != lanes_text(captured[words].word[i])) begin
            fail($sformatf(
                 "dump word %0d channel %0d: %s, expected %s",
                 words,
                 i,
                 hex[i],
                 lanes_text(
                     captured[words].word[i]
                 )
                 ));
          end
        end
        words++;
      end else begin
        fail($sformatf("dump line not understood: %s", line));
      end
    end
    $fclose(fd);
    if (base_lines != 1) fail($sformatf("%0d base lines in the dump", base_lines));
    if (words != captured.size())
      fail($sformatf("%0d words dumped, %0d presented", words, captured.size()));
    if (points < 20) fail($sformatf("only %0d points dumped", points));
    $display("dump: %0d words, %0d points read back", words, points);
  endtask

  // STIMULUS
  initial begin
    string           dump_path;
    int unsigned     seed;
    longint          t_ramp;
    longint          t_step;
    longint          t_pulse;
    longint          t_low;
    longint          t_serial;
    longint          bit_start;
    real             mean;
    real             rms;
    real             rms_expected;
    logic            data_prev;
    real             levels       [8];
    real             level;
    int              step_lanes   [5] = '{2, 6, 9, 15, 31};
    longint unsigned step_word;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("DUMP=%s", dump_path)) begin
      void'($system("mkdir -p build"));
      dump_path = $sformatf("build/unit_trig_bfm_%0d.adc", seed);
    end
    for (int ch = 0; ch < NumCh; ch++) noisy[ch] = 1'b0;

    u_adc.dump_open(dump_path);
    repeat (3) @(posedge clk);

    // Levels before the start
    u_adc.hold(0, 20.0);
    expect_point(0, 0, 20.0);
    u_adc.hold(1, 50.0);
    expect_point(1, 0, 50.0);

    // Gaps straddling the 48-bit wrap and just after it
    u_adc.gap(Base + 38, 4);
    u_adc.gap(5, 2);
    gap_cycles = '{Base + 38, Base + 39, 0, 1, 5, 6};

    // Steps below wait 1 fs past an edge, away from the model and the capture.
    @(posedge clk);
    #1;
    u_adc.start(Base);
    @(negedge clk);
    #1;
    running = 1'b1;
    repeat (2) @(posedge clk);
    #1;
    if (u_adc.now_fs() != lane_time(distance, 0)) begin
      fail($sformatf("now_fs %0d, expected %0d", u_adc.now_fs(), lane_time(distance, 0)));
    end

    // Ramp up, then a step down
    t_ramp = u_adc.now_fs() + 3 * TRefFs + 12_345;
    u_adc.ramp(0, t_ramp, 220.0, 700_000);
    expect_point(0, t_ramp, 20.0);
    expect_point(0, t_ramp + 700_000, 220.0);
    t_step = t_ramp + 5 * TRefFs + 4_321;
    u_adc.ramp(0, t_step, 5.0, 0);
    expect_point(0, t_step, 220.0);
    expect_point(0, t_step + 1, 5.0);

    // A pulse clipped at the top, then a fast one clipped at the bottom
    t_pulse = u_adc.now_fs() + 2 * TRefFs + 777;
    u_adc.pulse(1, t_pulse, 1_000_000, 300.0, 150_000);
    expect_point(1, t_pulse, 50.0);
    expect_point(1, t_pulse + 150_000, 300.0);
    expect_point(1, t_pulse + 1_000_000, 300.0);
    expect_point(1, t_pulse + 1_150_000, 50.0);
    t_low = t_pulse + 3 * TRefFs;
    u_adc.pulse(1, t_low, 500_000, -20.0, 0);
    expect_point(1, t_low, 50.0);
    expect_point(1, t_low + 1, -20.0);
    expect_point(1, t_low + 500_000, -20.0);
    expect_point(1, t_low + 500_001, 50.0);

    // Serial frame. Both channels are still at 0, and the first bit ramps from there.
    t_serial = u_adc.now_fs() + 10 * TRefFs + 333;
    u_adc.serial(2, 3, t_serial, BitFs, Frame, FrameBits, SerialLo, SerialHi, SerialRiseFs);
    expect_point(2, 0, 0.0);
    expect_point(3, 0, 0.0);
    for (int j = 0; j < FrameBits; j++) begin
      bit_start = t_serial + j * BitFs;
      if (j == 0) begin
        expect_point(3, bit_start, 0.0);
        expect_point(3, bit_start + SerialRiseFs, Frame[0] ? SerialHi : SerialLo);
        expect_point(2, bit_start, 0.0);
        expect_point(2, bit_start + SerialRiseFs, SerialLo);
      end else if (Frame[j] != data_prev) begin
        expect_point(3, bit_start, data_prev ? SerialHi : SerialLo);
        expect_point(3, bit_start + SerialRiseFs, Frame[j] ? SerialHi : SerialLo);
      end
      data_prev = Frame[j];
      expect_point(2, bit_start + BitFs / 2, SerialLo);
      expect_point(2, bit_start + BitFs / 2 + SerialRiseFs, SerialHi);
      expect_point(2, bit_start + BitFs, SerialHi);
      expect_point(2, bit_start + BitFs + SerialRiseFs, SerialLo);
    end

    // Clock edges where the definition puts them
    for (int j = 0; j < FrameBits; j++) begin
      bit_start = t_serial + j * BitFs;
      if (u_adc.value_at(
              2, bit_start + BitFs / 2
          ) != SerialLo || u_adc.value_at(
              2, bit_start + BitFs / 2 + SerialRiseFs
          ) != SerialHi || u_adc.value_at(
              2, bit_start + BitFs
          ) != SerialHi || u_adc.value_at(
              2, bit_start + BitFs + SerialRiseFs
          ) != SerialLo) begin
        fail($sformatf("serial clock edges of bit %0d misplaced", j));
      end
      if (u_adc.value_at(3, bit_start + SerialRiseFs) != (Frame[j] ? SerialHi : SerialLo)) begin
        fail($sformatf("serial data bit %0d wrong", j));
      end
    end

    // Noise on channel 1 once the pulses are over
    wait (distance == 60);
    @(negedge clk);
    #1;
    expect_point(1, u_adc.now_fs() - 1, 50.0);
    expect_point(1, u_adc.now_fs(), NoiseLevel);
    u_adc.hold(1, NoiseLevel);
    u_adc.noise(1, NoiseRms, seed);
    @(posedge clk);
    #1;
    noisy[1] = 1'b1;
    repeat (NoiseWords) @(posedge clk);
    #1;
    noisy[1] = 1'b0;
    u_adc.noise(1, 0.0, 0);
    mean = noise_sum / noise_count;
    rms = $sqrt(noise_square / noise_count - mean * mean);
    // Rounding to codes adds a uniform error of variance 1/12.
    rms_expected = $sqrt(NoiseRms * NoiseRms + 1.0 / 12.0);
    $display("noise: %0d samples, mean %f, rms %f (expected %f)", noise_count, mean, rms,
             rms_expected);
    if (noise_count != NoiseWords * Lanes || mean > 0.3 || mean < -0.3
        || rms > rms_expected + 0.15 || rms < rms_expected - 0.15) begin
      fail("noise statistics off");
    end

    // Half codes and clipping, one level a word
    levels = '{100.5, 99.5, -0.5, -0.6, 254.5, 255.5, 0.5, 17.0};
    foreach (levels[i]) begin
      @(negedge clk);
      #1;
      expect_point(0, u_adc.now_fs() - 1, expected_value(0, u_adc.now_fs() - 1));
      expect_point(0, u_adc.now_fs(), levels[i]);
      u_adc.hold(0, levels[i]);
    end

    // Steps right at sample times: the sample at t gets the old level. Lanes whose time has a
    // fraction above one half catch a time that is rounded instead of truncated.
    @(negedge clk);
    #1;
    step_word = distance + 2;
    foreach (step_lanes[i]) begin
      t_step = lane_time(step_word, step_lanes[i]);
      level  = (i % 2 == 0) ? 200.0 : 40.0;
      expect_point(3, t_step, expected_value(3, t_step));
      expect_point(3, t_step + 1, level);
      u_adc.ramp(3, t_step, level, 0);
    end
    t_step = lane_time(step_word + 1, 4) - 1;
    expect_point(3, t_step, expected_value(3, t_step));
    expect_point(3, t_step + 1, 90.0);
    u_adc.ramp(3, t_step, 90.0, 0);

    wait (distance == RunWords);
    u_adc.dump_close();
    running = 1'b0;
    check_dump(dump_path);

    $display("%0d samples checked, %0d errors", checked, errors);
    if (errors == 0 && checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // WATCHDOG
  ctdc_tb_watchdog #(
      .MaxCycles(MaxCycles)
  ) u_watchdog (
      .clk_i  (clk),
      .cycle_o()
  );

endmodule
