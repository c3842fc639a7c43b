// Unit testbench of the acquisition-memory registers: directed accesses against the register table.
module tb_ctdc_acq_regs #(
    parameter int unsigned NumCh  = 4,
    parameter int unsigned NumTdc = 8
);
  import ctdc_acq_pkg::*;

  localparam int unsigned MaxCycles = 20000;
  localparam logic [31:0] ConfigValue = {12'd0, 4'd9, 8'(NumTdc), 8'(NumCh)};
  localparam logic [31:0] MaskAll = 32'((1 << NumCh) - 1);

  // CLOCK AND DUT
  logic                clk;
  logic                rst_n;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [3:0]          pstrb;
  logic [ApbDataW-1:0] prdata;
  logic                pready;
  logic                pslverr;
  layout_t             layout;
  logic                enable;
  logic                start;
  logic                clear;
  logic                delay_load;
  logic                rd_enable;
  logic [NumCh-1:0]    rd_mask;
  write_event_t        write_event;
  write_status_t       write_status;
  seg_status_t         seg;
  logic                read_free;
  logic                irq;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ctdc_acq_regs #(
      .NumCh (NumCh),
      .NumTdc(NumTdc)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (3'b000),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .layout_o      (layout),
      .enable_o      (enable),
      .start_o       (start),
      .clear_o       (clear),
      .delay_load_o  (delay_load),
      .rd_enable_o   (rd_enable),
      .rd_mask_o     (rd_mask),
      .write_event_i (write_event),
      .write_status_i(write_status),
      .seg_i         (seg),
      .read_free_i   (read_free),
      .irq_o         (irq)
  );

  // CHECKS
  int errors;
  int checks;
  int cycle;

  function automatic void check(bit ok, string message);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) begin
        $display("cycle %0d: %s", cycle, message);
      end
    end
  endfunction

  // Pulses seen in the access cycle of the last transfer
  bit start_seen;
  bit clear_seen;
  bit load_seen;

  // APB MASTER
  // Setup in cycle n, access from n + 1, the answer is checked in cycle n + 2.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'b0000;
    @(negedge clk);
    cycle++;
    penable = 1'b1;
    #1;
    check(pready === 1'b0, "pready_o in the decode cycle");
    start_seen = start === 1'b1;
    clear_seen = clear === 1'b1;
    load_seen  = delay_load === 1'b1;
    @(negedge clk);
    cycle++;
    check(pready === 1'b1, $sformatf("pready_o missing for %03h", addr));
    check(start !== 1'b1 && clear !== 1'b1 && delay_load !== 1'b1, "pulse outside cycle n + 1");
    rdata = prdata;
    err   = pslverr;
    check(!err || rdata == '0, "prdata_o not zero with pslverr_o");
    @(negedge clk);
    cycle++;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] value, bit error = 1'b0);
    logic [31:0] rdata;
    logic        err;
    apb(1'b0, addr, '0, '0, rdata, err);
    check(err === error && rdata === value, $sformatf(
          "read %03h: %08h err %b, expected %08h err %b", addr, rdata, err, value, error));
  endtask

  task automatic expect_write(logic [11:0] addr, logic [31:0] value, bit error = 1'b0,
                              logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        err;
    apb(1'b1, addr, value, strb, rdata, err);
    check(err === error, $sformatf("write %03h: err %b, expected %b", addr, err, error));
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
    end
  endtask

  // Drives an event for exactly one cycle, starting at the next falling edge.
  task automatic pulse_event(write_event_t value);
    write_event = value;
    @(negedge clk);
    cycle++;
    write_event = '0;
  endtask

  // SEQUENCES
  task automatic reset_values();
    expect_read(RegId, 32'h4151_0101);
    expect_read(RegConfig, ConfigValue);
    expect_read(RegCtrl, 0);
    expect_read(RegCmd, 0);
    expect_read(RegStatus, 0);
    expect_read(RegIrqStatus, 0);
    expect_read(RegIrqEnable, 0);
    expect_read(RegSegLog2, 6);
    expect_read(RegPre, 0);
    expect_read(RegRec, 32);
    expect_read(RegRecCount, 0);
    expect_read(RegDelay, 0);
    expect_read(RegTrigSrc, 0);
    expect_read(RegRdMask, MaskAll);
    expect_read(RegDec, 0);
    for (int a = 'h40; a <= 'h64; a += 4) begin
      expect_read(12'(a), 0);
    end
    check(rd_mask == NumCh'(MaskAll) && !enable && !rd_enable, "control outputs after reset");
  endtask

  task automatic map_errors();
    expect_read(12'h01C, 0, 1'b1);
    expect_read(12'h06C, 0, 1'b1);
    expect_read(12'h068, 0, 1'b1);
    expect_read(12'hFFC, 0, 1'b1);
    expect_write(RegId, 32'h1234, 1'b1);
    expect_write(RegConfig, 32'h1234, 1'b1);
    expect_write(12'h070, 32'h1234, 1'b1);
    expect_read(RegId, 32'h4151_0101);
  endtask

  task automatic layout_writes();
    expect_write(RegPre, 32'hFFFF_FFFF);
    expect_read(RegPre, 32'h3FFF);
    expect_write(RegPre, 32'h0000_0040);
    expect_write(RegRec, 32'h0000_1234, 1'b0, 4'b0001);
    expect_read(RegRec, 32'h34);
    expect_write(RegRec, 32'h0000_0100, 1'b0, 4'b0010);
    expect_read(RegRec, 32'h134);
    expect_write(RegRec, 32'h0000_0080);
    expect_write(RegTrigSrc, 32'hFFFF_FFFF);
    expect_read(RegTrigSrc, 32'h0000_0701);
    expect_write(RegTrigSrc, 32'h0000_0000);
    expect_write(RegRecCount, 32'hDEAD_BEEF);
    expect_read(RegRecCount, 32'hDEAD_BEEF);
    expect_write(RegRecCount, 32'h0);
    expect_write(RegDelay, 32'hFF);
    check(load_seen, "delay_load_o missing in cycle n + 1");
    check(layout.delay == 7'h7F, "DELAY not on layout_o");
    expect_read(RegDelay, 32'h7F);
    expect_write(RegRdMask, 32'hFFFF_FFF0);
    expect_read(RegRdMask, 0);
    expect_write(RegRdMask, 32'hFFFF_FFFF);
    expect_read(RegRdMask, MaskAll);
    expect_write(RegDec, 32'hFFFF_FFFF);
    expect_read(RegDec, 32'h0000_1F03);
    check(layout.dec.mode == ctdc_dec_pkg::DecReserved && layout.dec.k == 5'h1F,
          "DEC not on layout_o");
    expect_write(RegDec, 32'h0000_0A02, 1'b0, 4'b0010);
    expect_read(RegDec, 32'h0000_0A03);
    expect_write(RegDec, 32'h0000_0001, 1'b0, 4'b0001);
    expect_read(RegDec, 32'h0000_0A01);
    check(layout.dec.mode == ctdc_dec_pkg::DecPeak && layout.dec.k == 5'd10,
          "DEC fields on layout_o");
    expect_write(RegDec, 32'h0);

    // Refused while a segment is queued
    seg.count  = 1;
    seg.queued = 1'b1;
    expect_write(RegPre, 32'h20, 1'b1);
    expect_write(RegDelay, 32'h3, 1'b1);
    check(!load_seen, "delay_load_o on a refused write");
    expect_write(RegDec, 32'h0000_0102, 1'b1);
    expect_read(RegDec, 0);
    expect_read(RegPre, 32'h40);
    expect_write(RegRdMask, 32'h1);
    expect_read(RegRdMask, 1);
    expect_write(RegRdMask, MaskAll);
    seg.count  = 0;
    seg.queued = 1'b0;
    expect_read(RegStatus, 0);
  endtask

  // A refused ENABLE sets CFG_ERR and ERROR, and leaves CTRL as it was.
  task automatic refused_enable(logic [11:0] addr, logic [31:0] bad, logic [31:0] good);
    expect_write(addr, bad);
    expect_write(RegCtrl, 32'h3, 1'b1);
    check(!start_seen, "start_o on a refused ENABLE");
    expect_read(RegCtrl, 0);
    expect_read(RegStatus, 32'h100);
    expect_read(RegIrqStatus, 32'h8);
    expect_write(RegStatus, 32'h0000_0100, 1'b0, 4'b0001);
    expect_read(RegStatus, 32'h100);
    expect_write(RegStatus, 32'h0000_0100);
    expect_write(RegIrqStatus, 32'hF);
    expect_read(RegStatus, 0);
    expect_read(RegIrqStatus, 0);
    expect_write(addr, good);
  endtask

  task automatic enable_checks();
    // SEG_LOG2 6 and REC 128 so far
    refused_enable(RegSegLog2, 2, 6);
    refused_enable(RegSegLog2, 10, 6);
    refused_enable(RegRec, 0, 128);
    refused_enable(RegRec, 130, 128);
    refused_enable(RegRec, 64 * 32, 128);
    refused_enable(RegPre, 129, 64);
    // TRIG_SRC.CH has three bits, so only the small build has channels out of range.
    if (NumTdc < 8) begin
      refused_enable(RegTrigSrc, 32'h1 | (NumTdc << 8), 0);
    end
    // DEC: reserved mode, K above 16, peak detect with K = 0 or an odd PRE
    refused_enable(RegDec, 32'h0000_0003, 0);
    refused_enable(RegDec, 32'h0000_1100, 0);
    refused_enable(RegDec, 32'h0000_1102, 0);
    refused_enable(RegDec, 32'h0000_0001, 0);
    expect_write(RegDec, 32'h0000_0101);
    refused_enable(RegPre, 65, 64);
    expect_write(RegDec, 32'h0000_0100);
    expect_write(RegPre, 65);
    expect_write(RegCtrl, 32'h1);
    check(start_seen, "start_o refused with an odd PRE in sample mode");
    expect_write(RegCtrl, 32'h0);
    expect_write(RegPre, 64);

    // Limits that pass
    expect_write(RegRec, 63 * 32);
    expect_write(RegPre, 63 * 32);
    expect_write(RegTrigSrc, 32'h1 | ((NumTdc - 1) << 8));
    expect_write(RegDec, 32'h0000_1001);
    expect_write(RegCtrl, 32'h1);
    check(start_seen, "start_o missing in cycle n + 1");
    check(enable, "enable_o after ENABLE");
    expect_read(RegCtrl, 1);
    expect_read(RegStatus, 1);

    // Locked while enabled, ENABLE written again starts nothing
    expect_write(RegRec, 32, 1'b1);
    expect_write(RegSegLog2, 3, 1'b1);
    expect_write(RegDec, 32'h0000_0102, 1'b1);
    expect_read(RegDec, 32'h0000_1001);
    check(layout.dec.mode == ctdc_dec_pkg::DecPeak && layout.dec.k == 5'd16,
          "DEC of the enabled layout");
    expect_write(RegCtrl, 32'h3);
    check(!start_seen, "start_o on a CTRL write with ENABLE already set");
    expect_read(RegCtrl, 3);
    expect_write(RegCmd, 32'h1, 1'b1);
    check(!clear_seen, "clear_o while enabled");
    expect_write(RegCtrl, 32'h2);
    check(!enable, "enable_o after ENABLE written low");
    expect_write(RegCtrl, 32'h0, 1'b0, 4'b0000);
    expect_read(RegCtrl, 2);
  endtask

  task automatic clear_checks();
    // RD_ENABLE set with a complete segment: refused
    seg.count  = 2;
    seg.queued = 1'b1;
    expect_write(RegCmd, 32'h1, 1'b1);
    check(!clear_seen, "clear_o on a refused CLEAR");

    // RD_ENABLE clear but a packet in flight: refused
    expect_write(RegCtrl, 32'h0);
    seg.reading = 1'b1;
    seg.queued  = 1'b0;
    expect_write(RegCmd, 32'h1, 1'b1);

    // RD_ENABLE clear, no packet: accepted
    seg.reading = 1'b0;
    seg.queued  = 1'b1;
    expect_write(RegCmd, 32'h1);
    check(clear_seen, "clear_o missing in cycle n + 1");
    expect_write(RegCmd, 32'h1, 1'b0, 4'b0000);
    check(!clear_seen, "clear_o with the strobe off");
    seg = '0;

    // RD_ENABLE set with nothing complete: accepted
    expect_write(RegCtrl, 32'h2);
    expect_write(RegCmd, 32'h1);
    check(clear_seen, "clear_o missing with nothing complete");
    expect_write(RegCtrl, 32'h0);
  endtask

  task automatic status_checks();
    write_status.filling  = 1'b1;
    write_status.pre_full = 1'b1;
    write_status.rec_set  = 1'b1;
    write_status.fill     = '1;
    seg.full              = 1'b1;
    seg.done              = 1'b1;
    seg.reading           = 1'b1;
    seg.count             = 7'd64;
    expect_read(RegStatus, 32'h0040_007E);
    write_status          = '0;
    seg                   = '0;
    expect_write(RegIrqStatus, 32'hF);
    expect_read(RegIrqStatus, 0);
  endtask

  // An event on write_event_i in cycle c is counted for reads with setup in cycle c.
  task automatic counter_checks();
    write_event_t event_value;
    logic [31:0] rdata;
    logic        err;

    event_value        = '0;
    event_value.closed = 1'b1;
    pulse_event(event_value);
    expect_read(RegTakenCount, 1);
    expect_read(RegIrqStatus, 32'h1);

    // Outcome counters
    for (int o = 1; o < 8; o++) begin
      event_value         = '0;
      event_value.judged  = 1'b1;
      event_value.outcome = outcome_e'(o);
      pulse_event(event_value);
    end
    event_value         = '0;
    event_value.judged  = 1'b1;
    event_value.outcome = OutAccepted;
    pulse_event(event_value);
    expect_read(RegBusyCount, 1);
    expect_read(RegEarlyCount, 1);
    expect_read(RegLateCount, 1);
    expect_read(RegRangeCount, 1);
    expect_read(RegFullCount, 1);
    expect_read(RegOverflowCount, 1);
    expect_read(RegBrokenCount, 1);
    expect_read(RegAbortedCount, 0);
    expect_read(RegIrqStatus, 32'h9);

    // A broken judgement and an abandoned record in one cycle count twice.
    event_value           = '0;
    event_value.judged    = 1'b1;
    event_value.outcome   = OutBroken;
    event_value.abandoned = 1'b1;
    pulse_event(event_value);
    event_value         = '0;
    event_value.aborted = 1'b1;
    pulse_event(event_value);
    expect_read(RegBrokenCount, 3);
    expect_read(RegAbortedCount, 1);

    // A read whose setup is in the cycle before the event does not see it.
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = RegTakenCount;
    pstrb   = '0;
    @(negedge clk);
    cycle++;
    penable            = 1'b1;
    write_event        = '0;
    write_event.closed = 1'b1;
    @(negedge clk);
    cycle++;
    write_event = '0;
    check(pready && prdata == 1, "TAKEN_COUNT saw an event after the setup cycle");
    @(negedge clk);
    cycle++;
    psel    = 1'b0;
    penable = 1'b0;
    expect_read(RegTakenCount, 2);

    // An event on write_event_i in the setup cycle is seen.
    psel               = 1'b1;
    penable            = 1'b0;
    pwrite             = 1'b0;
    paddr              = RegTakenCount;
    write_event        = '0;
    write_event.closed = 1'b1;
    @(negedge clk);
    cycle++;
    penable     = 1'b1;
    write_event = '0;
    @(negedge clk);
    cycle++;
    check(pready && prdata == 3, "TAKEN_COUNT missed an event of the setup cycle");
    @(negedge clk);
    cycle++;
    psel    = 1'b0;
    penable = 1'b0;

    // A write clears whatever its strobes, and an increment in the access cycle still counts.
    expect_write(RegBusyCount, 32'h0, 1'b0, 4'b0000);
    expect_read(RegBusyCount, 0);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = RegTakenCount;
    pwdata  = '0;
    pstrb   = 4'hF;
    @(negedge clk);
    cycle++;
    penable            = 1'b1;
    write_event        = '0;
    write_event.closed = 1'b1;
    @(negedge clk);
    cycle++;
    write_event = '0;
    @(negedge clk);
    cycle++;
    psel    = 1'b0;
    penable = 1'b0;
    expect_read(RegTakenCount, 1);

    // A freed segment in cycle z is seen by reads with setup in z + 1.
    read_free = 1'b1;
    @(negedge clk);
    cycle++;
    read_free = 1'b0;
    apb(1'b0, RegReadCount, '0, '0, rdata, err);
    check(rdata == 1 && !err, $sformatf("READ_COUNT %0d after one freed segment", rdata));

    // A free in the setup cycle itself is not seen yet.
    psel      = 1'b1;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = RegReadCount;
    read_free = 1'b1;
    @(negedge clk);
    cycle++;
    penable   = 1'b1;
    read_free = 1'b0;
    @(negedge clk);
    cycle++;
    check(pready && prdata == 1, "READ_COUNT saw a free of the setup cycle");
    @(negedge clk);
    cycle++;
    psel    = 1'b0;
    penable = 1'b0;
    expect_read(RegReadCount, 2);
  endtask

  // Interrupt output from cycle e + 3 for an event in cycle e, the close on event_o in e + 1.
  task automatic irq_checks();
    write_event_t event_value;
    expect_write(RegIrqStatus, 32'hF);
    expect_write(RegIrqEnable, 32'h1);
    idle(2);
    check(!irq, "irq_o with nothing pending");
    event_value        = '0;
    event_value.closed = 1'b1;
    write_event        = event_value;
    #1;
    check(!irq, "irq_o in cycle e + 1");
    @(negedge clk);
    cycle++;
    write_event = '0;
    #1;
    check(!irq, "irq_o in cycle e + 2");
    @(negedge clk);
    cycle++;
    #1;
    check(irq, "irq_o missing in cycle e + 3");
    expect_write(RegIrqStatus, 32'h1);
    idle(2);
    check(!irq, "irq_o after the W1C");

    // DONE and FULL on their rise only
    expect_write(RegIrqEnable, 32'h6);
    seg.done = 1'b1;
    idle(3);
    check(irq, "irq_o missing after DONE rose");
    expect_read(RegIrqStatus, 32'h2);
    expect_write(RegIrqStatus, 32'h2);
    idle(3);
    check(!irq, "DONE set again while held");
    seg.full = 1'b1;
    idle(3);
    expect_read(RegIrqStatus, 32'h4);
    seg = '0;
    expect_write(RegIrqStatus, 32'hF);
    expect_write(RegIrqEnable, 32'h0);
  endtask

  // RUN
  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    errors       = 0;
    checks       = 0;
    cycle        = 0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    write_event  = '0;
    write_status = '0;
    seg          = '0;
    read_free    = 1'b0;
    rst_n        = 1'b0;
    idle(3);
    rst_n = 1'b1;

    reset_values();
    map_errors();
    layout_writes();
    enable_checks();
    clear_checks();
    status_checks();
    counter_checks();
    irq_checks();

    // A setup phase during reset is answered as if it had been set up in cycle 0.
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = RegId;
    idle(1);
    penable = 1'b1;
    idle(1);
    rst_n = 1'b1;
    #1;
    check(!pready, "pready_o in cycle 0");
    idle(1);
    #1;
    check(!pready, "pready_o in cycle 1");
    idle(1);
    #1;
    check(pready && prdata == 32'h4151_0101, "first access after reset not answered in cycle 2");
    idle(1);
    psel    = 1'b0;
    penable = 1'b0;
    reset_values();

    $display("checks %0d", checks);
    if (errors == 0 && checks > 200) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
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
