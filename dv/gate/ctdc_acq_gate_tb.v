// Gate-level testbench of the acquisition controller's small build, started from X.
`timescale 1ns / 1ps

module ctdc_acq_gate_tb;

  localparam integer NumCh    = 2;
  localparam integer NumTdc   = 2;
  localparam integer Lanes    = 32;
  localparam integer WordW    = 256;
  localparam integer TpLaneW  = 85;
  localparam integer TrigW    = 117;
  localparam integer Words    = 460;
  localparam integer MaxTrigs = 16;
  localparam integer MaxBeats = 256;
  localparam real    Period   = 2.222;

  // Settings under test
  localparam integer SegLog2  = 4;
  localparam integer SegWords = 1 << SegLog2;
  localparam integer NumSeg   = 512 >> SegLog2;
  localparam integer Pre      = 40;
  localparam integer Rec      = 128;
  localparam integer Beats    = Rec / Lanes;
  localparam integer TdcCh    = 1;
  localparam [1:0]   Mask     = 2'b11;

  // Triggers are presented in the cycle of their own word, so Lt - La is 0.
  localparam integer Delay     = 5;
  localparam integer WriterLag = 2 + Delay;
  localparam integer JudgeLag  = 7;
  localparam integer HeaderLag = 3;

  // TREADY is held low through reset and until this cycle after it. With TREADY high the output
  // register is free and loads 0, which would hide a stream output flop without reset.
  localparam integer ReadyLowUntil = 16;

  // Word 299 of the stream has adc_cycle 0, so the record of word 300 spans the wrap.
  localparam [47:0] Base = 48'hFFFF_FFFF_FFFF - 48'd298;

  // Register offsets
  localparam [11:0] AddrId            = 12'h000;
  localparam [11:0] AddrConfig        = 12'h004;
  localparam [11:0] AddrCtrl          = 12'h008;
  localparam [11:0] AddrStatus        = 12'h010;
  localparam [11:0] AddrIrqStatus     = 12'h014;
  localparam [11:0] AddrIrqEnable     = 12'h018;
  localparam [11:0] AddrSegLog2       = 12'h020;
  localparam [11:0] AddrPre           = 12'h024;
  localparam [11:0] AddrRec           = 12'h028;
  localparam [11:0] AddrDelay         = 12'h030;
  localparam [11:0] AddrTrigSrc       = 12'h034;
  localparam [11:0] AddrRdMask        = 12'h038;
  localparam [11:0] AddrTakenCount    = 12'h040;
  localparam [11:0] AddrAbortedCount  = 12'h064;

  // APB answer cycle after the setup phase
  localparam integer ReadyCycles = 2;

  // Schedule, in cycles after the first word is presented
  localparam integer EnableAt   = -12;
  localparam integer StatusAt   = 84;
  localparam integer DisableAt  = 230;
  localparam integer IdleAt     = 250;
  localparam integer SourceAt   = 262;
  localparam integer ReenableAt = 272;

  // DUT PORTS
  reg                      clk = 1'b0;
  reg                      rst_ni = 1'b1;
  reg                      adc_valid;
  reg  [           47:0]   adc_cycle;
  reg  [NumCh*WordW-1:0]   adc_word;
  reg  [NumTdc*TpLaneW-1:0] tp;
  reg  [      TrigW-1:0]   trig;
  wire                     tvalid;
  reg                      tready;
  wire [      WordW-1:0]   tdata;
  wire [            2:0]   tuser;
  wire                     tlast;
  reg                      psel;
  reg                      penable;
  reg                      pwrite;
  reg  [           11:0]   paddr;
  reg  [           31:0]   pwdata;
  reg  [            3:0]   pstrb;
  reg  [            2:0]   pprot;
  wire [           31:0]   prdata;
  wire                     pready;
  wire                     pslverr;
  wire                     irq;

  ctdc_acq_top u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_ni),
    .adc_valid_i  (adc_valid),
    .adc_cycle_i  (adc_cycle),
    .adc_word_i   (adc_word),
    .tp_i         (tp),
    .trig_i       (trig),
    .axis_tvalid_o(tvalid),
    .axis_tready_i(tready),
    .axis_tdata_o (tdata),
    .axis_tuser_o (tuser),
    .axis_tlast_o (tlast),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .paddr_i      (paddr),
    .pwdata_i     (pwdata),
    .pstrb_i      (pstrb),
    .pprot_i      (pprot),
    .prdata_o     (prdata),
    .pready_o     (pready),
    .pslverr_o    (pslverr),
    .irq_o        (irq)
  );

  `include "ctdc_gate_support.vh"

  // SAMPLES
  // Each sample is a function of its absolute index and channel, so a beat that is one sample
  // or one word out of place differs.
  function [7:0] sample(input [52:0] index, input integer channel);
    begin
      sample = index[7:0] + 8'd3 * index[15:8] + index[23:16] + (channel == 1 ? 8'h5A : 8'h00);
    end
  endfunction

  // TRIGGER PLAN
  // Kinds: engine record, TDC lane on the selected channel, and decoys that are no trigger.
  localparam integer KindEngine   = 0;
  localparam integer KindTdc      = 1;
  localparam integer KindTdcOvf   = 2;
  localparam integer KindTdcTwo   = 3;  // the selected channel on both lanes
  localparam integer KindTdcDecoy = 4;  // a TDC lane while the engine is the source
  localparam integer KindEngDecoy = 5;  // an engine record while the TDC is the source

  integer    plan_count = 0;
  integer    plan_word[0:MaxTrigs-1];
  integer    plan_lane[0:MaxTrigs-1];
  integer    plan_kind[0:MaxTrigs-1];
  reg [71:0] plan_ts[0:MaxTrigs-1];
  reg [71:0] plan_ts_other[0:MaxTrigs-1];
  reg [ 1:0] plan_mode[0:MaxTrigs-1];
  reg        plan_negative[0:MaxTrigs-1];
  reg        plan_forced[0:MaxTrigs-1];
  reg [ 7:0] plan_ver[0:MaxTrigs-1];

  function [47:0] word_cycle(input integer word);
    begin
      word_cycle = Base + word;
    end
  endfunction

  task plan(input integer word, input integer lane, input integer kind, input [1:0] mode,
            input negative, input forced);
    reg [18:0] fine;
    begin
      fine = 19'h2C5A1 ^ plan_count;
      plan_word[plan_count]     = word;
      plan_lane[plan_count]     = lane;
      plan_kind[plan_count]     = kind;
      plan_ts[plan_count]       = {word_cycle(word), lane[4:0], fine};
      plan_ts_other[plan_count] = {word_cycle(word), 5'd25, 19'h13579};
      plan_mode[plan_count]     = mode;
      plan_negative[plan_count] = negative;
      plan_forced[plan_count]   = forced;
      plan_ver[plan_count]      = 8'h40 + plan_count;
      plan_count = plan_count + 1;
    end
  endtask

  task make_plan;
    begin
      // Engine source
      plan(40, 12, KindEngine, 2'd1, 1'b0, 1'b0);
      plan(41, 30, KindEngine, 2'd0, 1'b0, 1'b0);  // busy behind word 40
      plan(80, 8, KindEngine, 2'd0, 1'b1, 1'b0);  // off 0
      plan(100, 3, KindTdcDecoy, 2'd0, 1'b0, 1'b0);
      plan(120, 0, KindEngine, 2'd2, 1'b1, 1'b1);
      plan(160, 31, KindEngine, 2'd3, 1'b0, 1'b0);
      plan(200, 5, KindEngine, 2'd0, 1'b0, 1'b1);

      // TDC channel 1
      plan(300, 3, KindTdc, 2'd0, 1'b0, 1'b0);  // R0 is the word before adc_cycle 0
      plan(340, 20, KindTdcOvf, 2'd0, 1'b0, 1'b0);
      plan(341, 17, KindTdcTwo, 2'd0, 1'b0, 1'b0);
      plan(360, 9, KindEngDecoy, 2'd1, 1'b0, 1'b0);
      plan(380, 9, KindTdc, 2'd0, 1'b0, 1'b0);
      plan(420, 16, KindTdc, 2'd0, 1'b0, 1'b0);
    end
  endtask

  // REFERENCE MODEL
  // The writer's state per writer cycle of a contiguous stream, the judgement in the specified
  // order and the records with their header and data beats, all computed before the run.
  integer    stream_start = 1 << 30;
  integer    exp_records = 0;
  integer    exp_busy = 0;
  integer    exp_overflow = 0;
  integer    exp_other = 0;
  integer    first_close = -1;
  integer    exp_header_cycle[0:MaxTrigs-1];
  reg [WordW-1:0] exp_data[0:MaxBeats-1];
  reg [2:0]  exp_user[0:MaxBeats-1];
  reg        exp_last[0:MaxBeats-1];
  integer    exp_beats = 0;

  function enabled_at(input integer offset);
    begin
      enabled_at = (offset >= EnableAt + 2 && offset < DisableAt + 2) || offset >= ReenableAt + 2;
    end
  endfunction

  function is_trigger(input integer index);
    begin
      if (plan_kind[index] == KindEngine) is_trigger = 1'b1;
      else if (plan_kind[index] == KindTdcDecoy || plan_kind[index] == KindEngDecoy) is_trigger = 1'b0;
      else is_trigger = 1'b1;
    end
  endfunction

  task add_beat(input [WordW-1:0] data, input [2:0] user, input last);
    begin
      if (exp_beats == MaxBeats) begin
        fail("reference model full");
      end else begin
        exp_data[exp_beats] = data;
        exp_user[exp_beats] = user;
        exp_last[exp_beats] = last;
        exp_beats = exp_beats + 1;
      end
    end
  endtask

  task add_record(input integer index, input integer r0, input integer off, input integer seq,
                  input integer segment, input integer close_word);
    reg [WordW-1:0] beat;
    reg [47:0]      r0_cycle;
    reg [52:0]      first;
    reg [71:0]      ts;
    reg             tdc;
    integer         channel;
    integer         k;
    integer         lane;
    begin
      tdc      = plan_kind[index] != KindEngine;
      r0_cycle = word_cycle(r0);
      ts       = plan_ts[index];

      // Header beat
      beat          = {WordW{1'b0}};
      beat[71:0]    = ts;
      beat[87:72]   = seq;
      beat[96:88]   = r0_cycle % SegWords;
      beat[102:97]  = segment;
      beat[107:103] = off;
      beat[108]     = tdc;
      beat[111:109] = tdc ? TdcCh : 0;
      beat[119:112] = tdc ? plan_ver[index] : 8'd0;
      beat[120]     = tdc ? 1'b0 : plan_forced[index];
      beat[122:121] = tdc ? 2'd0 : plan_mode[index];
      beat[123]     = tdc ? 1'b0 : plan_negative[index];
      beat[131:128] = Mask;
      beat[145:136] = Beats;
      add_beat(beat, 3'b001, Mask == 2'b00);

      // Beat k of channel c holds samples s0 + 32k to s0 + 32k + 31.
      first = {r0_cycle, 5'd0} + off;
      for (channel = 0; channel < NumCh; channel = channel + 1) begin
        for (k = 0; k < Beats; k = k + 1) begin
          for (lane = 0; lane < Lanes; lane = lane + 1) begin
            beat[8*lane+:8] = sample(first + 32 * k + lane, channel);
          end
          add_beat(beat, {channel[1:0], 1'b0}, channel == NumCh - 1 && k == Beats - 1);
        end
      end

      exp_header_cycle[exp_records] = close_word + WriterLag + HeaderLag;
      if (first_close < 0) first_close = close_word + WriterLag;
      exp_records = exp_records + 1;
    end
  endtask

  task run_model;
    integer k;
    integer index;
    integer fill;
    integer s0;
    integer r0;
    integer off;
    integer words;
    integer d;
    integer rec_index;
    integer rec_r0;
    integer rec_off;
    integer rec_r1;
    integer closed;
    integer segment;
    integer writer;
    reg     filling;
    reg     rec_set;
    reg     ovf;
    begin
      filling  = 1'b0;
      rec_set  = 1'b0;
      fill     = 0;
      closed   = 0;
      segment  = 0;
      rec_index = -1;
      rec_r0   = 0;
      rec_off  = 0;
      rec_r1   = 0;
      for (k = 0; k < Words; k = k + 1) begin
        writer = k + WriterLag;

        // Filling segment and F after this cycle's write
        if (!enabled_at(writer)) begin
          if (rec_set) fail("model: a record would be aborted");
          filling = 1'b0;
          rec_set = 1'b0;
          fill    = 0;
        end else begin
          if (!filling) fill = 0;
          filling = 1'b1;
          fill = (k == 0) ? 1 : (fill < SegWords ? fill + 1 : SegWords);
        end

        // Judgement of the triggers of word k, presented in its cycle
        for (index = 0; index < plan_count; index = index + 1) begin
          if (plan_word[index] == k && is_trigger(index)) begin
            ovf   = plan_kind[index] == KindTdcOvf;
            s0    = k * Lanes + plan_lane[index] - Pre;
            r0    = s0 / Lanes;
            off   = s0 % Lanes;
            words = Beats + (off != 0);
            d     = k - r0;
            if (writer != k + JudgeLag) fail("model: trigger not judged in its own writer cycle");
            if (ovf) begin
              exp_overflow = exp_overflow + 1;
            end else if (!enabled_at(k + 2) || !filling) begin
              exp_other = exp_other + 1;
            end else if (rec_set) begin
              exp_busy = exp_busy + 1;
            end else if (d < -SegWords || d >= fill) begin
              exp_other = exp_other + 1;
            end else begin
              rec_set   = 1'b1;
              rec_index = index;
              rec_r0    = r0;
              rec_off   = off;
              rec_r1    = r0 + words - 1;
              if (rec_r1 < k) fail("model: record closes in its judging cycle");
            end
          end
        end

        // Close in the writer cycle of word R1, and the next segment from the next cycle
        if (rec_set && rec_r1 == k) begin
          add_record(rec_index, rec_r0, rec_off, closed, segment, k);
          closed  = closed + 1;
          segment = (segment + 1) % NumSeg;
          rec_set = 1'b0;
          filling = 1'b0;
        end
      end
    end
  endtask

  // STREAM AND TRIGGER DRIVER
  // Word k is presented in cycle stream_start + k, and so is each trigger of word k.
  integer word_index;
  integer lane_index;
  integer channel_index;
  integer plan_index;
  reg [52:0] position;
  reg [TpLaneW-1:0] lane_selected;
  reg [TpLaneW-1:0] lane_other;
  reg [23:0] engine_width;
  reg [15:0] engine_seq;

  reg ready_low = 1'b1;

  always @(negedge clk) begin
    word_index = now - stream_start;
    if (reset_seen && rst_ni && now >= ReadyLowUntil) ready_low = 1'b0;
    tready = !ready_low && (now % 3) != 2;
    tp     = {NumTdc * TpLaneW{1'b0}};
    trig   = {TrigW{1'b0}};
    if (word_index >= 0 && word_index < Words) begin
      adc_valid = 1'b1;
      adc_cycle = word_cycle(word_index);
      for (channel_index = 0; channel_index < NumCh; channel_index = channel_index + 1) begin
        for (lane_index = 0; lane_index < Lanes; lane_index = lane_index + 1) begin
          position = {adc_cycle, 5'd0} + lane_index;
          adc_word[channel_index*WordW+lane_index*8+:8] = sample(position, channel_index);
        end
      end
      for (plan_index = 0; plan_index < plan_count; plan_index = plan_index + 1) begin
        if (plan_word[plan_index] == word_index) begin
          lane_selected = {1'b1, plan_kind[plan_index] == KindTdcOvf, TdcCh[2:0],
                           plan_ver[plan_index], plan_ts[plan_index]};
          case (plan_kind[plan_index])
            KindEngine, KindEngDecoy: begin
              engine_width = 24'h00ABCD + plan_index;
              engine_seq   = 16'h1234 + plan_index;
              trig = {1'b1, plan_ts[plan_index], plan_mode[plan_index], plan_negative[plan_index],
                      plan_forced[plan_index], engine_width, engine_seq};
            end
            KindTdc, KindTdcOvf: begin
              // Lane 0 carries channel 0, which is not selected.
              lane_other = {1'b1, 1'b0, 3'd0, 8'hEE, plan_ts_other[plan_index]};
              tp = {lane_selected, lane_other};
            end
            KindTdcTwo: begin
              // Both lanes carry the selected channel, and the lower one is taken.
              lane_other = {1'b1, 1'b0, TdcCh[2:0], 8'hEE, plan_ts_other[plan_index]};
              tp = {lane_other, lane_selected};
            end
            default: begin
              tp = {lane_selected, {TpLaneW{1'b0}}};
            end
          endcase
        end
      end
    end else begin
      adc_valid = 1'b0;
      adc_cycle = 48'd0;
      adc_word  = {NumCh * WordW{1'b0}};
    end
  end

  // PER-CYCLE CHECKS
  integer    known_cycles = 0;
  integer    reset_cycles = 0;
  integer    beats_seen = 0;
  integer    headers_seen = 0;
  integer    data_beats = 0;
  integer    held_cycles = 0;
  integer    ready_low_reset = 0;
  integer    ready_low_after = 0;
  reg        held = 1'b0;
  reg [WordW-1:0] held_data;
  reg [2:0]  held_user;
  reg        held_last;
  wire [5:0] control = {tvalid, tlast, tuser[0], pready, pslverr, irq};

  always @(negedge clk) begin
    #0.1;
    if (reset_seen && (!rst_ni || now < 0)) begin
      if (reset_edges > 0) begin
        reset_cycles = reset_cycles + 1;
        if (tready === 1'b0) ready_low_reset = ready_low_reset + 1;
        if (tvalid !== 1'b0 || tdata !== {WordW{1'b0}} || tuser !== 3'd0 || tlast !== 1'b0 ||
            prdata !== 32'd0 || pready !== 1'b0 || pslverr !== 1'b0 || irq !== 1'b0)
          fail("output not low in reset");
      end
    end else if (reset_seen) begin
      known_cycles = known_cycles + 1;
      if (^{control, tuser} === 1'bx) begin
        fail("control output unknown");
        $display("  tvalid %b tlast %b tuser %b pready %b pslverr %b irq %b", tvalid, tlast, tuser,
                 pready, pslverr, irq);
      end
      if (pready === 1'b1 && ^prdata === 1'bx) fail("prdata_o unknown with pready_o");

      // No packet can start before CTRL is written, so the stream outputs keep their reset values.
      if (ready_low) begin
        ready_low_after = ready_low_after + 1;
        if (tvalid !== 1'b0 || tdata !== {WordW{1'b0}} || tuser !== 3'd0 || tlast !== 1'b0) begin
          fail("stream output not low after reset with TREADY low");
          $display("  tvalid %b tlast %b tuser %b, tdata known %b", tvalid, tlast, tuser,
                   ^tdata !== 1'bx);
        end
      end

      // A beat held under TREADY low keeps every field.
      if (held) begin
        held_cycles = held_cycles + 1;
        if (tvalid !== 1'b1 || tdata !== held_data || tuser !== held_user || tlast !== held_last)
          fail("beat changed while TREADY was low");
      end

      if (tvalid === 1'b1) begin
        if (^tdata === 1'bx) fail("beat with unknown data");

        // Header beats on the port in the third cycle after the close
        if (tuser === 3'b001 && !held) begin
          if (headers_seen >= exp_records) begin
            fail("header beat that the model does not expect");
          end else if (now != stream_start + exp_header_cycle[headers_seen]) begin
            fail("header beat not in the third cycle after its close");
            $display("  record %0d: cycle %0d, expected %0d", headers_seen, now,
                     stream_start + exp_header_cycle[headers_seen]);
          end
          headers_seen = headers_seen + 1;
        end

        if (tready) begin
          if (beats_seen >= exp_beats) begin
            fail("beat that the model does not expect");
          end else begin
            if (tdata !== exp_data[beats_seen] || tuser !== exp_user[beats_seen] ||
                tlast !== exp_last[beats_seen]) begin
              fail("beat differs from the model");
              $display("  beat %0d: tuser %b tlast %b, expected tuser %b tlast %b", beats_seen,
                       tuser, tlast, exp_user[beats_seen], exp_last[beats_seen]);
              $display("  got      %h", tdata);
              $display("  expected %h", exp_data[beats_seen]);
            end
            if (tuser[0] === 1'b0) data_beats = data_beats + 1;
          end
          beats_seen = beats_seen + 1;
        end
      end
      held      = tvalid === 1'b1 && !tready;
      held_data = tdata;
      held_user = tuser;
      held_last = tlast;

      // RECORD interrupt is enabled, and irq_o rises in the third cycle after the first close.
      if (first_close >= 0 && now < stream_start + first_close + 3 && irq !== 1'b0)
        fail("irq_o high before the third cycle after the first close");
      if (first_close >= 0 && now == stream_start + first_close + 3) begin
        checks = checks + 1;
        if (irq !== 1'b1) fail("irq_o low in the third cycle after the first close");
      end
    end
  end

  // STIMULUS
  integer offset;

  initial begin
    adc_valid = 1'b0;
    adc_cycle = 48'd0;
    adc_word  = {NumCh * WordW{1'b0}};
    tp        = {NumTdc * TpLaneW{1'b0}};
    trig      = {TrigW{1'b0}};
    tready    = 1'b0;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = 12'd0;
    pwdata    = 32'd0;
    pstrb     = 4'd0;
    pprot     = 3'd0;

    make_plan;
    run_model;
    if (exp_records != 9 || exp_busy != 1 || exp_overflow != 1 || exp_other != 0)
      fail("model: the plan should give 9 records, 1 busy and 1 overflow trigger");
    $display("model: %0d records, %0d beats, %0d busy and %0d overflow triggers", exp_records,
             exp_beats, exp_busy, exp_overflow);

    // Reset from an unknown state
    repeat (3) @(negedge clk);
    rst_ni     = 1'b0;
    reset_seen = 1'b1;
    repeat (5) @(negedge clk);
    rst_ni = 1'b1;
    repeat (4) @(negedge clk);

    // Reset values
    reg_check("ID", AddrId, 32'h4151_0101);
    reg_check("CONFIG", AddrConfig, {12'd0, 4'd9, 8'd2, 8'd2});
    reg_check("CTRL after reset", AddrCtrl, 32'd0);
    reg_check("STATUS after reset", AddrStatus, 32'd0);
    reg_check("SEG_LOG2 after reset", AddrSegLog2, 32'd6);
    reg_check("REC after reset", AddrRec, 32'd32);
    reg_check("RD_MASK after reset", AddrRdMask, 32'd3);

    // Layout, interrupt and start before the first word
    reg_write(AddrSegLog2, SegLog2);
    reg_write(AddrPre, Pre);
    reg_write(AddrRec, Rec);
    reg_write(AddrDelay, Delay);
    reg_write(AddrTrigSrc, 32'd0);
    reg_write(AddrIrqEnable, 32'h1);
    reg_check("SEG_LOG2", AddrSegLog2, SegLog2);
    reg_check("PRE", AddrPre, Pre);
    reg_check("REC", AddrRec, Rec);
    reg_check("DELAY", AddrDelay, Delay);
    stream_start = now + 20;
    wait_until(stream_start + EnableAt);
    reg_write(AddrCtrl, 32'h3);

    // A layout write while enabled is refused and changes nothing.
    wait_until(stream_start + 10);
    apb_access(1'b1, AddrPre, 32'd8, ReadyCycles, 1'b1, rdata);
    reg_check("PRE after a refused write", AddrPre, Pre);

    // Between records: enabled, filling and the pre-window written
    wait_until(stream_start + StatusAt);
    reg_check("STATUS while filling", AddrStatus, 32'h7);

    // Engine records, then the TDC channel
    wait_until(stream_start + DisableAt);
    reg_write(AddrCtrl, 32'h2);
    wait_until(stream_start + IdleAt);
    reg_check("STATUS after the drain", AddrStatus, 32'd0);
    wait_until(stream_start + SourceAt);
    reg_write(AddrTrigSrc, (TdcCh << 8) | 1);
    reg_check("TRIG_SRC", AddrTrigSrc, (TdcCh << 8) | 1);
    wait_until(stream_start + ReenableAt);
    reg_write(AddrCtrl, 32'h3);
    wait_until(stream_start + Words + 60);
    reg_write(AddrCtrl, 32'h2);
    repeat (4) @(negedge clk);

    // Counters from TAKEN_COUNT to ABORTED_COUNT, and interrupts
    reg_check("STATUS at the end", AddrStatus, 32'd0);
    reg_check("TAKEN_COUNT", AddrTakenCount, exp_records);
    reg_check("READ_COUNT", AddrTakenCount + 12'h4, exp_records);
    reg_check("BUSY_COUNT", AddrTakenCount + 12'h8, exp_busy);
    for (offset = 12'hC; offset <= 12'h18; offset = offset + 4) begin
      reg_check("EARLY, LATE, RANGE and FULL_COUNT", AddrTakenCount + offset, 32'd0);
    end
    reg_check("OVERFLOW_COUNT", AddrTakenCount + 12'h1C, exp_overflow);
    reg_check("BROKEN_COUNT", AddrTakenCount + 12'h20, 32'd0);
    reg_check("ABORTED_COUNT", AddrAbortedCount, 32'd0);
    reg_check("IRQ_STATUS after the records", AddrIrqStatus, 32'h1);
    checks = checks + 1;
    if (irq !== 1'b1) fail("irq_o low with IRQ_STATUS.RECORD enabled");
    reg_write(AddrIrqStatus, 32'h1);
    repeat (2) @(negedge clk);
    checks = checks + 1;
    if (irq !== 1'b0) fail("irq_o still high after IRQ_STATUS was cleared");
    reg_check("IRQ_STATUS after W1C", AddrIrqStatus, 32'd0);

    // VERDICT
    if (headers_seen != exp_records) fail("header count differs from the model");
    if (beats_seen != exp_beats) fail("beat count differs from the model");
    if (data_beats != exp_records * NumCh * Beats) fail("data beat count differs from the model");
    if (held_cycles < 10) fail("too few beats held under TREADY low");
    if (known_cycles < Words + 100) fail("too few cycles checked after reset");
    if (reset_cycles < 3) fail("too few cycles checked in reset");
    if (ready_low_reset != reset_cycles) fail("TREADY not low in every cycle of reset");
    if (ready_low_after < ReadyLowUntil) fail("too few cycles checked with TREADY low after reset");
    if (checks < 35) fail("too few register checks");
    $display("%0d records checked (%0d header and %0d data beats), %0d beats held under TREADY low",
             headers_seen, headers_seen, data_beats, held_cycles);
    $display("stream of %0d words from cycle %0d, run ended in cycle %0d", Words, stream_start, now);
    $display("%0d APB checks, %0d cycles checked after reset and %0d in reset", checks,
             known_cycles, reset_cycles);
    $display("TREADY low in %0d cycles of reset and %0d after it, stream outputs low", ready_low_reset,
             ready_low_after);
    if (errors == 0) $display("PASSED");
    else $display("FAILED: %0d errors", errors);
    $finish;
  end

endmodule
