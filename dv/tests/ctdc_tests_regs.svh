// Test arithmetic mixes 32- and 64-bit counts, which widen with zero extension on purpose.
// Tests read whole registers and check the fields they need.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

// STREAM FIFO SIZE
// NumCh + 1 banks of 64 records, the record in the output register included.
localparam int unsigned SpecFifoRecords = (NumCh + 1) * 64;

// REGISTER MAP
typedef enum int {
  AccRo,
  AccRw,
  AccW1c,
  AccRc,
  AccWo
} access_e;

typedef struct {
  logic [11:0]     addr;
  access_e access;
  logic [31:0]     reset;
  logic [31:0]     mask;   // bits that hold a written value
} reg_spec_t;

function automatic logic [31:0] ch_mask();
  return 32'((NumCh)'('1));
endfunction

function automatic void reg_add(ref reg_spec_t regs[$], input logic [11:0] addr,
                                input access_e access, input logic [31:0] reset,
                                input logic [31:0] mask);
  reg_spec_t r;
  r.addr   = addr;
  r.access = access;
  r.reset  = reset;
  r.mask   = mask;
  regs.push_back(r);
endfunction

// Registers that can be written freely with no effect beyond their own value. CAL_M, the window
// and the enables that start activity are tested on their own.
function automatic void reg_table(ref reg_spec_t regs[$]);
  regs.delete();
  reg_add(regs, RegId, AccRo, SpecId, 0);
  reg_add(regs, RegConfig, AccRo, {8'(SpecFifoRecords / 8), 8'(Latency), 8'(NumEng), 8'(NumCh)},
          0);
  reg_add(regs, RegCtrl, AccRw, 32'h3, 32'h3);
  reg_add(regs, RegTrigEn, AccRw, 0, ch_mask());
  reg_add(regs, RegHoldoff, AccRw, 64, 32'hFFFF);
  reg_add(regs, RegCalTimeout, AccRw, 16, 32'hFFFF);
  reg_add(regs, RegBinShift, AccRw, 6, 32'hF);
  reg_add(regs, RegSpanMin, AccRw, 400, 32'hFFF);
  reg_add(regs, RegSpanMax, AccRw, 720, 32'hFFF);
  reg_add(regs, RegStatus, AccRo, 32'h1, 0);
  reg_add(regs, RegIrqStatus, AccW1c, 0, 0);
  reg_add(regs, RegIrqEnable, AccRw, 0, 32'h3FF);
  reg_add(regs, RegErrAge, AccRc, 0, 0);
  reg_add(regs, RegErrPend, AccRc, 0, 0);
  reg_add(regs, RegCalStray, AccRc, 0, 0);
  reg_add(regs, RegCalExcess, AccRc, 0, 0);
  reg_add(regs, RegDropEvents, AccRc, 0, 0);
  reg_add(regs, RegOffsetFrac, AccRw, 0, 32'hFF_FFFF);
  reg_add(regs, RegOffsetLo, AccRw, 0, 32'hFFFF_FFFF);
  reg_add(regs, RegOffsetHi, AccRw, 0, 32'hFFFF);
  reg_add(regs, RegCntLoadLo, AccRw, 0, 32'hFFFF_FFFF);
  reg_add(regs, RegCntLoadHi, AccRw, 0, 32'hFFFF);
  reg_add(regs, RegRebase, AccWo, 0, 0);
  reg_add(regs, RegCntHi, AccRo, 0, 0);
  reg_add(regs, RegActOffsetFrac, AccRo, 0, 0);
  reg_add(regs, RegActOffsetLo, AccRo, 0, 0);
  reg_add(regs, RegActOffsetHi, AccRo, 0, 0);
  reg_add(regs, RegSwap, AccWo, 0, 0);
  reg_add(regs, RegShadowLoaded, AccWo, 0, 0);
  reg_add(regs, RegLutSel, AccRw, 0, 32'h107);
  reg_add(regs, RegLutIndex, AccRw, 0, 32'h7FF);
  for (int c = 0; c < NumCh; c++) begin
    reg_add(regs, reg_ch_status(c), AccW1c, 32'h1 << StNoRef, 0);
    reg_add(regs, reg_ch_gain(c), AccRo, 32'h40_0000, 0);
  end
endfunction

// RESET VALUES AND ACCESS TYPES
task automatic regs_access();
  reg_spec_t regs[$];
  logic [31:0] data;
  logic [31:0] written;
  logic [11:0] unmapped[$];
  reg_table(regs);
  foreach (regs[i]) u_apb.read_check(regs[i].addr, regs[i].reset);

  // Every bit of the writable registers, then back to reset
  foreach (regs[i]) begin
    if (regs[i].access != AccRw || regs[i].addr == RegTrigEn) continue;
    u_apb.write(regs[i].addr, 32'hFFFF_FFFF);
    written = regs[i].mask;
    if (regs[i].addr == RegCtrl) written = 32'h3;
    u_apb.read_check(regs[i].addr, written);
    u_apb.write(regs[i].addr, 32'h5A5A_A5A5);
    written = 32'h5A5A_A5A5 & regs[i].mask;
    if (regs[i].addr == RegHoldoff && written < 64) written = 64;
    u_apb.read_check(regs[i].addr, written);
    u_apb.write(regs[i].addr, regs[i].reset);
    u_apb.read_check(regs[i].addr, regs[i].reset);
  end

  // Read-only and write-only
  foreach (regs[i]) begin
    if (regs[i].access == AccRo) begin
      u_apb.write(regs[i].addr, ~regs[i].reset, 4'hF, 1'b1);
      u_apb.read_check(regs[i].addr, regs[i].reset);
    end else if (regs[i].access == AccWo) begin
      u_apb.read_check(regs[i].addr, 0);
    end
  end
  u_apb.write(RegCntLo, 32'h0, 4'hF, 1'b1);

  // Clamped fields
  u_apb.write(RegHoldoff, 10);
  u_apb.read_check(RegHoldoff, 64);
  u_apb.write(RegCalM, 5);
  u_apb.read_check(RegCalM, 16);
  u_apb.write(RegCalM, 23);
  u_apb.read_check(RegCalM, 22);
  u_apb.write(RegCalM, 19);
  u_apb.read_check(RegCalM, 19);
  u_apb.write(RegCalM, 22);
  u_apb.write(RegCalTimeout, 0);
  u_apb.read_check(RegCalTimeout, 1);
  u_apb.write(RegCalTimeout, 16);

  // Unmapped addresses, including channel blocks the build lacks
  unmapped = '{
      12'h04C,
      12'h07C,
      12'h088,
      12'h0BC,
      12'h0CC,
      12'h0E8,
      12'h0FC,
      12'h108,
      12'h10C,
      12'h800,
      12'hFFC
  };
  for (int c = NumCh; c < MaxCh; c++) begin
    unmapped.push_back(reg_ch_status(c));
    unmapped.push_back(reg_ch_gain(c));
  end
  foreach (unmapped[i]) begin
    u_apb.read(unmapped[i], data, 1'b1);
    u_apb.write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
  end

  // Byte strobes on a writable register, bits [1:0] of the address ignored
  u_apb.write(RegOffsetLo, 32'hFFFF_FFFF);
  u_apb.write(RegOffsetLo, 32'h0000_0000, 4'b0101);
  u_apb.read_check(RegOffsetLo, 32'hFF00_FF00);
  u_apb.write(RegOffsetLo | 12'h3, 32'h1234_5678);
  u_apb.read_check(RegOffsetLo | 12'h2, 32'h1234_5678);
  u_apb.write(RegOffsetLo, 0);

  // The counter snapshot: CNT_LO gives the count of the first access cycle and latches the
  // high half.
  u_apb.read(RegCntLo, data);
  if (data !== 32'(u_apb.last_setup_cycle + 1)) begin
    tb_error($sformatf("CNT_LO 0x%08h with setup in cycle %0d", data, u_apb.last_setup_cycle));
  end
  u_apb.read_check(RegCntHi, 0);
endtask

// INTERRUPTS AND COUNTERS
// Bad-age trigger results on channel 0, one per cycle while the loop runs.
bit age_storm_on = 1'b0;

task automatic age_storm();
  macro_res_t res;
  while (age_storm_on) begin
    @(posedge clk);
    res = '0;
    res.valid = 1'b1;
    res.code = code_t'(800);
    res.tag = tag_t'(cyc + 3 - 60);
    u_macro.inject(0, cyc + 3, res);
  end
endtask

task automatic regs_counters();
  logic        [31:0] data;
  logic        [31:0] irq_status;
  longint             written;
  macro_res_t         res;
  longint             setup;
  logic        [31:0] stray;
  logic        [31:0] excess;
  int unsigned        want_stray;
  int unsigned        want_excess;

  // A W1C meeting a hardware set leaves the bit set, and an RC write restarts the count.
  u_apb.write(RegIrqEnable, 32'h1);
  age_storm_on = 1'b1;
  fork
    age_storm();
  join_none
  wait_cycles(200);
  u_apb.write(RegIrqStatus, 32'h1);
  u_apb.read(RegIrqStatus, irq_status);
  if (!irq_status[IrqAgeErr]) tb_error("AGE_ERR cleared while set in the same cycle");
  // With one increment per cycle, a clear with setup in cycle n keeps the increment of n + 1, and
  // a read with setup in m returns the count of m + 1, which is m - n.
  u_apb.write(RegErrAge, 0);
  written = u_apb.last_setup_cycle;
  wait_cycles(40);
  u_apb.read(RegErrAge, data);
  setup = u_apb.last_setup_cycle;
  if (longint'(data) != setup - written) begin
    tb_error($sformatf(
             "ERR_AGE %0d with clear and read set up %0d cycles apart", data, setup - written));
  end
  age_storm_on = 1'b0;
  wait_cycles(100);
  u_apb.read(RegErrAge, data);
  u_apb.write(RegIrqStatus, 32'h1, 4'b0010);
  u_apb.read(RegIrqStatus, irq_status);
  if (!irq_status[IrqAgeErr]) tb_error("W1C under a low strobe cleared AGE_ERR");
  u_apb.write(RegIrqStatus, 32'h1, 4'b0001);
  u_apb.read(RegIrqStatus, irq_status);
  if (irq_status[IrqAgeErr] || irq !== 1'b0) tb_error("W1C did not clear AGE_ERR");

  // ERR_AGE saturates
  age_storm_on = 1'b1;
  fork
    age_storm();
  join_none
  wait_cycles(66_000 - int'(data));
  age_storm_on = 1'b0;
  wait_cycles(100);
  u_apb.read_check(RegErrAge, 32'hFFFF);
  u_apb.write(RegErrAge, 32'h1234);
  u_apb.read_check(RegErrAge, 0);

  // A second result while one waits is dropped
  u_apb.write(RegIrqStatus, 32'h1FF);
  @(posedge clk);
  res = '0;
  res.valid = 1'b1;
  res.code = code_t'(700);
  res.tag = tag_t'(cyc + 5 - 1);
  u_macro.inject(1, cyc + 5, res);
  res.tag = tag_t'(cyc + 6 - 1);
  u_macro.inject(1, cyc + 6, res);
  drain(200);
  u_apb.read_check(RegErrPend, 1);
  u_apb.read(RegIrqStatus, irq_status);
  if (!irq_status[IrqPendErr]) tb_error("no PEND_ERR");

  // With no collection ever started, engine e still holds channel e. Results of those channels
  // are excess and results of every other channel are stray.
  u_apb.write(RegCalStray, 0);
  u_apb.write(RegCalExcess, 0);
  res.cal = 1'b1;
  want_stray = 0;
  want_excess = 0;
  for (int c = 0; c < NumCh; c++) begin
    for (int i = 0; i < 3 + c; i++) u_macro.inject(c, cyc + 4 + i, res);
    if (c < NumEng) want_excess += 3 + c;
    else want_stray += 3 + c;
  end
  wait_cycles(40);
  u_apb.read(RegCalStray, stray);
  u_apb.read(RegCalExcess, excess);
  if (stray != want_stray || excess != want_excess) begin
    tb_error($sformatf(
             "calibration results with no collection: CAL_STRAY %0d, CAL_EXCESS %0d, expected %0d, %0d",
             stray,
             excess,
             want_stray,
             want_excess
             ));
  end
  u_apb.write(RegCalStray, 0);
  u_apb.write(RegCalExcess, 0);
endtask

// Every calibration result of a collection is counted, excess or stray.
task automatic regs_cal_counters();
  logic            [31:0] stray;
  logic            [31:0] excess;
  longint unsigned        presented;
  watch_reset();
  u_apb.write(RegCalStray, 0);
  u_apb.write(RegCalExcess, 0);
  cal_config(16, 6, 400, 720);
  u_apb.write(RegCtrl, 32'h3);
  u_macro.cal_ovf_rate = 300;
  presented = u_macro.cal_presented[0];
  cal_run(1);
  wait_collections(0, 1, cal_cycles(16));
  u_apb.write(RegCalEn, 0);
  wait_cal_state(0, CalIdle, 4 * WindowLen);
  u_macro.cal_rate[0]  = 0;
  u_macro.cal_ovf_rate = 0;
  wait_cycles(100);
  presented = u_macro.cal_presented[0] - presented;
  u_apb.read(RegCalStray, stray);
  u_apb.read(RegCalExcess, excess);
  tb_info($sformatf("collection of 2^16: CAL_STRAY %0d, CAL_EXCESS %0d", stray, excess));
  if (64'(stray) + 64'(excess) + (64'd1 << 16) != presented || stray == 0) begin
    tb_error($sformatf(
             "%0d results presented, %0d counted, CAL_STRAY %0d, CAL_EXCESS %0d",
             presented,
             32'd1 << 16,
             stray,
             excess
             ));
  end
endtask

// LUT WINDOW
task automatic regs_window();
  logic     [31:0] data;
  logic     [31:0] status;
  cal_table        nominal;
  cal_table        seen;
  string           diff;
  logic     [31:0] vref;
  nominal = new();
  nominal.set_nominal();

  // The active bank reads back while its channel triggers
  u_apb.write(RegTrigEn, 1);
  fork
    traffic_for(1, 12_000);
    lut_read_bank(0, 1'b0, seen);
  join
  diff = seen.compare(nominal, 1'b1);
  if (diff != "") tb_error({"nominal table: ", diff});
  u_apb.read_check(RegLutIndex, 0);
  u_apb.write(RegTrigEn, 0);
  drain(500);

  // Writes to the active bank are refused and change nothing, nor move the index.
  u_apb.write(RegLutSel, 0);
  u_apb.write(RegLutIndex, 600);
  u_apb.write(RegLutData, 0, 4'hF, 1'b1);
  u_apb.write(RegEdgeKLo, 5, 4'hF, 1'b1);
  u_apb.read_check(RegLutIndex, 600);
  u_apb.read_check(RegLutData, nominal.word[600]);
  u_apb.read_check(RegLutIndex, 601);
  u_apb.read_check(RegEdgeKLo, NomKLo);

  // The shadow bank is writable while idle, with the index wrapping.
  u_apb.write(RegLutSel, 32'h100);
  u_apb.write(RegLutIndex, 2047);
  u_apb.write(RegLutData, 32'h12_3456);
  u_apb.read_check(RegLutIndex, 0);
  u_apb.write(RegLutData, 32'hFF_FFFF);
  u_apb.write(RegLutIndex, 2047);
  u_apb.read_check(RegLutData, 32'h12_3456);
  u_apb.read_check(RegLutData, 32'hFF_FFFF);
  u_apb.write(RegEdgeVref, 32'h12_3456);
  u_apb.read_check(RegEdgeVref, 32'h12_3456);

  // Channels the build lacks
  if (NumCh < MaxCh) begin
    u_apb.write(RegLutSel, 32'(NumCh));
    u_apb.write(RegLutIndex, 0);
    u_apb.read(RegLutData, data, 1'b1);
    u_apb.read(RegEdgeKHi, data, 1'b1);
    u_apb.read_check(RegLutIndex, 0);
  end

  // The shadow bank is closed while its channel calibrates.
  watch_reset();
  cal_config(16, 6, 400, 720);
  u_apb.write(RegCtrl, 32'h1);
  cal_run(1);
  wait_cal_state(0, CalCollect, 8 * WindowLen);
  u_apb.write(RegLutSel, 32'h100);
  u_apb.read(RegLutData, data, 1'b1);
  u_apb.write(RegLutData, 0, 4'hF, 1'b1);
  u_apb.read(RegEdgeStep, data, 1'b1);
  u_apb.write(RegShadowLoaded, 1, 4'hF, 1'b1);
  u_apb.write(RegSwap, 1, 4'hF, 1'b1);
  u_apb.read_check(RegLutSel, 32'h100);

  // A new reference in a Ready shadow keeps it valid and Ready, and only the gain waits.
  wait_cal_state(0, CalReady, 2 * cal_cycles(16));
  u_apb.write(RegCalEn, 0);
  wait_gain_settled();
  u_apb.read(RegEdgeVref, vref);
  u_apb.write(RegEdgeVref, vref + vref / 100);
  ch_status(0, status);
  if (st_state(status) != 32'(CalReady) || !status[StShadowValid] || status[StGainReady]) begin
    tb_error($sformatf("EDGE_VREF write to a Ready shadow left status 0x%08h", status));
  end
  u_apb.write(RegSwap, 1, 4'hF, 1'b1);
  u_apb.read_check(RegEdgeVref, vref + vref / 100);
  wait_gain_settled();
  ch_status(0, status);
  if (st_state(status) != 32'(CalReady) || !status[StShadowValid] || !status[StGainReady]) begin
    tb_error($sformatf("no gain for the new shadow reference: 0x%08h", status));
  end

  // A Ready table returns to Idle when its shadow is written.
  u_apb.write(RegLutIndex, 0);
  u_apb.read_check(RegLutData, cal_last_table[0].word[0]);
  u_apb.write(RegLutIndex, 0);
  u_apb.write(RegLutData, cal_last_table[0].word[0]);
  ch_status(0, status);
  if (st_state(status) != 32'(CalIdle) || status[StShadowValid] || status[StGainReady]) begin
    tb_error($sformatf("shadow write left status 0x%08h", status));
  end
  u_apb.write(RegSwap, 1, 4'hF, 1'b1);
  u_apb.write(RegCalEn, 0);
endtask

// APB TIMING
// Calls made right after a rising edge put the next setup phase in the cycle that edge starts.
task automatic apb_setup_in(longint cycle);
  while (cyc + 1 < cycle) @(posedge clk);
endtask

task automatic expect_timing(longint setup, string what);
  if (u_apb.last_setup_cycle != setup || u_apb.last_ready_cycle != setup + 2) begin
    tb_error($sformatf(
             "%s: setup in cycle %0d and PREADY in %0d, expected %0d and %0d",
             what,
             u_apb.last_setup_cycle,
             u_apb.last_ready_cycle,
             setup,
             setup + 2
             ));
  end
endtask

// Accesses in the first cycles after reset and around the end of initialization, each after a
// reset of its own.
task automatic regs_first_cycles();
  logic [31:0] data;

  // Read and write with setup in cycle 0
  tb_reset();
  u_apb.read(RegId, data);
  expect_timing(0, "ID read in cycle 0");
  if (data !== SpecId) tb_error($sformatf("ID 0x%08h in cycle 0", data));
  u_apb.write(RegOffsetLo, 32'h1234_5678);
  expect_timing(3, "write after the first read");
  u_apb.read_check(RegOffsetLo, 32'h1234_5678);
  tb_reset();
  u_apb.write(RegOffsetLo, 32'h8765_4321);
  expect_timing(0, "OFFSET_LO write in cycle 0");
  u_apb.read_check(RegOffsetLo, 32'h8765_4321);
  tb_reset();
  u_apb.read(RegCntLo, data);
  expect_timing(0, "CNT_LO read in cycle 0");
  if (data !== 32'd1) tb_error($sformatf("CNT_LO 0x%08h with setup in cycle 0", data));
  u_apb.read_check(RegCntHi, 0);

  // INIT_DONE reads 1 from cycle 2,048, and window accesses are decided on the first access cycle.
  for (int i = 0; i < 4; i++) begin
    tb_reset();
    apb_setup_in(InitCycles - 2 + i % 2);
    if (i < 2) begin
      u_apb.read(RegStatus, data);
      if (data[StatusInitDone] != (i % 2)) begin
        tb_error($sformatf("STATUS 0x%08h with setup in cycle %0d", data, u_apb.last_setup_cycle));
      end
    end else begin
      u_apb.read(RegLutData, data, i % 2 == 0);
      if (i % 2 == 1 && data !== ref_nominal_word(0)) begin
        tb_error($sformatf(
                 "LUT_DATA 0x%08h with setup in cycle %0d", data, u_apb.last_setup_cycle));
      end
    end
    if (u_apb.last_setup_cycle != InitCycles - 2 + i % 2) begin
      tb_error($sformatf("access %0d set up in cycle %0d", i, u_apb.last_setup_cycle));
    end
  end
endtask

// Watches trig_arm_o of channel 0 after a trigger result and returns the first cycle it is high
// again, from the cycle the result lowered it on.
task automatic arm_back(longint arrive, longint budget, output longint back);
  back = -1;
  while (cyc < arrive + 2) @(negedge clk);
  while (cyc < arrive + budget) begin
    @(negedge clk);
    if (trig_arm[0] === 1'b1) begin
      back = cyc;
      break;
    end
  end
endtask

// A HOLDOFF write with setup in cycle n is used for a result presented in n + 1 (sampled in
// n + 2, when PREADY rises) but not for one presented in n. Only a longer holdoff shows on the
// arm, so the write raises it for the first case and lowers it for the second.
task automatic regs_holdoff_timing();
  longint edge_cycle;
  longint stop;
  longint arrive;
  longint back;
  longint want;
  int     age;
  age = 10;
  u_apb.write(RegTrigEn, 1);
  for (int round = 0; round < 2; round++) begin
    u_apb.write(RegHoldoff, (round == 0) ? 64 : 400);
    wait_armed(0, 1000);
    edge_cycle = cyc + 2;
    u_macro.trig(0, edge_cycle, longint'($urandom % 32'(TRefFs)), age);
    stop = edge_cycle + 2;
    arrive = stop + age;
    apb_setup_in((round == 0) ? arrive - 1 : arrive);
    u_apb.write(RegHoldoff, (round == 0) ? 400 : 64);
    arm_back(arrive, 2000, back);
    want = stop + 400;
    if (back < want) begin
      tb_error($sformatf(
               "HOLDOFF write in cycle %0d, result in %0d: trig_arm_o back in %0d, before %0d",
               u_apb.last_setup_cycle,
               arrive,
               back,
               want
               ));
    end
  end
  u_apb.write(RegTrigEn, 0);
  u_apb.write(RegHoldoff, 64);
  drain(500);
endtask

task automatic regs();
  logic [31:0] data;
  regs_first_cycles();
  tb_reset();
  watch_reset();

  // Window refused before initialization, in the first cycle after reset
  u_apb.read(RegLutData, data, 1'b1);
  u_apb.read(RegEdgeKLo, data, 1'b1);
  u_apb.read_check(RegLutIndex, 0);
  wait_init();
  regs_access();
  regs_holdoff_timing();
  regs_counters();
  regs_window();
  regs_cal_counters();

  // Enables last, as they start activity
  u_apb.write(RegCalEn, 32'hFFFF_FFFF);
  u_apb.read_check(RegCalEn, ch_mask());
  u_apb.write(RegCalEn, 0);
  u_apb.write(RegTrigEn, 32'hFFFF_FFFF);
  u_apb.read_check(RegTrigEn, ch_mask());
  u_apb.write(RegTrigEn, 0);
endtask

// RESET_PORTS
// Reset in mid-traffic, mid-calibration and mid-stream, then an access on each port in the
// first cycle after reset ends.
task automatic reset_ports();
  logic        [31:0] data;
  cal_table           seen;
  int unsigned        rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  tb_start('1);
  for (int round = 0; round < rounds; round++) begin
    watch_reset();
    cal_config(16, 6, 400, 720);
    u_apb.write(RegHoldoff, 2000);
    cal_run(1);
    sink_ready(round == 0 ? 100 : 3);
    traffic_for('1, 20_000 + int'($urandom % 20_000));
    watch_en = 1'b0;

    // Reset lands mid-collection, with the FIFO full from the second round on.
    sink_ready(100);
    tb_reset(1 + int'($urandom % 6));
    u_apb.read(RegId, data);
    if (data !== SpecId || u_apb.last_setup_cycle != 0 || u_apb.last_ready_cycle != 2) begin
      tb_error($sformatf(
               "first access after reset: ID 0x%08h, setup in cycle %0d, PREADY in %0d",
               data,
               u_apb.last_setup_cycle,
               u_apb.last_ready_cycle
               ));
    end
    if (axis_tvalid !== 1'b0 || axis_tready !== 1'b1) tb_error("stream port not idle after reset");
    u_apb.read_check(RegCtrl, 32'h3);
    u_apb.read_check(RegTrigEn, 0);
    u_apb.read_check(RegDropEvents, 0);
    u_apb.read_check(reg_ch_status(0), 32'h1 << StNoRef);
    wait_init();
    watch_reset();
    sink_ready(100);
    u_apb.write(RegTrigEn, 32'(ch_mask()));
    cal_config(16, 6, 400, 720);
    u_apb.write(RegHoldoff, 2000);
    cal_run(1);
    traffic_for('1, 8000);
    u_apb.write(RegTrigEn, 32'(ch_mask()) & ~32'h1);
    wait_collections(0, 1, 2 * cal_cycles(16));
    wait_version(0, 1, 4 * WindowLen);
    u_apb.write(RegCalEn, 0);
    check_bank(0, 1'b1, "after reset", seen);
    stream_settle("after reset");
  end
endtask

// APB_RESET_MEET
// A point of the clock period away from both edges, counted from the falling edge.
function automatic longint period_point();
  longint point;
  point = 1 + longint'($urandom % 32'(TRefFs - 2));
  if (point == TRefFs / 2) point++;
  return point;
endfunction

task automatic meet_release(int low_edges, longint rise);
  repeat (low_edges) @(negedge clk);
  #(rise);
  rst_ni = 1'b1;
endtask

task automatic expect_meet(string what, bit err);
  if (u_apb.last_ready_cycle != 2 || err) begin
    tb_error($sformatf(
             "%s: PREADY in cycle %0d with PSLVERR %0d, expected cycle 2 with PSLVERR 0",
             what,
             u_apb.last_ready_cycle,
             err
             ));
  end
endtask

// The setup phase is sampled in reset, from the first rising edge after rst_ni falls to the edge
// that ends reset. Half the transfers start at the first falling edge after rst_ni rises.
task automatic meet_after_rise(bit is_write);
  logic        [31:0] value;
  logic        [31:0] data;
  bit                 err;
  int                 low_edges;
  longint             rise;
  int                 last_start;
  int                 start_edges;
  string              what;

  value = 32'(65 + $urandom % 65471);  // legal HOLDOFF, not the reset value
  low_edges = 1 + int'($urandom % 6);
  rise = period_point();
  last_start = low_edges + ((rise > TRefFs / 2) ? 2 : 1);
  start_edges = ($urandom % 2 == 0) ? low_edges + 1 : 1 + int'($urandom % 32'(last_start));
  what = $sformatf(
      "set up at falling edge %0d of reset, rst_ni high at edge %0d + %0d fs",
      start_edges,
      low_edges,
      rise
  );
  if (is_write) what = {"HOLDOFF write ", what};
  else what = {"ID read ", what};

  @(negedge clk);
  #(period_point());
  rst_ni = 1'b0;
  fork
    meet_release(low_edges, rise);
    begin
      repeat (start_edges - 1) @(negedge clk);
      u_apb.setup_start(is_write, is_write ? RegHoldoff : RegId, value, '1);
      if (high_edges > 1) tb_error({what, ": setup phase not sampled in reset"});
      u_apb.access_hold(data, err);
    end
  join

  expect_meet(what, err);
  if (is_write) begin
    u_apb.read_check(RegHoldoff, value);
  end else if (data !== SpecId) begin
    tb_error($sformatf("%s: ID 0x%08h", what, data));
  end
endtask

// rst_ni falls between the falling edge that starts the setup phase and the rising edge at which
// PREADY would be sampled.
task automatic meet_at_fall(logic [11:0] addr, logic [31:0] value);
  logic   [31:0] data;
  bit            err;
  longint        fall;
  int            low_edges;
  longint        rise;
  string         what;

  tb_reset();
  wait_cycles(3 + int'($urandom % 20));
  fall = 1 + longint'($urandom % 32'(5 * TRefFs / 2 - 1));
  if (fall % (TRefFs / 2) == 0) fall++;
  low_edges = 1 + int'($urandom % 6);
  rise = period_point();
  what = $sformatf(
      "write 0x%03h with rst_ni low %0d fs after setup, high at edge %0d + %0d fs",
      addr,
      fall,
      low_edges,
      rise
  );

  fork
    begin
      u_apb.setup_start(1'b1, addr, value, '1);
      u_apb.access_hold(data, err);
    end
    begin
      @(negedge clk);
      #(fall);
      rst_ni = 1'b0;
      meet_release(low_edges, rise);
    end
  join

  expect_meet(what, err);
  u_apb.read_check(addr, value);
endtask

task automatic apb_reset_meet();
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
  for (int round = 0; round < rounds; round++) begin
    meet_after_rise(1'b0);
    meet_after_rise(1'b1);
    meet_at_fall(RegHoldoff, 32'(65 + $urandom % 65471));
    meet_at_fall(RegOffsetLo, {1'b1, 31'($urandom)});
  end
endtask

// DISPATCH
task automatic run_regs_test(input string name, inout bit found);
  case (name)
    "regs": regs();
    "reset_ports": reset_ports();
    "apb_reset_meet": apb_reset_meet();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHEXPAND */
