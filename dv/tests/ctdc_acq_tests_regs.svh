/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Every read below is also compared with the model by the scoreboard. The checks written here
// use values typed from the register map.

localparam int unsigned AcqRwRegs = 10;

// Read-write registers: address, reset value and field bits
function automatic void acq_rw_reg(int index, output logic [11:0] addr,
                                   output logic [31:0] reset_value, output logic [31:0] fields);
  logic [31:0] all_ch;
  all_ch = 32'((1 << NumCh) - 1);
  case (index)
    0: {addr, reset_value, fields} = {12'h018, 32'h0000_0000, 32'h0000_000F};
    1: {addr, reset_value, fields} = {12'h020, 32'h0000_0006, 32'h0000_000F};
    2: {addr, reset_value, fields} = {12'h024, 32'h0000_0000, 32'h0000_3FFF};
    3: {addr, reset_value, fields} = {12'h028, 32'h0000_0020, 32'h0000_3FFF};
    4: {addr, reset_value, fields} = {12'h02C, 32'h0000_0000, 32'hFFFF_FFFF};
    5: {addr, reset_value, fields} = {12'h030, 32'h0000_0000, 32'h0000_007F};
    6: {addr, reset_value, fields} = {12'h034, 32'h0000_0000, 32'h0000_0701};
    7: {addr, reset_value, fields} = {12'h038, all_ch, all_ch};
    8: {addr, reset_value, fields} = {12'h03C, 32'h0000_0000, 32'h0000_1F03};
    default: {addr, reset_value, fields} = {12'h008, 32'h0000_0000, 32'h0000_0003};
  endcase
endfunction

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

// Consistency rules of a CTRL write that sets ENABLE, written here apart from the model
function automatic bit layout_consistent(int unsigned k, int unsigned pre, int unsigned rec,
                                         bit tdc, int unsigned ch);
  if (k < 3 || k > 9) return 1'b0;
  if (rec % 32 != 0 || rec < 32 || rec > ((1 << k) - 1) * 32) return 1'b0;
  if (pre > rec) return 1'b0;
  if (tdc && ch >= NumTdc) return 1'b0;
  return 1'b1;
endfunction

localparam logic [31:0] StatusCfgErr = 32'h0000_0100;

// One layout tried with ENABLE: refused ones set CFG_ERR and the ERROR interrupt, which the
// test clears again.
task automatic try_layout(int unsigned k, int unsigned pre, int unsigned rec, bit tdc,
                          int unsigned ch);
  bit ok;
  ok = layout_consistent(k, pre, rec, tdc, ch);
  reg_write(AddrSegLog2, 32'(k));
  reg_write(AddrPre, 32'(pre));
  reg_write(AddrRec, 32'(rec));
  reg_write(AddrTrigSrc, {21'd0, 3'(ch), 7'd0, tdc});
  ctrl(1'b1, 1'b0, !ok);
  if (ok) begin
    read_expect("CTRL after an accepted ENABLE", AddrCtrl, 32'h1);
    ctrl(1'b0, 1'b0);
  end else begin
    read_expect("CTRL after a refused ENABLE", AddrCtrl, 32'h0);
    read_expect("CFG_ERR after a refused ENABLE", AddrStatus, StatusCfgErr, StatusCfgErr);
    read_expect("ERROR interrupt after a refused ENABLE", AddrIrqStatus, 32'h8);
    reg_write(AddrStatus, 32'hFFFF_FFFF, 4'b1101);  // byte 1 not strobed
    read_expect("CFG_ERR after an unstrobed W1C", AddrStatus, StatusCfgErr, StatusCfgErr);
    reg_write(AddrStatus, StatusCfgErr, 4'b0010);
    read_expect("CFG_ERR after W1C", AddrStatus, 32'h0, StatusCfgErr);
    reg_write(AddrIrqStatus, 32'hF, 4'b1110);
    read_expect("ERROR after an unstrobed W1C", AddrIrqStatus, 32'h8);
    reg_write(AddrIrqStatus, 32'h8, 4'b0001);
    read_expect("ERROR after W1C", AddrIrqStatus, 32'h0);
  end
  reg_write(AddrCmd, 32'h1);
endtask

// Makes one record complete: a trigger of the engine-record model on a word well ahead.
task automatic one_record();
  longint          c0;
  longint          p;
  c0 = next_word() + 30;
  p = trig_at(sample_of(c0, 0), BfmLag);
  wait_judged(p);
  expect_outcome(p, OutAccepted, "record for the register test");
  wait_cycles(10);
endtask

task automatic regs_test();
  logic [31:0] value;
  logic [31:0] shadow [AcqRwRegs];
  logic [31:0] field_bits;
  logic [31:0] reset_value;
  logic [31:0] data;
  logic [ 3:0] strb;
  logic [11:0] addr;
  logic [11:0] unmapped [$];
  longint      n;
  longint      p;
  int unsigned header;

  tb_reset();
  adc_start(random_base());
  wait_cycles(4);

  // Reset values
  read_expect("ID", AddrId, 32'h4151_0101);
  read_expect("CONFIG", AddrConfig, {12'd0, 4'd9, 8'(NumTdc), 8'(NumCh)});
  read_expect("CMD", AddrCmd, 32'h0);
  read_expect("STATUS", AddrStatus, 32'h0);
  read_expect("IRQ_STATUS", AddrIrqStatus, 32'h0);
  for (int i = 0; i < AcqRwRegs; i++) begin
    acq_rw_reg(i, addr, reset_value, field_bits);
    read_expect($sformatf("reset value of 0x%03h", addr), addr, reset_value);
    shadow[i] = reset_value;
  end
  for (int i = 0; i < NumCnt; i++) begin
    read_expect($sformatf("counter 0x%03h", AddrCounters + 4 * i), AddrCounters + 4 * i, 32'h0);
  end

  // Read-only and unmapped addresses
  reg_write(AddrId, 32'hFFFF_FFFF, '1, 1'b1);
  reg_write(AddrConfig, 32'h0, '1, 1'b1);
  read_expect("ID after a write", AddrId, 32'h4151_0101);
  read_expect("CONFIG after a write", AddrConfig, {12'd0, 4'd9, 8'(NumTdc), 8'(NumCh)});
  unmapped = '{12'h01C, 12'h068, 12'h06C, 12'h070, 12'h0FC, 12'h100, 12'h800, 12'hFFC};
  for (int i = 0; i < 6; i++) unmapped.push_back(12'h068 + 4 * ($urandom % 998));
  foreach (unmapped[i]) begin
    reg_read(unmapped[i], data, 1'b1);
    if (data !== 32'h0) tb_error($sformatf("unmapped read 0x%03h returned 0x%08h", unmapped[i], data));
    reg_write(unmapped[i], $urandom, random_strobes(), 1'b1);
  end

  // Write-only CMD, and writes of CMD and STATUS that do nothing
  reg_write(AddrCmd, 32'hFFFF_FFFE);
  reg_write(AddrCmd, 32'h1, 4'b1110);
  read_expect("CMD", AddrCmd, 32'h0);
  reg_write(AddrStatus, 32'hFFFF_FEFF);
  read_expect("STATUS after a write", AddrStatus, 32'h0);

  // Read-write registers with random strobes, ENABLE left clear
  for (int round = 0; round < 60; round++) begin
    int i;
    i = $urandom % (AcqRwRegs - 1);
    acq_rw_reg(i, addr, reset_value, field_bits);
    data = $urandom;
    strb = random_strobes();
    reg_write(addr, data, strb);
    shadow[i] = strobe_merge(shadow[i], data, strb) & field_bits;
    read_expect($sformatf("0x%03h after a write with strobes %04b", addr, strb), addr, shadow[i]);
  end
  // CTRL with byte 0 not strobed changes nothing, whatever the layout
  reg_write(AddrCtrl, 32'h3, 4'b1110);
  read_expect("CTRL after an unstrobed write", AddrCtrl, 32'h0);
  reg_write(AddrIrqEnable, 32'h0);
  reg_write(AddrDec, 32'h0);

  // Layout checks of ENABLE, each rule at and beyond its limit
  try_layout(2, 0, 32, 1'b0, 0);
  try_layout(10, 0, 32, 1'b0, 0);
  try_layout(15, 0, 32, 1'b0, 0);
  try_layout(3, 0, 224, 1'b0, 0);
  try_layout(3, 0, 256, 1'b0, 0);
  try_layout(9, 0, 511 * 32, 1'b0, 0);
  try_layout(6, 0, 63 * 32, 1'b0, 0);
  try_layout(6, 0, 64 * 32, 1'b0, 0);
  try_layout(6, 0, 48, 1'b0, 0);
  try_layout(6, 0, 0, 1'b0, 0);
  try_layout(6, 0, 16, 1'b0, 0);
  try_layout(6, 160, 160, 1'b0, 0);
  try_layout(6, 161, 160, 1'b0, 0);
  try_layout(6, 0, 64, 1'b1, NumTdc - 1);
  try_layout(6, 0, 64, 1'b1, 7);
  try_layout(6, 0, 64, 1'b0, 7);
  for (int round = 0; round < 12; round++) begin
    try_layout(2 + $urandom % 9, $urandom % 300, 32 * ($urandom % 10) + (($urandom % 4 == 0) ? 8 :
               0), $urandom % 2, $urandom % 8);
  end

  // Layout writes refused while enabled, RD_MASK written at any time
  set_layout(5, 64, 128, 0, BfmDelay);
  ctrl(1'b1, 1'b0);
  reg_write(AddrPre, 32'h0, '1, 1'b1);
  reg_write(AddrSegLog2, 32'h4, 4'b0000, 1'b1);
  reg_write(AddrDelay, 32'h3, '1, 1'b1);
  reg_write(AddrTrigSrc, 32'h1, '1, 1'b1);
  reg_write(AddrRecCount, 32'h5, '1, 1'b1);
  reg_write(AddrRec, 32'h40, '1, 1'b1);
  read_expect("PRE after a refused write", AddrPre, 32'd64);
  read_expect("SEG_LOG2 after a refused write", AddrSegLog2, 32'd5);
  reg_write(AddrRdMask, 32'h1);
  read_expect("RD_MASK written while enabled", AddrRdMask, 32'h1);
  reg_write(AddrRdMask, 32'((1 << NumCh) - 1));
  reg_write(AddrCmd, 32'h1, '1, 1'b1);  // CLEAR refused while enabled

  // Records complete with ENABLE clear: layout refused, CLEAR accepted and the records dropped
  wait_cycles(60);
  one_record();
  one_record();
  ctrl(1'b0, 1'b0);
  read_expect("QUEUED with two records", AddrStatus, 32'h0002_0000, 32'h007F_0001);
  reg_write(AddrPre, 32'h20, '1, 1'b1);
  reg_write(AddrCmd, 32'h1);
  read_expect("QUEUED after CLEAR", AddrStatus, 32'h0, 32'h007F_0031);
  reg_write(AddrPre, 32'h20);
  read_expect("PRE after CLEAR", AddrPre, 32'h20);

  // CLEAR refused while a packet is held on the port, accepted once it has been sent
  set_ready(100);
  u_axis.hold_low(400);
  ctrl(1'b1, 1'b1);
  wait_cycles(60);
  one_record();
  ctrl(1'b0, 1'b1);
  wait_cycles(10);
  if (!u_sb.in_pkt) tb_error("no packet on the port with TREADY low");
  reg_write(AddrCmd, 32'h1, '1, 1'b1);
  reg_write(AddrSegLog2, 32'h4, '1, 1'b1);
  drain();
  reg_write(AddrCmd, 32'h1);

  // After CLEAR the next record is number 0 in segment 0.
  ctrl(1'b1, 1'b1);
  wait_cycles(60);
  header = u_axis.rec_data.size();
  one_record();
  ctrl(1'b0, 1'b1);
  drain();
  if (u_axis.rec_data.size() <= header || u_axis.rec_user[header] !== 3'b001) begin
    tb_error("no header after CLEAR");
  end else if (u_axis.rec_data[header][87:72] !== 16'd0 || u_axis.rec_data[header][102:97] !== 6'd0)
  begin
    tb_error($sformatf("first record after CLEAR: sequence %0d, segment %0d",
                       u_axis.rec_data[header][87:72], u_axis.rec_data[header][102:97]));
  end

  // Counters: five triggers judged full with ENABLE clear, then cleared by a write with no
  // strobes
  read_counters();
  reg_write(AddrCounters + 4 * CntFull, 32'h0);
  for (int i = 0; i < 5; i++) p = trig_at(sample_of(next_word() + 20 + 3 * i, 1), BfmLag);
  wait_judged(p);
  read_expect("FULL_COUNT after five triggers", AddrCounters + 4 * CntFull, 32'd5);
  reg_write(AddrCounters + 4 * CntFull, 32'hFFFF_FFFF, 4'b0000);
  read_expect("FULL_COUNT after a write", AddrCounters + 4 * CntFull, 32'd0);

  // A clearing write set up in cycle n keeps the judgement of cycle n and drops that of n - 1.
  n = cyc + 40;
  u_trig.add(n - 1 - JudgeLag, u_trig.sample_ts(sample_of(word_at(n), 0), 0));
  u_trig.add(n - JudgeLag, u_trig.sample_ts(sample_of(word_at(n), 1), 0));
  at_cycle(n);
  reg_write(AddrCounters + 4 * CntFull, 32'h0, 4'b0101);
  read_expect("FULL_COUNT cleared in the cycle of a judgement", AddrCounters + 4 * CntFull,
              32'd1);
  for (int i = 0; i < NumCnt; i++) reg_write(AddrCounters + 4 * i, $urandom, random_strobes());
  for (int i = 0; i < NumCnt; i++) begin
    read_expect($sformatf("counter 0x%03h after a write", AddrCounters + 4 * i),
                AddrCounters + 4 * i, 32'h0);
  end

  // RECORD interrupt and irq_o
  reg_write(AddrIrqEnable, 32'h1);
  ctrl(1'b1, 1'b1);
  wait_cycles(60);
  one_record();
  read_expect("RECORD interrupt", AddrIrqStatus, 32'h1, 32'h1);
  wait_cycles(4);
  if (irq !== 1'b1) tb_error("irq_o low with RECORD set and enabled");
  reg_write(AddrIrqStatus, 32'h1);
  wait_cycles(4);
  if (irq !== 1'b0) tb_error("irq_o high after RECORD was cleared");
  ctrl(1'b0, 1'b1);
  drain();
  read_counters();
  read_status();
  min_records = 3;
  min_responses = 100;
endtask

// RESET
// Resets with a record waiting for its words and a packet held on the port, each followed by
// an access set up in cycle 0, or by one whose access phase met the reset or whose setup phase
// was sampled in it.
task automatic reset_test();
  logic [31:0]     data;
  bit              err;
  longint          c0;
  longint          p;
  longint unsigned base_records;
  int unsigned     rec;
  tb_reset();
  adc_start(random_base());
  wait_cycles(4);
  for (int round = 0; round < 5; round++) begin
    reg_write(AddrIrqEnable, 32'hF);
    rec = 32 * (2 + $urandom % 6);
    set_layout(5, $urandom % (rec + 1), rec, 0, BfmDelay);
    reg_write(AddrDec, 32'h0000_0002);  // boxcar at k 0, so the headers carry a mode
    set_ready(100);
    ctrl(1'b1, 1'b1);
    wait_cycles(60);

    // Records read out
    base_records = u_sb.records;
    c0 = next_word() + 30;
    for (int i = 0; i < 4; i++) p = trig_at(sample_of(c0 + 15 * i, $urandom % 32), BfmLag);
    wait_records(base_records + 4, 2000);

    // A packet held on the port and a record waiting for its words
    u_axis.hold_low(1000);
    c0 = next_word() + 30;
    p = trig_at(sample_of(c0, $urandom % 32), BfmLag);
    p = trig_at(sample_of(c0 + 40, $urandom % 32), int'(BfmLag) - 20);
    wait_judged(p);
    wait_cycles($urandom % 12);
    if (!u_sb.in_pkt) tb_error("no packet in flight at the reset");
    if (!u_sb.model.rec_set) tb_error("no record set at the reset");

    case (round % 3)
      0: begin
        tb_reset(2 + $urandom % 4);
        reg_read(AddrId, data);
        if (data !== 32'h4151_0101) tb_error($sformatf("ID 0x%08h in cycle 0", data));
      end
      1: begin
        // access phase in progress when the reset falls
        fork
          begin
            u_apb.setup_start(1'b0, AddrId, '0, '0);
            u_apb.access_hold(data, err);
          end
          tb_reset(2 + $urandom % 4);
        join
        if (data !== 32'h4151_0101 || err) begin
          tb_error($sformatf("ID 0x%08h, PSLVERR %0d across the reset", data, err));
        end
      end
      default: begin
        // setup phase sampled during the reset
        fork
          begin
            repeat (2) @(negedge clk);
            u_apb.setup_start(1'b1, AddrIrqEnable, 32'h5, '1);
            u_apb.access_hold(data, err);
          end
          tb_reset(6);
        join
        if (err) tb_error("PSLVERR on a write set up in reset");
      end
    endcase
    if (u_apb.last_ready_cycle != 2) begin
      tb_error($sformatf("first access after reset answered in cycle %0d", u_apb.last_ready_cycle));
    end
    u_axis.stall_until = -1;
    read_expect("IRQ_ENABLE after reset", AddrIrqEnable, (round % 3 == 2) ? 32'h5 : 32'h0);
    read_expect("CTRL after reset", AddrCtrl, 32'h0);
    read_expect("STATUS after reset", AddrStatus, 32'h0);
    read_expect("IRQ_STATUS after reset", AddrIrqStatus, 32'h0);
    read_expect("SEG_LOG2 after reset", AddrSegLog2, 32'h6);
    read_expect("DELAY after reset", AddrDelay, 32'h0);
    read_expect("DEC after reset", AddrDec, 32'h0);
    for (int i = 0; i < NumCnt; i++) begin
      read_expect($sformatf("counter 0x%03h after reset", AddrCounters + 4 * i),
                  AddrCounters + 4 * i, 32'h0);
    end
    if (u_sb.in_pkt) tb_error("packet in flight after reset");
  end
  ctrl(1'b0, 1'b1);
  drain();
  min_records = 20;
endtask

task automatic run_regs_test(input string name, inout bit found);
  case (name)
    "acq_regs": regs_test();
    "acq_reset": reset_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
