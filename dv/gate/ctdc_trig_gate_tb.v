// Gate-level testbench of the trigger engine's small build, started from X.
`timescale 1ns / 1ps

module ctdc_trig_gate_tb;

  localparam integer NumCh      = 2;
  localparam integer Lanes      = 32;
  localparam integer WordW      = 256;
  localparam integer RecW       = 117;
  localparam integer LTrig      = 14;
  localparam integer Words      = 640;
  localparam integer Samples    = Words * Lanes;
  localparam integer MaxRecords = 512;
  localparam real    Period     = 2.222;

  // Settings under test
  localparam integer Primary  = 1;
  localparam integer Thresh   = 120;
  localparam integer Hyst     = 12;
  localparam integer Holdoff  = 100;
  localparam integer HoldMin  = 64;
  localparam [31:0]  ModeEdge = 32'h0000_0020;  // edge mode, either slope, normal arming

  // Word 400 of the stream has adc_cycle 0.
  localparam [47:0] Base = 48'hFFFF_FFFF_FFFF - 48'd399;

  // Forces, by the stream word they are meant to meet
  localparam integer Forces     = 2;
  localparam integer ForceWordA = 208;
  localparam integer ForceWordB = 246;

  // Register offsets
  localparam [11:0] AddrId          = 12'h000;
  localparam [11:0] AddrConfig      = 12'h004;
  localparam [11:0] AddrCtrl        = 12'h008;
  localparam [11:0] AddrCmd         = 12'h00C;
  localparam [11:0] AddrApply       = 12'h010;
  localparam [11:0] AddrStatus      = 12'h014;
  localparam [11:0] AddrIrqStatus   = 12'h018;
  localparam [11:0] AddrIrqEnable   = 12'h01C;
  localparam [11:0] AddrMode        = 12'h020;
  localparam [11:0] AddrSource      = 12'h024;
  localparam [11:0] AddrLevelA      = 12'h028;
  localparam [11:0] AddrLevelB      = 12'h02C;
  localparam [11:0] AddrWidthHi     = 12'h038;
  localparam [11:0] AddrHoldoff     = 12'h03C;
  localparam [11:0] AddrAutoTimeout = 12'h040;
  localparam [11:0] AddrTrigCount   = 12'h060;
  localparam [11:0] AddrForcedCount = 12'h064;
  localparam [11:0] AddrGapCount    = 12'h068;
  localparam [11:0] AddrLastTs0     = 12'h070;
  localparam [11:0] AddrLastTs1     = 12'h074;
  localparam [11:0] AddrLastTs2     = 12'h078;
  localparam [11:0] AddrLastInfo    = 12'h07C;
  localparam [11:0] AddrLastWidth   = 12'h080;

  // APB answer cycles after the setup phase
  localparam integer ReadyCycles      = 2;
  localparam integer ApplyReadyCycles = 9;

  // DUT PORTS
  reg                      clk = 1'b0;
  reg                      rst_ni = 1'b1;
  reg                      adc_valid;
  reg  [           47:0]   adc_cycle;
  reg  [NumCh*WordW-1:0]   adc_word;
  reg                      psel;
  reg                      penable;
  reg                      pwrite;
  reg  [           11:0]   paddr;
  reg  [           31:0]   pwdata;
  reg  [            3:0]   pstrb;
  reg  [            2:0]   pprot;
  wire [       RecW-1:0]   trig;
  wire [           31:0]   prdata;
  wire                     pready;
  wire                     pslverr;
  wire                     irq;

  ctdc_trig_top u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_ni),
    .adc_valid_i(adc_valid),
    .adc_cycle_i(adc_cycle),
    .adc_word_i (adc_word),
    .trig_o     (trig),
    .psel_i     (psel),
    .penable_i  (penable),
    .pwrite_i   (pwrite),
    .paddr_i    (paddr),
    .pwdata_i   (pwdata),
    .pstrb_i    (pstrb),
    .pprot_i    (pprot),
    .prdata_o   (prdata),
    .pready_o   (pready),
    .pslverr_o  (pslverr),
    .irq_o      (irq)
  );

  `include "ctdc_gate_support.vh"

  // ADC STREAM
  reg [7:0] wave_primary[0:Samples-1];
  reg [7:0] wave_other[0:Samples-1];
  reg       word_valid[0:Words-1];
  integer   seed = 11;
  integer   gap_runs = 0;

  function [7:0] clamp(input integer value);
    begin
      if (value < 0) clamp = 8'd0;
      else if (value > 255) clamp = 8'd255;
      else clamp = value[7:0];
    end
  endfunction

  function integer pick(input integer low, input integer high);
    begin
      pick = low + {$random(seed)} % (high - low + 1);
    end
  endfunction

  // Ramps between levels drawn from below the band, inside it, on the threshold and above it,
  // with dwells carrying a little noise.
  task make_wave;
    integer pos;
    integer value;
    integer target;
    integer step;
    integer dwell;
    integer kind;
    integer j;
    begin
      pos   = 0;
      value = 60;
      while (pos < Samples) begin
        dwell = pick(0, 70);
        for (j = 0; j < dwell && pos < Samples; j = j + 1) begin
          wave_primary[pos] = clamp(value + pick(-2, 2));
          pos = pos + 1;
        end
        kind = pick(0, 9);
        if (kind == 0) target = pick(Thresh - Hyst, Thresh - 1);
        else if (kind == 1) target = Thresh;
        else if (value >= Thresh - Hyst) target = pick(0, Thresh - Hyst - 1);
        else target = pick(Thresh + 1, 255);
        step = (pick(0, 3) == 0) ? 255 : pick(1, 60);
        while (value != target && pos < Samples) begin
          if (target > value) value = (target - value > step) ? value + step : target;
          else value = (value - target > step) ? value - step : target;
          wave_primary[pos] = value[7:0];
          pos = pos + 1;
        end
      end

      // The other channel crosses the threshold every ten samples.
      for (pos = 0; pos < Samples; pos = pos + 1) begin
        wave_other[pos] = ((pos / 10) % 2 == 0) ? 8'd30 : 8'd220;
      end
    end
  endtask

  task flat(input integer first_word, input integer last_word, input integer value);
    integer pos;
    begin
      for (pos = first_word * Lanes; pos < (last_word + 1) * Lanes; pos = pos + 1) begin
        wave_primary[pos] = value[7:0];
      end
    end
  endtask

  task set_sample(input integer word, input integer lane, input integer value);
    begin
      wave_primary[word * Lanes + lane] = value[7:0];
    end
  endtask

  // Quiet stretches for the two forces, a crossing exactly on its sample, crossings in lane 0
  // (one of them in the word with adc_cycle 0) and three gaps.
  task shape_stream;
    integer k;
    integer lane;
    begin
      for (k = 0; k < Words; k = k + 1) word_valid[k] = 1'b1;
      flat(198, 215, 50);
      flat(236, 244, 50);
      for (lane = 0; lane < Lanes; lane = lane + 1) set_sample(245, lane, lane < 20 ? 50 : 150);
      flat(246, 258, 150);
      flat(270, 279, 100);
      for (lane = 0; lane < Lanes; lane = lane + 1)
        set_sample(280, lane, lane < 5 ? 100 : lane == 5 ? Thresh : 180);
      flat(281, 288, 180);
      flat(320, 329, 90);
      flat(330, 338, 130);
      flat(390, 399, 70);
      flat(400, 408, 200);
      word_valid[150] = 1'b0;
      word_valid[300] = 1'b0;
      word_valid[301] = 1'b0;
      word_valid[302] = 1'b0;
      word_valid[500] = 1'b0;
      gap_runs = 3;
    end
  endtask

  // REFERENCE MODEL
  // Records of the stream in word order, computed from the specified detection, acceptance
  // and timestamp rules before the run.
  reg [RecW-1:0] exp_rec[0:MaxRecords-1];
  integer        exp_word[0:MaxRecords-1];
  integer        exp_lane[0:MaxRecords-1];
  reg            exp_seen[0:MaxRecords-1];
  integer        exp_count = 0;
  integer        force_word[0:Forces-1];
  integer        model_rising = 0;
  integer        model_falling = 0;
  integer        model_lane0 = 0;
  integer        model_exact = 0;
  integer        model_blocked = 0;
  integer        model_forced = 0;

  function [27:0] recip(input integer d);
    begin
      recip = ((64'd1 << 27) + d - 1) / d;
    end
  endfunction

  function [71:0] crossing_ts(input [47:0] cycle, input integer lane, input integer n,
                              input integer d);
    reg [63:0] product;
    reg [71:0] phase;
    begin
      product     = n * {36'd0, recip(d)};
      phase       = {8'd0, product >> 8};
      crossing_ts = {cycle, 24'd0} + ({40'd0, lane[31:0]} << 19) - (72'd1 << 19) + phase;
    end
  endfunction

  function [RecW-1:0] record(input [71:0] ts, input negative, input forced, input [15:0] seq);
    begin
      record = {1'b1, ts, 2'd0, negative, forced, 24'd0, seq};
    end
  endfunction

  task add_record(input integer word, input integer lane, input [RecW-1:0] rec);
    begin
      if (exp_count == MaxRecords) begin
        fail("reference model full");
      end else begin
        exp_rec[exp_count]  = rec;
        exp_word[exp_count] = word;
        exp_lane[exp_count] = lane;
        exp_seen[exp_count] = 1'b0;
        exp_count = exp_count + 1;
      end
    end
  endtask

  task run_model;
    integer k;
    integer lane;
    integer pos;
    integer blocked_until;
    integer next_force;
    integer taken;
    integer n;
    integer d;
    integer hold;
    integer x;
    integer prior;
    reg     restart;
    reg     state;
    reg     next_state;
    reg     taken_rising;
    reg [15:0] seq;
    reg [47:0] cycle;
    begin
      hold          = (Holdoff > HoldMin) ? Holdoff : HoldMin;
      blocked_until = 0;
      next_force    = 0;
      restart       = 1'b1;
      state         = 1'b0;
      seq           = 16'd0;
      for (k = 0; k < Words; k = k + 1) begin
        cycle = Base + k;
        if (!word_valid[k]) begin
          restart = 1'b1;
        end else begin
          taken = -1;
          for (lane = 0; lane < Lanes; lane = lane + 1) begin
            pos = k * Lanes + lane;
            x   = wave_primary[pos];
            if (lane == 0 && restart) begin
              state = (x >= Thresh);
            end else begin
              prior = wave_primary[pos - 1];
              if (x >= Thresh) next_state = 1'b1;
              else if (x < Thresh - Hyst) next_state = 1'b0;
              else next_state = state;
              if (next_state != state) begin
                if (pos < blocked_until || taken >= 0) begin
                  if (taken < 0) model_blocked = model_blocked + 1;
                end else begin
                  taken = lane;
                  taken_rising = next_state;
                  if (next_state) begin
                    n = Thresh - prior;
                    d = x - prior;
                  end else begin
                    n = prior - (Thresh - Hyst);
                    d = prior - x;
                  end
                  if (n == d) model_exact = model_exact + 1;
                  add_record(k, lane, record(crossing_ts(cycle, lane, n, d), !next_state, 1'b0, seq));
                end
              end
              state = next_state;
            end
          end
          restart = 1'b0;

          // A real trigger consumes a pending force, and a word with none takes it when eligible.
          if (taken >= 0) begin
            blocked_until = k * Lanes + taken + hold;
            seq = seq + 1'b1;
            if (taken == 0) model_lane0 = model_lane0 + 1;
            if (taken_rising) model_rising = model_rising + 1;
            else model_falling = model_falling + 1;
            if (next_force < Forces && force_word[next_force] <= k) next_force = next_force + 1;
          end else if (next_force < Forces && force_word[next_force] <= k &&
                       k * Lanes >= blocked_until) begin
            add_record(k, 0, record({cycle, 24'd0}, 1'b0, 1'b1, seq));
            blocked_until = k * Lanes + hold;
            seq = seq + 1'b1;
            next_force = next_force + 1;
            model_forced = model_forced + 1;
          end
        end
      end
    end
  endtask

  // The shaped words must give the records worked out by hand, or the model is wrong.
  function integer record_at(input integer word);
    integer index;
    begin
      record_at = -1;
      for (index = 0; index < exp_count; index = index + 1) begin
        if (exp_word[index] == word) record_at = index;
      end
    end
  endfunction

  task check_plan;
    integer index;
    reg [47:0] cycle;
    begin
      index = record_at(ForceWordA);
      if (index < 0 || exp_rec[index][40] !== 1'b1) fail("plan: no forced record at word 208");
      index = record_at(245);
      if (index < 0 || exp_lane[index] != 20 || exp_rec[index][40] !== 1'b0)
        fail("plan: no rising record at lane 20 of word 245");
      if (record_at(246) >= 0 || record_at(247) >= 0 || record_at(248) >= 0)
        fail("plan: record inside the holdoff after word 245");
      index = record_at(249);
      if (index < 0 || exp_rec[index][40] !== 1'b1) fail("plan: no forced record at word 249");
      index = record_at(280);
      cycle = Base + 280;
      if (index < 0 || exp_rec[index][115:44] !== {cycle, 24'd0} + (72'd5 << 19))
        fail("plan: crossing on sample 5 of word 280 not exactly on the sample");
      index = record_at(330);
      if (index < 0 || exp_lane[index] != 0) fail("plan: no lane 0 record at word 330");
      index = record_at(400);
      if (index < 0 || exp_lane[index] != 0 || exp_rec[index][115:92] !== 24'hFFFFFF)
        fail("plan: lane 0 record at adc_cycle 0 does not wrap");
    end
  endtask

  // STREAM DRIVER
  // Word k is presented in cycle stream_start + k, so its input cycle is one later.
  integer stream_start = 1 << 30;
  integer word_index;
  integer lane_index;
  integer position;

  always @(negedge clk) begin
    word_index = now - stream_start;
    if (word_index >= 0 && word_index < Words) begin
      adc_valid = word_valid[word_index];
      adc_cycle = Base + word_index;
      for (lane_index = 0; lane_index < Lanes; lane_index = lane_index + 1) begin
        position = word_index * Lanes + lane_index;
        adc_word[Primary*WordW+lane_index*8+:8]       = wave_primary[position];
        adc_word[(1-Primary)*WordW+lane_index*8+:8]   = wave_other[position];
      end
    end else begin
      adc_valid = 1'b0;
      adc_cycle = 48'd0;
      adc_word  = {NumCh * WordW{1'b0}};
    end
  end

  // PER-CYCLE CHECKS
  integer known_cycles = 0;
  integer reset_cycles = 0;
  integer records = 0;
  integer forced_records = 0;
  integer first_record_cycle = -1;
  integer last_record = -1;
  integer index;
  integer match;
  wire [3:0] control = {trig[RecW-1], pready, pslverr, irq};

  always @(negedge clk) begin
    if (reset_seen && (!rst_ni || now < 0)) begin
      if (reset_edges > 0) begin
        reset_cycles = reset_cycles + 1;
        if (trig !== {RecW{1'b0}} || prdata !== 32'd0 || control !== 4'd0)
          fail("output not low in reset");
      end
    end else if (reset_seen) begin
      known_cycles = known_cycles + 1;
      if (^control === 1'bx) begin
        fail("control output unknown");
        $display("  trig_o valid %b, pready_o %b, pslverr_o %b, irq_o %b", control[3], control[2],
                 control[1], control[0]);
      end
      if (pready === 1'b1 && ^prdata === 1'bx) fail("prdata_o unknown with pready_o");

      // Trigger bus against the model
      match = -1;
      for (index = 0; index < exp_count; index = index + 1) begin
        if (!exp_seen[index] && stream_start + exp_word[index] + 1 + LTrig == now) match = index;
      end
      if (trig[RecW-1] === 1'b1) begin
        if (^trig === 1'bx) fail("record with unknown bits");
        if (match < 0) begin
          fail("record on trig_o that the model does not expect in this cycle");
          $display("  got %h", trig);
        end else begin
          exp_seen[match] = 1'b1;
          records = records + 1;
          if (trig[40]) forced_records = forced_records + 1;
          if (first_record_cycle < 0) first_record_cycle = now;
          last_record = match;
          if (trig !== exp_rec[match]) begin
            fail("record differs from the model");
            $display("  word %0d lane %0d: got %h, expected %h", exp_word[match], exp_lane[match],
                     trig, exp_rec[match]);
          end
        end
      end else if (trig !== {RecW{1'b0}}) begin
        fail("trig_o fields not zero while valid is low");
        $display("  trig_o %b", trig);
      end
      if (match >= 0 && !exp_seen[match]) begin
        fail("record missing on trig_o");
        $display("  word %0d lane %0d expected %h", exp_word[match], exp_lane[match],
                 exp_rec[match]);
        exp_seen[match] = 1'b1;
      end

      // The TRIG interrupt is enabled, and irq_o follows the first record two cycles later.
      if (first_record_cycle >= 0 && now == first_record_cycle + 1 && irq !== 1'b0)
        fail("irq_o high one cycle after the first record");
      if (first_record_cycle >= 0 && now == first_record_cycle + 2 && irq !== 1'b1)
        fail("irq_o low two cycles after the first record");
      if (first_record_cycle < 0 && irq === 1'b1) fail("irq_o high before any record");
    end
  end

  // STIMULUS
  reg [71:0] last_ts;
  reg [31:0] last_info;

  initial begin
    adc_valid = 1'b0;
    adc_cycle = 48'd0;
    adc_word  = {NumCh * WordW{1'b0}};
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = 12'd0;
    pwdata    = 32'd0;
    pstrb     = 4'd0;
    pprot     = 3'd0;

    make_wave;
    shape_stream;
    force_word[0] = ForceWordA;
    force_word[1] = ForceWordB;
    run_model;
    check_plan;
    $display("model: %0d records over %0d words, %0d of them forced", exp_count, Words, model_forced);

    // Reset from an unknown state
    repeat (3) @(negedge clk);
    rst_ni     = 1'b0;
    reset_seen = 1'b1;
    repeat (5) @(negedge clk);
    rst_ni = 1'b1;
    repeat (4) @(negedge clk);

    // Reset values
    reg_check("ID", AddrId, 32'h5447_0100);
    reg_check("CONFIG", AddrConfig, {8'd0, 8'd14, 8'd8, 8'd2});
    reg_check("STATUS after reset", AddrStatus, 32'd0);
    reg_check("LEVEL_A after reset", AddrLevelA, 32'h80);
    reg_check("WIDTH_HI after reset", AddrWidthHi, 32'h00FF_FFFF);
    reg_check("HOLDOFF after reset", AddrHoldoff, 32'd64);
    reg_check("AUTO_TIMEOUT after reset", AddrAutoTimeout, 32'h0001_0000);

    // A refused APPLY: hysteresis above the threshold on level B
    reg_write(AddrLevelB, 32'h0000_5040);
    apb_access(1'b1, AddrApply, 32'd1, ReadyCycles, 1'b1, rdata);
    reg_check("STATUS after a refused APPLY", AddrStatus, 32'h100);
    reg_check("IRQ_STATUS after a refused APPLY", AddrIrqStatus, 32'h8);
    reg_write(AddrStatus, 32'h100);
    reg_write(AddrIrqStatus, 32'h8);
    reg_check("STATUS after W1C", AddrStatus, 32'd0);
    reg_check("IRQ_STATUS after W1C", AddrIrqStatus, 32'd0);
    reg_write(AddrLevelB, 32'h40);

    // Edge trigger on the primary channel
    reg_write(AddrMode, ModeEdge);
    reg_write(AddrSource, Primary);
    reg_write(AddrLevelA, (Hyst << 8) | Thresh);
    reg_write(AddrHoldoff, Holdoff);
    reg_write(AddrIrqEnable, 32'h1);
    reg_check("MODE", AddrMode, ModeEdge);
    reg_check("SOURCE", AddrSource, Primary);
    reg_check("LEVEL_A", AddrLevelA, (Hyst << 8) | Thresh);
    reg_check("HOLDOFF", AddrHoldoff, Holdoff);
    apb_access(1'b1, AddrApply, 32'd1, ApplyReadyCycles, 1'b0, rdata);
    reg_write(AddrCtrl, 32'h1);
    reg_check("STATUS enabled", AddrStatus, 32'h3);

    // Stream, with a FORCE meeting each planned word in its judging cycle
    stream_start = now + 2;
    wait_until(stream_start + ForceWordA + 4);
    reg_write(AddrCmd, 32'h2);
    wait_until(stream_start + ForceWordB + 4);
    reg_write(AddrCmd, 32'h2);
    wait_until(stream_start + Words + LTrig + 4);

    // Counters, last record and interrupts
    if (last_record >= 0) begin
      last_ts   = exp_rec[last_record][115:44];
      last_info = {11'd0, 1'b1, exp_rec[last_record][40], exp_rec[last_record][41],
                   exp_rec[last_record][43:42], exp_rec[last_record][15:0]};
    end else begin
      last_ts   = 72'd0;
      last_info = 32'd0;
    end
    reg_check("TRIG_COUNT", AddrTrigCount, exp_count);
    reg_check("FORCED_COUNT", AddrForcedCount, model_forced);
    reg_check("GAP_COUNT", AddrGapCount, gap_runs + 1);
    reg_check("LAST_TS0", AddrLastTs0, last_ts[31:0]);
    reg_check("LAST_TS1", AddrLastTs1, last_ts[63:32]);
    reg_check("LAST_TS2", AddrLastTs2, {24'd0, last_ts[71:64]});
    reg_check("LAST_INFO", AddrLastInfo, last_info);
    reg_check("LAST_WIDTH", AddrLastWidth, 32'd0);
    reg_check("IRQ_STATUS after the stream", AddrIrqStatus, 32'h5);
    checks = checks + 1;
    if (irq !== 1'b1) fail("irq_o low with IRQ_STATUS.TRIG enabled");
    reg_write(AddrIrqStatus, 32'h5);
    repeat (2) @(negedge clk);
    checks = checks + 1;
    if (irq !== 1'b0) fail("irq_o still high after IRQ_STATUS was cleared");
    reg_check("IRQ_STATUS after W1C", AddrIrqStatus, 32'd0);

    // VERDICT
    for (index = 0; index < exp_count; index = index + 1) begin
      if (!exp_seen[index]) fail("expected record never checked");
    end
    if (records != exp_count) fail("record count differs from the model");
    if (exp_count < 50) fail("too few records");
    if (forced_records != Forces) fail("forced records missing");
    if (model_rising == 0 || model_falling == 0 || model_lane0 < 2 || model_exact == 0 ||
        model_blocked == 0)
      fail("stream misses a rising, falling, lane 0, exact or blocked crossing");
    if (known_cycles < Words + LTrig) fail("too few cycles checked after reset");
    if (reset_cycles < 3) fail("too few cycles checked in reset");
    if (checks < 40) fail("too few register checks");
    $display("%0d records checked (%0d forced, %0d rising, %0d falling, %0d in lane 0, %0d on the sample)",
             records, forced_records, model_rising, model_falling, model_lane0, model_exact);
    $display("%0d crossings blocked by holdoff, %0d APB checks, %0d cycles checked after reset",
             model_blocked, checks, known_cycles);
    if (errors == 0) $display("PASSED");
    else $display("FAILED: %0d errors", errors);
    $finish;
  end

endmodule
