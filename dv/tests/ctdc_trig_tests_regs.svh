/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Every read below is also compared with the model by the scoreboard. The checks written here
// use values typed from the register map.

localparam int unsigned RwRegs = 15;
localparam int unsigned RoRegs = 7;

// Read-write registers: address, reset value and field bits
function automatic void rw_reg(int index, output logic [11:0] addr, output logic [31:0] reset_value,
                               output logic [31:0] fields);
  case (index)
    0: {addr, reset_value, fields} = {12'h008, 32'h0000_0000, 32'h0000_0001};
    1: {addr, reset_value, fields} = {12'h01C, 32'h0000_0000, 32'h0000_000F};
    2: {addr, reset_value, fields} = {12'h020, 32'h0000_0000, 32'h0000_77F3};
    3: {addr, reset_value, fields} = {12'h024, 32'h0000_0000, 32'h0000_FFFF};
    4: {addr, reset_value, fields} = {12'h028, 32'h0000_0080, 32'h0000_FFFF};
    5: {addr, reset_value, fields} = {12'h02C, 32'h0000_0040, 32'h0000_FFFF};
    6: {addr, reset_value, fields} = {12'h030, 32'h0000_0080, 32'h0000_FFFF};
    7: {addr, reset_value, fields} = {12'h034, 32'h0000_0000, 32'h00FF_FFFF};
    8: {addr, reset_value, fields} = {12'h038, 32'h00FF_FFFF, 32'h00FF_FFFF};
    9: {addr, reset_value, fields} = {12'h03C, 32'h0000_0040, 32'hFFFF_FFFF};
    10: {addr, reset_value, fields} = {12'h040, 32'h0001_0000, 32'hFFFF_FFFF};
    11: {addr, reset_value, fields} = {12'h044, 32'h0000_0000, 32'hFFFF_FFFF};
    12: {addr, reset_value, fields} = {12'h048, 32'h0000_0000, 32'hFFFF_FFFF};
    13: {addr, reset_value, fields} = {12'h04C, 32'h0000_0000, 32'hFFFF_FFFF};
    default: {addr, reset_value, fields} = {12'h050, 32'h0000_0000, 32'hFFFF_FFFF};
  endcase
endfunction

function automatic logic [11:0] rw_addr(int index);
  logic [11:0] addr;
  logic [31:0] reset_value;
  logic [31:0] fields;
  rw_reg(index, addr, reset_value, fields);
  return addr;
endfunction

// Read-only registers
function automatic logic [11:0] ro_addr(int index);
  case (index)
    0: return 12'h000;
    1: return 12'h004;
    2: return 12'h070;
    3: return 12'h074;
    4: return 12'h078;
    5: return 12'h07C;
    default: return 12'h080;
  endcase
endfunction

task automatic read_expect(string what, logic [11:0] addr, logic [31:0] expected,
                           logic [31:0] mask = '1);
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & mask) !== (expected & mask)) begin
    tb_error($sformatf("%s: 0x%03h = 0x%08h, expected 0x%08h", what, addr, data, expected));
  end
endtask

function automatic logic [3:0] random_strobes();
  return ($urandom % 3 == 0) ? 4'($urandom) : 4'hF;
endfunction

function automatic logic [31:0] strobe_merge(logic [31:0] old, logic [31:0] data,
                                             logic [3:0] strb);
  logic [31:0] result;
  result = old;
  for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = data[8*b+:8];
  return result;
endfunction

// REGISTER ACCESS
task automatic regs_test();
  logic [31:0] value;
  logic [31:0] shadow     [RwRegs];
  logic [31:0] fields     [RwRegs];
  logic [ 3:0] strb;
  logic [11:0] addr;
  logic [31:0] data;
  tb_reset();
  adc_start({$urandom, $urandom} & CycleMask, 10.0);

  // Identification from the register map
  read_expect("ID", 12'h000, 32'h5447_0100);
  read_expect("CONFIG", 12'h004, 32'(NumCh) | (32'd8 << 8) | (32'd14 << 16));

  // Reset values
  for (int r = 0; r < RwRegs; r++) begin
    rw_reg(r, addr, shadow[r], fields[r]);
    read_expect("reset value", addr, shadow[r]);
  end
  for (int r = 2; r < RoRegs; r++) read_expect("reset value", ro_addr(r), '0);
  read_expect("STATUS after reset", AddrStatus, '0);
  read_expect("IRQ_STATUS after reset", AddrIrqStatus, '0);
  read_expect("TRIG_COUNT after reset", AddrTrigCount, '0);
  read_expect("FORCED_COUNT after reset", AddrForcedCount, '0);
  read_expect("GAP_COUNT after reset", AddrGapCount, '0);

  // Read-write registers with byte strobes, fields only
  for (int round = 0; round < 6; round++) begin
    for (int r = 1; r < RwRegs; r++) begin
      value = $urandom;
      strb = random_strobes();
      reg_write(rw_addr(r), value, strb);
      shadow[r] = strobe_merge(shadow[r], value, strb) & fields[r];
      read_expect("read-write", rw_addr(r), shadow[r]);
    end
  end
  reg_write(AddrCtrl, 32'hFFFF_FFFE);
  read_expect("CTRL bit 0 only", AddrCtrl, 32'h0);
  reg_write(AddrCtrl, 32'h1, 4'h0);
  read_expect("CTRL with strobes low", AddrCtrl, 32'h0);

  // Read-only registers refuse writes and keep their value
  for (int r = 0; r < RoRegs; r++) reg_write(ro_addr(r), $urandom, random_strobes(), 1'b1);
  read_expect("ID after a write", 12'h000, 32'h5447_0100);
  read_expect("CONFIG after a write", 12'h004, 32'(NumCh) | (32'd8 << 8) | (32'd14 << 16));

  // Write-only registers read as 0, APPLY with bit 0 clear does nothing
  read_expect("CMD", AddrCmd, '0);
  read_expect("APPLY", AddrApply, '0);
  reg_write(AddrApply, 32'hFFFF_FFFE);
  if (u_apb.last_ready_cycle - u_apb.last_setup_cycle != ReadyCycles) begin
    tb_error("APPLY with bit 0 clear did not answer in cycle n + 2");
  end
  reg_write(AddrApply, 32'h1, 4'hE);
  if (u_apb.last_ready_cycle - u_apb.last_setup_cycle != ReadyCycles) begin
    tb_error("APPLY with strobe 0 low did not answer in cycle n + 2");
  end

  // Unmapped addresses
  for (int k = 0; k < 40; k++) begin
    case (k)
      0: addr = 12'h054;
      1: addr = 12'h058;
      2: addr = 12'h05C;
      3: addr = 12'h06C;
      4: addr = 12'h084;
      5: addr = 12'hFFC;
      default: addr = {10'(12'h088 / 4 + $urandom % (1024 - 12'h088 / 4)), 2'b00};
    endcase
    reg_read(addr, data, 1'b1);
    if (data !== '0) tb_error($sformatf("unmapped read 0x%03h returned 0x%08h", addr, data));
    reg_write(addr, $urandom, random_strobes(), 1'b1);
  end

  // STATUS takes W1C on CFG_ERR only
  reg_write(AddrStatus, 32'hFFFF_FFFF);
  read_expect("STATUS after a write", AddrStatus, '0);
  min_records = 0;
endtask

// APPLY REFUSALS
// Each inconsistent set is refused with PSLVERR and CFG_ERR and leaves the active set, which
// an edge checks afterwards. The boundary cases next to each rule are accepted.
task automatic apply_refuse_test();
  tb_set_t     good;
  tb_set_t     bad;
  logic [31:0] value;
  longint      t;
  good = default_set();
  good.primary = $urandom % NumCh;
  good.mode = ModeRunt;
  good.polarity = SlopeEither;
  good.ta = 180;
  good.ha = 20;
  good.tb = 60;
  good.hb = 6;
  start_engine(good);
  reg_write(AddrIrqEnable, 32'h8);
  for (int k = 0; k < 22; k++) begin
    bad = good;
    case (k)
      0: bad.ha = bad.ta + 1;
      1: bad.hb = bad.tb + 1;
      2: bad.hc = bad.tc + 1;
      3: bad.tb = bad.ta - bad.ha;
      4: bad.tb = bad.ta - bad.ha + 5;
      5: begin
        bad.lo = 100;
        bad.hi = 99;
      end
      6: bad.primary = NumCh;
      7: bad.clock = NumCh;
      8: bad.primary = 255;
      9: bad.edge_slope = 3;
      10: bad.polarity = 3;
      11: bad.arming = 3;
      12: begin
        bad.ha = 0;
        bad.ta = 0;
        bad.hc = 200;
        bad.tc = 199;
      end
      // Accepted boundaries
      13: bad.ha = bad.ta - bad.tb - 1;
      14: bad.hc = bad.tc;
      15: begin
        bad.lo = 77;
        bad.hi = 77;
      end
      16: bad.primary = NumCh - 1;
      17: bad.clock = NumCh - 1;
      18: begin
        bad.mode = ModeEdge;
        bad.tb = 250;
      end
      19: bad.cond = 3;
      20: bad.holdoff = 0;
      default: bad.auto_timeout = 0;
    endcase
    write_set(bad);
    apply(k >= 13);
    if (k < 13) begin
      read_expect("STATUS after a refused APPLY", AddrStatus, 32'h100, 32'h100);
      read_expect("IRQ_STATUS after a refused APPLY", AddrIrqStatus, 32'h8, 32'h8);
      if (irq !== 1'b1) tb_error("irq_o low with CFG_ERR enabled and set");
      reg_write(AddrStatus, 32'h100, 4'h1);
      read_expect("CFG_ERR kept by a write with strobe 1 low", AddrStatus, 32'h100, 32'h100);
      reg_write(AddrStatus, 32'h100, 4'h2);
      reg_write(AddrIrqStatus, 32'h8);
      read_expect("STATUS after W1C", AddrStatus, 32'h0, 32'h100);
    end else begin
      read_expect("STATUS after an accepted APPLY", AddrStatus, 32'h0, 32'h100);
    end

    // Runts checked under whichever set is active
    t = now_fs() + 2 * TRefFs;
    u_adc.pulse(good.primary, t, 40 * SampleFs, 120.0, SampleFs);
    u_adc.pulse(good.primary, t + 100 * SampleFs, 40 * SampleFs, 240.0, SampleFs);
    run_until(t + 200 * SampleFs);
    drain();
    if (k >= 13) begin
      write_set(good);
      apply();
    end
  end
  min_records = 10;
endtask

// APB TIMING
// Back-to-back transfers of every kind, each answered in cycle n + 2 and an accepted APPLY in
// cycle n + 9. The scoreboard checks the answer cycle of every transfer.
task automatic apb_timing_test();
  logic [31:0] data;
  tb_reset();
  adc_start({$urandom, $urandom} & CycleMask, 10.0);
  for (int k = 0; k < 200; k++) begin
    case ($urandom % 6)
      0: reg_read(rw_addr($urandom % RwRegs), data);
      1: reg_write(rw_addr(1 + $urandom % (RwRegs - 1)), $urandom & 32'h0000_0003);
      2: reg_read(ro_addr($urandom % RoRegs), data);
      3: reg_read(12'h0F0, data, 1'b1);
      4: begin
        reg_write(AddrMode, 32'h0);
        reg_write(AddrSource, 32'h0);
        reg_write(AddrLevelA, 32'h1080);
        reg_write(AddrWidthLo, 32'h0);
        apply();
      end
      default: reg_read(AddrStatus, data);
    endcase
    if (u_apb.last_ready_cycle - u_apb.last_setup_cycle != ReadyCycles &&
        u_apb.last_ready_cycle - u_apb.last_setup_cycle != ApplyReadyCycles) begin
      tb_error($sformatf("transfer set up in cycle %0d answered in cycle %0d",
                         u_apb.last_setup_cycle, u_apb.last_ready_cycle));
    end
    if ($urandom % 4 == 0) wait_cycles($urandom % 3);
  end
  min_records = 0;
endtask

// COUNTERS
// Records and gaps counted, writes clearing whatever the strobes, and a write meeting an
// increment in one cycle.
task automatic counters_test();
  tb_set_t s;
  longint  t;
  longint  due;
  logic [31:0] data;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.edge_slope = SlopeEither;
  start_engine(s);
  for (int round = 0; round < 12; round++) begin
    t = now_fs() + 3 * TRefFs;
    for (int k = 0; k < 4; k++) begin
      edge_pulse(s.primary, t, 80);
      t = t + 6 * TRefFs;
    end
    u_adc.gap(next_adc_cycle() + 5 + $urandom % 20, 1 + $urandom % 2);
    command(1'b0, 1'b1);
    run_until(t);
    reg_read(AddrTrigCount, data);
    reg_read(AddrForcedCount, data);
    reg_read(AddrGapCount, data);

    // A clearing write whose cycle n + 1 holds the next record or gap
    t = now_fs() + 3 * TRefFs;
    edge_pulse(s.primary, t, 80);
    if (round % 3 == 2) u_adc.gap(next_adc_cycle() + 8, 1);
    wait_cycles(2);
    due = -1;
    if (round % 3 == 2) begin
      due = present_cycle(next_adc_cycle() + 6) + 1;
    end else begin
      for (int w = 0; w < 40 && u_sb.model.expect_q.size() == 0; w++) @(posedge clk);
      if (u_sb.model.expect_q.size() != 0) due = u_sb.model.expect_q[0].cycle;
    end
    if (due > cyc + 2) begin
      at_cycle(due - 1);
      reg_write((round % 3 == 2) ? AddrGapCount :
                (round % 3 == 1) ? AddrForcedCount : AddrTrigCount, $urandom, 4'h0);
    end else begin
      reg_write(AddrTrigCount, 32'h0, 4'h0);
    end
    reg_read(AddrTrigCount, data);
    reg_read(AddrGapCount, data);
    drain();
  end
  min_records = 40;
endtask

// LAST RECORD SNAPSHOT
// LAST_TS0 reads timed around a record's cycle; the other words read after the next record
// must still hold the snapshot.
task automatic last_ts_test();
  tb_set_t     s;
  longint      t;
  longint      due;
  logic [31:0] data;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.mode = ModeWidth;
  s.polarity = SlopeEither;
  s.cond = CondInside;
  s.lo = 1;
  s.hi = 1000;
  start_engine(s);
  for (int k = 0; k < 5; k++) reg_read(AddrLastTs1 + 4 * (k % 4), data);
  for (int round = 0; round < 16; round++) begin
    t = now_fs() + 3 * TRefFs;
    u_adc.pulse(s.primary, t, samples_fs(50 + $urandom % 200), 240.0, samples_fs($urandom % 4));
    wait_cycles(3);
    while (u_sb.model.expect_q.size() == 0) @(posedge clk);
    due = u_sb.model.expect_q[0].cycle;
    // Setup in due - 2, due - 1 or due: the read of cycle n + 1 sees the record from n + 1 on
    at_cycle(due - 2 + round % 3);
    reg_read(AddrLastTs0, data);
    wait_cycles(40);
    t = now_fs() + 2 * TRefFs;
    u_adc.pulse(s.primary, t, samples_fs(50), 240.0, 0);
    run_until(t + 4 * TRefFs);
    drain();
    reg_read(AddrLastTs1, data);
    reg_read(AddrLastTs2, data);
    reg_read(AddrLastInfo, data);
    reg_read(AddrLastWidth, data);
  end
  min_records = 30;
endtask

// INTERRUPTS
// Each source with its enable, irq_o checked every cycle by the scoreboard, and a W1C meeting
// a hardware set in one cycle.
task automatic irq_test();
  tb_set_t     s;
  longint      t;
  longint      due;
  logic [31:0] data;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.arming = ArmSingle;
  start_engine(s);
  for (int round = 0; round < 16; round++) begin
    reg_write(AddrIrqEnable, 32'(1 << (round % 4)) | (round >= 8 ? 32'hF : 32'h0));
    case (round % 4)
      0: begin
        command(1'b1, 1'b1);
        drain(30);
      end
      1: begin
        command(1'b1, 1'b0);
        t = now_fs() + 3 * TRefFs;
        edge_pulse(s.primary, t, 60);
        run_until(t + 3 * TRefFs);
        drain(30);
      end
      2: begin
        u_adc.gap(next_adc_cycle() + 3, 2);
        drain(30);
      end
      default: begin
        reg_write(AddrLevelA, 32'h0000_FF10);
        apply(1'b0);
        reg_write(AddrLevelA, 32'h0000_1080);
      end
    endcase
    reg_read(AddrIrqStatus, data);
    if (!data[round%4]) tb_error($sformatf("IRQ_STATUS bit %0d not set", round % 4));
    if (irq !== 1'b1) tb_error($sformatf("irq_o low with IRQ_STATUS bit %0d enabled", round % 4));
    reg_write(AddrIrqStatus, 32'hF, 4'h0);
    reg_write(AddrIrqStatus, 32'hF);
    wait_cycles(2);
    if (irq !== 1'b0) tb_error("irq_o high after IRQ_STATUS was cleared");
  end

  // W1C of TRIG in the cycle of a record's update
  for (int round = 0; round < 4; round++) begin
    command(1'b1, 1'b1);
    wait_cycles(2);
    due = u_sb.model.expect_q.size() != 0 ? u_sb.model.expect_q[0].cycle : -1;
    if (due > cyc + 2) begin
      at_cycle(due - 1 + round % 2);
      reg_write(AddrIrqStatus, 32'h1);
    end
    drain(30);
    reg_read(AddrIrqStatus, data);
    reg_write(AddrIrqStatus, 32'hF);
  end
  min_records = 8;
endtask

// RESET IN MID-TRAFFIC
// Reset falls while records are in flight; none of them may leave after it. Every reset is
// followed by an access set up in cycle 0.
task automatic reset_traffic_test();
  tb_set_t     s;
  longint      t;
  longint      walk_end;
  logic [31:0] data;
  s = default_set();
  s.primary = $urandom % NumCh;
  s.edge_slope = SlopeEither;
  s.arming = ArmAuto;
  s.auto_timeout = 3;
  start_engine(s);
  walk_end = 0;
  for (int round = 0; round < 8; round++) begin
    t = now_fs() + 2 * TRefFs;
    if (t < walk_end) t = walk_end;
    walk_end = level_walk(s.primary, t, 30, 12.0, 120.0, 243.0, 5, 60, 3);
    wait_cycles(20 + $urandom % 100);
    while (u_sb.model.expect_q.size() == 0) @(posedge clk);
    wait_cycles($urandom % 6);
    tb_reset(1 + $urandom % 4);
    case (round % 3)
      0: read_expect("ID in cycle 0", 12'h000, 32'h5447_0100);
      1: reg_write(AddrCtrl, 32'h1);
      default: command(1'b0, 1'b1);
    endcase
    if (u_apb.last_setup_cycle != 0 || u_apb.last_ready_cycle != 2) begin
      tb_error($sformatf("first access after reset set up in cycle %0d, answered in %0d",
                         u_apb.last_setup_cycle, u_apb.last_ready_cycle));
    end
    reg_read(AddrStatus, data);
    write_set(s);
    apply();
    enable(1'b1);
  end
  min_records = 20;
endtask

// APB TRANSFERS MEETING A RESET
// A transfer set up during reset, or in progress when rst_ni falls, is answered as if set up in
// cycle 0.
task automatic apb_reset_meet_test();
  logic [31:0] data;
  bit          err;
  logic [31:0] value;
  bit          is_write;
  tb_reset();
  adc_start({$urandom, $urandom} & CycleMask, 10.0);
  u_apb.timing_check = 1'b0;
  for (int round = 0; round < 12; round++) begin
    is_write = round % 2;
    value = 32'(65 + $urandom % 5000);
    if (round < 6) begin
      // Setup phase sampled in reset
      @(negedge clk);
      #(TRefFs / 7);
      rst_ni = 1'b0;
      fork
        begin
          repeat (1 + $urandom % 3) @(negedge clk);
          u_apb.setup_start(is_write, is_write ? AddrHoldoff : AddrId, value, '1);
          u_apb.access_hold(data, err);
        end
        begin
          repeat (4) @(negedge clk);
          #(TRefFs / 5);
          rst_ni = 1'b1;
        end
      join
    end else begin
      // Reset falls inside the transfer
      tb_reset();
      wait_cycles(3 + $urandom % 10);
      fork
        begin
          u_apb.setup_start(is_write, is_write ? AddrHoldoff : AddrId, value, '1);
          u_apb.access_hold(data, err);
        end
        begin
          @(negedge clk);
          #(longint'($urandom % 32'(TRefFs)) + 1);
          rst_ni = 1'b0;
          repeat (2 + $urandom % 3) @(negedge clk);
          #(TRefFs / 5);
          rst_ni = 1'b1;
        end
      join
    end
    if (u_apb.last_ready_cycle != 2 || err) begin
      tb_error($sformatf("round %0d: answered in cycle %0d with PSLVERR %0d", round,
                         u_apb.last_ready_cycle, err));
    end
    if (!is_write && data !== 32'h5447_0100) tb_error($sformatf("ID read 0x%08h", data));
    if (is_write) read_expect("HOLDOFF written across reset", AddrHoldoff, value);
  end
  u_apb.timing_check = 1'b1;
  min_records = 0;
endtask

// DISPATCH
task automatic run_regs_test(input string name, inout bit found);
  case (name)
    "trig_regs": regs_test();
    "trig_apply_refuse": apply_refuse_test();
    "trig_apb_timing": apb_timing_test();
    "trig_counters": counters_test();
    "trig_last_ts": last_ts_test();
    "trig_irq": irq_test();
    "trig_reset_traffic": reset_traffic_test();
    "trig_apb_reset_meet": apb_reset_meet_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
