// Gate-level testbench of the small build, started from X.
`timescale 1ns / 1ps

module ctdc_gate_tb;

  localparam integer NumCh     = 2;
  localparam integer LaneW     = 85;
  localparam integer ResW      = 21;
  localparam integer MonW      = 40;
  localparam integer Latency   = 72;
  localparam integer MaxEvents = 512;
  localparam integer Rounds    = 40;
  localparam real    Period    = 2.222;

  // Nominal table and unit gain
  localparam signed [63:0] One   = 64'sd16777216;
  localparam signed [63:0] Gain  = 64'sd4194304;
  localparam integer       KLo   = 556;
  localparam integer       KHi   = 1110;
  localparam signed [63:0] Step  = 64'sd30199;
  localparam signed [63:0] Base  = 64'sd16762117;

  // Register offsets
  localparam [11:0] AddrTrigEn = 12'h00C;
  localparam [11:0] AddrStatus = 12'h02C;

  // DUT PORTS
  reg                      clk = 1'b0;
  reg                      rst_ni = 1'b1;
  reg  [ NumCh*ResW-1:0]   macro_res;
  reg                      mon_valid;
  reg  [ NumCh*MonW-1:0]   mon_count;
  reg                      axis_tready;
  reg                      psel;
  reg                      penable;
  reg                      pwrite;
  reg  [           11:0]   paddr;
  reg  [           31:0]   pwdata;
  reg  [            3:0]   pstrb;
  reg  [            2:0]   pprot;
  wire [      NumCh-1:0]   trig_arm;
  wire [      NumCh-1:0]   cal_arm;
  wire [            6:0]   tag;
  wire                     mon_strobe;
  wire [NumCh*LaneW-1:0]   tp;
  wire [           47:0]   cycle_count;
  wire                     axis_tvalid;
  wire [          127:0]   axis_tdata;
  wire                     axis_tlast;
  wire [           31:0]   prdata;
  wire                     pready;
  wire                     pslverr;
  wire                     irq;

  ctdc_top u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_ni),
    .trig_arm_o   (trig_arm),
    .cal_arm_o    (cal_arm),
    .tag_o        (tag),
    .mon_strobe_o (mon_strobe),
    .macro_res_i  (macro_res),
    .mon_valid_i  (mon_valid),
    .mon_count_i  (mon_count),
    .tp_o         (tp),
    .cycle_o      (cycle_count),
    .axis_tvalid_o(axis_tvalid),
    .axis_tready_i(axis_tready),
    .axis_tdata_o (axis_tdata),
    .axis_tlast_o (axis_tlast),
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

  always #(Period / 2) clk = ~clk;

  // CYCLE NUMBERING
  // Cycle 0 follows the second rising edge at which rst_ni is high.
  integer high_edges = 0;
  reg     reset_seen = 1'b0;
  integer now;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      high_edges <= 0;
    end else begin
      high_edges <= high_edges + 1;
    end
  end

  always @(*) now = high_edges - 2;

  // Rising edges seen in reset, so the reset check starts after the assertion has settled
  integer reset_edges = 0;

  always @(posedge clk) begin
    if (!rst_ni) reset_edges <= reset_edges + 1;
  end

  // CHECK REPORTING
  integer errors = 0;

  task fail(input [8*80-1:0] message);
    begin
      errors = errors + 1;
      $display("ERROR cycle %0d: %0s", now, message);
      if (errors >= 20) begin
        $display("FAILED: too many errors");
        $finish;
      end
    end
  endtask

  // EXPECTED FRACTION
  function signed [63:0] nominal_word(input integer code);
    reg signed [63:0] word;
    begin
      word = Step * code - Base;
      if (word < 0) word = 0;
      if (word > One - 1) word = One - 1;
      nominal_word = word;
    end
  endfunction

  function [23:0] expected_frac(input integer code, input ovf);
    reg signed [63:0] interval;
    reg signed [63:0] corrected;
    reg signed [63:0] frac;
    begin
      if (code < KLo) begin
        interval = One + nominal_word(KLo) - (KLo - code) * Step;
        if (interval < 0) interval = 0;
      end else if (code > KHi) begin
        interval = One + nominal_word(KHi) + (code - KHi) * Step;
        if (interval > 4 * One - 1) interval = 4 * One - 1;
      end else begin
        interval = One + nominal_word(code);
      end
      corrected = (Gain * interval) >>> 22;
      frac      = 2 * One - corrected;
      if (frac < 0) frac = 0;
      if (frac > One - 1) frac = One - 1;
      expected_frac = ovf ? 24'd0 : frac[23:0];
    end
  endfunction

  // SCOREBOARD
  integer      event_count = 0;
  integer      event_out[0:MaxEvents-1];
  integer      event_ch[0:MaxEvents-1];
  reg          event_ovf[0:MaxEvents-1];
  reg   [71:0] event_ts[0:MaxEvents-1];
  reg          event_done[0:MaxEvents-1];
  reg   [71:0] stream_ts[0:MaxEvents-1];
  integer      stream_expected = 0;
  integer      stream_seen = 0;

  task expect_event(input integer ch, input integer capture, input integer code, input ovf);
    begin
      if (event_count == MaxEvents) begin
        fail("scoreboard full");
      end else begin
        event_out[event_count]  = capture + Latency;
        event_ch[event_count]   = ch;
        event_ovf[event_count]  = ovf;
        event_ts[event_count]   = ({24'd0, 48'(capture - 2)} << 24) + expected_frac(code, ovf);
        event_done[event_count] = 1'b0;
        event_count             = event_count + 1;
      end
    end
  endtask

  // PER-CYCLE CHECKS
  wire [NumCh-1:0] tp_valid;
  wire [NumCh+NumCh+NumCh+3:0] control;
  genvar lane_index;

  for (lane_index = 0; lane_index < NumCh; lane_index = lane_index + 1) begin : gen_lane
    assign tp_valid[lane_index] = tp[lane_index*LaneW+84];
  end

  assign control = {trig_arm, cal_arm, tp_valid, axis_tvalid, pready, pslverr, irq};

  integer   known_cycles = 0;
  integer   reset_cycles = 0;
  integer   lane;
  integer   index;
  integer   match;
  integer   previous_ch;
  reg [23:0] previous_frac;
  reg        previous_valid;
  reg [LaneW-1:0] lane_bits;

  always @(negedge clk) begin
    if (reset_seen && !rst_ni) begin
      // While in reset every output is low.
      if (reset_edges > 0) begin
        reset_cycles = reset_cycles + 1;
        if (control !== 0) fail("control output not low in reset");
      end
    end else if (reset_seen && high_edges >= 2) begin
      known_cycles = known_cycles + 1;
      if (^control === 1'bx) fail("control output unknown");
      if (cycle_count !== 48'(now)) fail("cycle_o differs from the cycle number");
      if (tag !== 7'(now)) fail("tag_o differs from the cycle number");

      // Trigger-position bus against the scoreboard
      previous_valid = 1'b1;
      for (lane = 0; lane < NumCh; lane = lane + 1) begin
        lane_bits = tp[lane*LaneW+:LaneW];
        if (lane_bits[84] === 1'b1) begin
          if (!previous_valid) fail("valid lane above an empty lane");
          if (lane > 0 && (lane_bits[23:0] < previous_frac ||
                           (lane_bits[23:0] == previous_frac && lane_bits[82:80] <= previous_ch)))
            fail("lanes out of order");
          previous_frac = lane_bits[23:0];
          previous_ch   = lane_bits[82:80];
          match = -1;
          for (index = 0; index < event_count; index = index + 1) begin
            if (!event_done[index] && event_out[index] == now && event_ch[index] == lane_bits[82:80])
              match = index;
          end
          if (match < 0) begin
            fail("event on tp_o that no trigger expects here");
            $display("  lane %0d ch %0d ts %h", lane, lane_bits[82:80], lane_bits[71:0]);
          end else begin
            event_done[match] = 1'b1;
            if (lane_bits[71:0] !== event_ts[match] || lane_bits[83] !== event_ovf[match] ||
                lane_bits[79:72] !== 8'd0) begin
              fail("event fields differ");
              $display("  ch %0d got ts %h ovf %b ver %h, expected ts %h ovf %b ver 00",
                       event_ch[match], lane_bits[71:0], lane_bits[83], lane_bits[79:72],
                       event_ts[match], event_ovf[match]);
            end
            stream_ts[stream_expected] = event_ts[match];
            stream_expected = stream_expected + 1;
          end
        end else begin
          previous_valid = 1'b0;
        end
      end
      for (index = 0; index < event_count; index = index + 1) begin
        if (!event_done[index] && event_out[index] <= now) begin
          fail("event missing on tp_o");
          $display("  ch %0d due in cycle %0d", event_ch[index], event_out[index]);
          event_done[index] = 1'b1;
        end
      end

      // Stream log in the order of the bus
      if (axis_tvalid === 1'b1 && axis_tready === 1'b1) begin
        if (stream_seen >= stream_expected) begin
          fail("stream record without an event");
        end else if (axis_tdata[127:126] !== 2'd0 || axis_tdata[71:0] !== stream_ts[stream_seen]) begin
          fail("stream record differs from the bus");
        end
        stream_seen = stream_seen + 1;
      end
    end
  end

  // APB
  // Setup in one cycle, then access cycles until pready_o, so wait states are allowed.
  task apb_access(input write, input [11:0] address, input [31:0] wdata, output [31:0] rdata,
                  output error);
    integer waits;
    begin
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = write;
      paddr   = address;
      pwdata  = wdata;
      pstrb   = 4'hF;
      @(negedge clk);
      penable = 1'b1;
      waits   = 0;
      while (pready !== 1'b1 && waits < 64) begin
        @(negedge clk);
        waits = waits + 1;
      end
      if (waits == 64) fail("APB access not answered");
      rdata = prdata;
      error = pslverr;
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
    end
  endtask

  // MACRO RESULTS
  task drive_result(input integer ch, input valid, input ovf, input [10:0] code, input [6:0] stop_tag);
    begin
      macro_res[ch*ResW+:ResW] = {valid, 1'b0, ovf, code, stop_tag};
    end
  endtask

  // One round fires a trigger edge on each selected channel while its arm is high.
  integer round_fire[0:NumCh-1];
  integer round_code[0:NumCh-1];
  integer round_ovf[0:NumCh-1];
  integer round_age[0:NumCh-1];
  integer round_delay[0:NumCh-1];
  integer edge_cycle[0:NumCh-1];
  integer capture[0:NumCh-1];
  integer arrival[0:NumCh-1];
  reg [6:0] stop_tag[0:NumCh-1];

  task run_round;
    integer ch;
    integer waited;
    integer last;
    integer start;
    begin
      waited = 0;
      while (trig_arm !== {NumCh{1'b1}} && waited < 1000) begin
        @(negedge clk);
        waited = waited + 1;
      end
      if (waited == 1000) fail("trig_arm_o does not rise");
      start = now;
      last  = now;
      for (ch = 0; ch < NumCh; ch = ch + 1) begin
        edge_cycle[ch] = start + round_delay[ch];
        capture[ch]    = edge_cycle[ch] + 2;
        arrival[ch]    = capture[ch] + round_age[ch];
        if (round_fire[ch] && arrival[ch] + 2 > last) last = arrival[ch] + 2;
      end
      while (now <= last) begin
        for (ch = 0; ch < NumCh; ch = ch + 1) begin
          if (round_fire[ch]) begin
            if (now == edge_cycle[ch]) begin
              if (trig_arm[ch] !== 1'b1) fail("trigger edge while not armed");
              expect_event(ch, capture[ch], round_code[ch], round_ovf[ch] != 0);
            end
            if (now == capture[ch]) stop_tag[ch] = tag;
            drive_result(ch, now == arrival[ch], round_ovf[ch] != 0, round_code[ch], stop_tag[ch]);
            if (now == arrival[ch] + 2 && trig_arm[ch] !== 1'b0)
              fail("trig_arm_o still high two cycles after a result");
          end
        end
        @(negedge clk);
      end
      for (ch = 0; ch < NumCh; ch = ch + 1) begin
        drive_result(ch, 1'b0, 1'b0, 11'd0, 7'd0);
      end
    end
  endtask

  task set_round(input integer ch, input integer fire, input integer code, input integer ovf,
                 input integer age, input integer delay);
    begin
      round_fire[ch]  = fire;
      round_code[ch]  = code;
      round_ovf[ch]   = ovf;
      round_age[ch]   = age;
      round_delay[ch] = delay;
    end
  endtask

  // STIMULUS
  reg [31:0] rdata;
  reg        error;
  integer    seed = 7;
  integer    round;
  integer    polls;

  initial begin
    macro_res   = 0;
    mon_valid   = 1'b0;
    mon_count   = 0;
    axis_tready = 1'b1;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = 12'd0;
    pwdata      = 32'd0;
    pstrb       = 4'd0;
    pprot       = 3'd0;

    // Reset from an unknown state
    repeat (3) @(negedge clk);
    rst_ni     = 1'b0;
    reset_seen = 1'b1;
    repeat (5) @(negedge clk);
    rst_ni = 1'b1;
    repeat (3) @(negedge clk);

    // Initialization
    polls = 0;
    rdata = 32'd0;
    while (rdata[0] !== 1'b1 && polls < 100) begin
      repeat (60) @(negedge clk);
      apb_access(1'b0, AddrStatus, 32'd0, rdata, error);
      if (error !== 1'b0) fail("STATUS read errored");
      polls = polls + 1;
    end
    if (polls == 100) fail("STATUS.INIT_DONE never set");
    $display("INIT_DONE read in cycle %0d", now);

    apb_access(1'b1, AddrTrigEn, {NumCh{1'b1}}, rdata, error);
    if (error !== 1'b0) fail("TRIG_EN write errored");
    apb_access(1'b0, AddrTrigEn, 32'd0, rdata, error);
    if (error !== 1'b0 || rdata !== {{32 - NumCh{1'b0}}, {NumCh{1'b1}}}) fail("TRIG_EN reads back wrong");

    // Directed rounds: range edges, ties, sorting, overflow and the age limits
    set_round(0, 1, 800, 0, 10, 0);
    set_round(1, 0, 0, 0, 1, 0);
    run_round;
    set_round(0, 0, 0, 0, 1, 0);
    set_round(1, 1, KLo, 0, 56, 0);
    run_round;
    set_round(0, 1, 700, 0, 20, 0);
    set_round(1, 1, 900, 0, 20, 0);
    run_round;
    set_round(0, 1, 1000, 0, 5, 0);
    set_round(1, 1, 1000, 0, 33, 0);
    run_round;
    set_round(0, 1, 1234, 1, 12, 0);
    set_round(1, 1, KHi, 0, 12, 0);
    run_round;
    set_round(0, 1, 0, 0, 40, 0);
    set_round(1, 1, 2047, 0, 41, 0);
    run_round;
    set_round(0, 1, KLo - 1, 0, 1, 0);
    set_round(1, 1, KHi + 1, 0, 56, 1);
    run_round;
    set_round(0, 1, 600, 0, 56, 0);
    set_round(1, 1, 600, 1, 1, 0);
    run_round;

    // Random rounds on a fixed seed
    for (round = 0; round < Rounds; round = round + 1) begin
      set_round(0, ($random(seed) & 3) != 0, 500 + ($random(seed) & 1023) % 700,
                ($random(seed) & 15) == 0, 1 + ($random(seed) & 1023) % 56, $random(seed) & 3);
      set_round(1, ($random(seed) & 3) != 0, 500 + ($random(seed) & 1023) % 700,
                ($random(seed) & 15) == 0, 1 + ($random(seed) & 1023) % 56, $random(seed) & 3);
      if (round % 8 == 7) begin
        round_code[0] = $random(seed) & 2047;
        round_code[1] = $random(seed) & 2047;
      end
      if (!round_fire[0] && !round_fire[1]) round_fire[round % 2] = 1;
      run_round;
    end

    repeat (Latency + 10) @(negedge clk);

    // VERDICT
    for (index = 0; index < event_count; index = index + 1) begin
      if (!event_done[index]) fail("event never seen");
    end
    if (stream_seen != stream_expected) fail("stream record count differs from the bus");
    if (event_count < 50) fail("too few events");
    if (known_cycles < 500) fail("too few cycles checked after reset");
    if (reset_cycles < 3) fail("too few cycles checked in reset");
    $display("%0d events, %0d stream records, %0d cycles checked after reset", event_count,
             stream_seen, known_cycles);
    if (errors == 0) $display("PASSED");
    else $display("FAILED: %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(Period * 40000);
    $display("FAILED: time-out in cycle %0d", now);
    $finish;
  end

endmodule
