// Unit testbench of the decimator registers: directed accesses against the register table.
module tb_ctdc_dec_regs #(
    parameter int unsigned NumCh  = 4,
    parameter int unsigned NumTdc = 8
);
  import ctdc_dec_pkg::*;

  localparam int unsigned MaxCycles = 20000;
  localparam logic [31:0] IdValue = 32'h4443_0100;
  localparam logic [31:0] ConfigValue = {16'd0, 8'(NumTdc), 8'(NumCh)};
  localparam int unsigned TrigsW = $clog2(MaxTdc + 2);

  // CLOCK AND DUT
  logic                      clk;
  logic                      rst_n;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic       [ApbAddrW-1:0] paddr;
  logic       [ApbDataW-1:0] pwdata;
  logic       [         3:0] pstrb;
  logic       [ApbDataW-1:0] prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      enable;
  dec_t                      dec;
  logic                      building;
  dec_event_t                events;
  logic                      irq;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ctdc_dec_regs #(
      .NumCh (NumCh),
      .NumTdc(NumTdc)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .psel_i    (psel),
      .penable_i (penable),
      .pwrite_i  (pwrite),
      .paddr_i   (paddr),
      .pwdata_i  (pwdata),
      .pstrb_i   (pstrb),
      .pprot_i   (3'b101),
      .prdata_o  (prdata),
      .pready_o  (pready),
      .pslverr_o (pslverr),
      .enable_o  (enable),
      .dec_o     (dec),
      .building_i(building),
      .event_i   (events),
      .irq_o     (irq)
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

  // APB MASTER
  // Setup in cycle n, access from n + 1, the answer is checked in cycle n + 2. The task returns
  // in cycle n + 3.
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
    @(negedge clk);
    cycle++;
    check(pready === 1'b1, $sformatf("pready_o missing for %03h", addr));
    rdata = prdata;
    err   = pslverr;
    check(!err || rdata == '0, "prdata_o not zero with pslverr_o");
    @(negedge clk);
    cycle++;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] value);
    logic err;
    apb(1'b0, addr, '0, '0, value, err);
    check(err === 1'b0, $sformatf("read %03h: unexpected pslverr_o", addr));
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
    check(err === error, $sformatf("write %03h %08h: err %b, expected %b", addr, value, err, error
          ));
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
    end
  endtask

  // Drives an event for exactly one cycle, starting now.
  task automatic pulse_event(dec_event_t value);
    events = value;
    @(negedge clk);
    cycle++;
    events = '0;
  endtask

  function automatic dec_event_t one_event(int kind, int trigs = 1);
    dec_event_t value;
    value = '0;
    case (kind)
      0: value.word = 1'b1;
      1: value.discard = 1'b1;
      2: value.drop = 1'b1;
      default: value.trigs = TrigsW'(trigs);
    endcase
    return value;
  endfunction

  function automatic logic [11:0] count_addr(int kind);
    return RegWordCount + 12'(4 * kind);
  endfunction

  // SEQUENCES
  task automatic reset_values();
    expect_read(RegId, IdValue);
    expect_read(RegConfig, ConfigValue);
    expect_read(RegCtrl, 0);
    expect_read(RegStatus, 0);
    expect_read(RegIrqStatus, 0);
    expect_read(RegIrqEnable, 0);
    expect_read(RegMode, 0);
    expect_read(RegK, 0);
    for (int a = 'h40; a <= 'h4C; a += 4) begin
      expect_read(12'(a), 0);
    end
    check(!enable && dec == '0 && !irq, "outputs after reset");
  endtask

  task automatic map_errors();
    int unmapped[] = '{'h00C, 'h01C, 'h028, 'h03C, 'h050, 'h100, 'hFFC};
    foreach (unmapped[i]) begin
      expect_read(12'(unmapped[i]), 0, 1'b1);
      expect_write(12'(unmapped[i]), 32'hFFFF_FFFF, 1'b1);
    end
    expect_write(RegId, 32'h1234, 1'b1);
    expect_write(RegConfig, 32'h1234, 1'b1);
    expect_read(RegId, IdValue);
    expect_read(RegConfig, ConfigValue);
    // The byte offset is ignored.
    expect_read(RegId + 12'd3, IdValue);
  endtask

  task automatic setting_writes();
    expect_write(RegMode, 32'hFFFF_FFFF);
    expect_read(RegMode, 3);
    expect_write(RegK, 32'hFFFF_FFFF);
    expect_read(RegK, 31);
    check(dec.mode == DecReserved && dec.k == 5'd31, "dec_o after the writes");
    expect_write(RegK, 32'h0000_0000, 1'b0, 4'b1110);
    expect_read(RegK, 31);
    expect_write(RegK, 32'h0000_0005, 1'b0, 4'b0001);
    expect_read(RegK, 5);
    expect_write(RegMode, 32'h0000_0002);
    expect_read(RegMode, 2);
    expect_write(RegIrqEnable, 32'hFFFF_FFFF);
    expect_read(RegIrqEnable, 3);
    expect_write(RegIrqEnable, 32'h0000_0000);
    expect_write(RegCtrl, 32'hFFFF_FFFE);
    expect_read(RegCtrl, 0);
  endtask

  // ENABLE with every consistent pair, and the inconsistent ones refused
  task automatic enable_checks();
    logic [31:0] value;
    for (int mode = 0; mode < 4; mode++) begin
      for (int k = 0; k < 32; k++) begin
        if (!(k inside {0, 1, 2, 15, 16, 17, 31}) && (mode + k) % 5 != 0) begin
          continue;
        end
        expect_write(RegMode, 32'(mode));
        expect_write(RegK, 32'(k));
        if (mode != 3 && k <= 16 && !(mode == 1 && k == 0)) begin
          expect_write(RegCtrl, 32'h1);
          check(enable && dec.mode == dec_mode_e'(mode) && dec.k == 5'(k), "enable_o and dec_o");
          expect_read(RegStatus, 32'h1);
          // Settings are refused while enabled and keep their values.
          expect_write(RegMode, 32'((mode + 1) % 3), 1'b1);
          expect_write(RegK, 32'((k + 1) % 17), 1'b1);
          expect_read(RegMode, 32'(mode));
          expect_read(RegK, 32'(k));
          // A second write of ENABLE is accepted.
          expect_write(RegCtrl, 32'h1);
          expect_write(RegCtrl, 32'h0);
          check(!enable, "enable_o after clearing");
          expect_read(RegStatus, 32'h0);
        end else begin
          expect_write(RegCtrl, 32'h1, 1'b1);
          check(!enable, "enable_o after a refused ENABLE");
          expect_read(RegStatus, 32'h100);
          expect_read(RegIrqStatus, 32'h2);
          // CFG_ERR clears only with its byte strobed.
          expect_write(RegStatus, 32'h0000_0100, 1'b0, 4'b1101);
          expect_read(RegStatus, 32'h100);
          expect_write(RegStatus, 32'h0000_0100, 1'b0, 4'b0010);
          expect_read(RegStatus, 32'h0);
          expect_write(RegIrqStatus, 32'h2);
          expect_read(RegIrqStatus, 32'h0);
        end
      end
    end
    expect_write(RegMode, 0);
    expect_write(RegK, 0);
    read(RegCtrl, value);
    check(value == 0, "CTRL at the end of the enable checks");
  endtask

  task automatic building_checks();
    building = 1'b1;
    expect_read(RegStatus, 32'h2);
    building = 1'b0;
    expect_read(RegStatus, 32'h0);
  endtask

  // An event of cycle e is seen by a read set up in e + 1 and not by one set up in e.
  task automatic event_timing(int kind);
    logic [31:0] start;
    logic [31:0] later;
    logic [31:0] value;
    read(count_addr(kind), start);
    fork
      pulse_event(one_event(kind));
      read(count_addr(kind), value);
    join
    check(value == start, $sformatf("counter %0d saw an event of its setup cycle", kind));
    read(count_addr(kind), later);
    check(later == start + 1, $sformatf(
          "counter %0d: %0d after one event from %0d", kind, later, start));
    fork
      pulse_event(one_event(kind));
      begin
        idle(1);
        read(count_addr(kind), value);
      end
    join
    check(value == start + 2, $sformatf(
          "counter %0d missed an event of the cycle before setup", kind));
  endtask

  // A counter write with setup in n keeps the events of cycles n and later.
  task automatic clear_timing(int kind, int offset);
    logic [31:0] value;
    logic        err;
    repeat (3) pulse_event(one_event(kind));
    fork
      apb(1'b1, count_addr(kind), 32'hFFFF_FFFF, 4'b0000, value, err);
      begin
        if (offset > 0) idle(offset);
        pulse_event(one_event(kind));
      end
    join
    check(!err, "counter write refused");
    read(count_addr(kind), value);
    check(value == 1, $sformatf(
          "counter %0d holds %0d after a write with an event %0d cycles on", kind, value, offset));
  endtask

  task automatic clear_before(int kind);
    logic [31:0] value;
    logic        err;
    repeat (2) pulse_event(one_event(kind));
    // The event is in the cycle start the setup.
    pulse_event(one_event(kind));
    apb(1'b1, count_addr(kind), 32'h0, 4'b1111, value, err);
    read(count_addr(kind), value);
    check(value == 0, $sformatf("counter %0d holds %0d after a write behind its event", kind, value
          ));
  endtask

  task automatic counter_checks();
    logic [31:0] value;
    for (int kind = 0; kind < 4; kind++) begin
      event_timing(kind);
      clear_timing(kind, 0);
      clear_timing(kind, 1);
      clear_before(kind);
    end
    expect_write(RegTrigCount, 0);
    pulse_event(one_event(3, int'(MaxTdc) + 1));
    pulse_event(one_event(3, 3));
    idle(1);
    expect_read(RegTrigCount, MaxTdc + 4);
    // Several counters in one cycle
    for (int kind = 0; kind < 4; kind++) begin
      expect_write(count_addr(kind), 0);
    end
    events = '{word: 1'b1, discard: 1'b1, drop: 1'b1, trigs: TrigsW'(2)};
    idle(5);
    events = '0;
    idle(1);
    for (int kind = 0; kind < 3; kind++) begin
      read(count_addr(kind), value);
      check(value == 5, $sformatf("counter %0d after five cycles: %0d", kind, value));
    end
    expect_read(RegTrigCount, 10);
  endtask

  // The bit is set by e + 2 and irq_o is high by e + 3.
  task automatic irq_checks();
    logic [31:0] value;
    logic        err;
    expect_write(RegIrqEnable, 32'h3);
    for (int kind = 1; kind <= 2; kind++) begin
      expect_write(RegIrqStatus, 32'h3);
      check(!irq, "irq_o with nothing set");
      pulse_event(one_event(kind));
      idle(2);
      #1;
      check(irq === 1'b1, $sformatf("irq_o not high in e + 3 for event %0d", kind));
      expect_read(RegIrqStatus, 32'h1);
      idle(2);
      check(irq === 1'b1, "irq_o fell while the bit is set");
      expect_write(RegIrqStatus, 32'h1, 1'b0, 4'b1110);
      expect_read(RegIrqStatus, 32'h1);
      expect_write(RegIrqStatus, 32'h1);
      expect_read(RegIrqStatus, 32'h0);
      idle(1);
      check(!irq, "irq_o after the clear");
    end

    // A W1C write and a set of the same cycle n + 1, or of the cycle after, leave the bit set.
    for (int offset = 0; offset < 2; offset++) begin
      fork
        apb(1'b1, RegIrqStatus, 32'h1, 4'b0001, value, err);
        begin
          if (offset > 0) idle(offset);
          pulse_event(one_event(1));
        end
      join
      expect_read(RegIrqStatus, 32'h1);
      expect_write(RegIrqStatus, 32'h1);
      expect_read(RegIrqStatus, 32'h0);
    end

    // Disabled bits set the status but not irq_o.
    expect_write(RegIrqEnable, 32'h2);
    pulse_event(one_event(2));
    idle(4);
    check(!irq, "irq_o from a disabled bit");
    expect_read(RegIrqStatus, 32'h1);

    // A refused ENABLE raises ERROR no later than cycle n + 3.
    expect_write(RegMode, 32'h3);
    apb(1'b1, RegCtrl, 32'h1, 4'b0001, value, err);
    check(err === 1'b1, "ENABLE with MODE 3 not refused");
    check(irq === 1'b1, "irq_o not high in n + 3 after a refused ENABLE");
    expect_read(RegIrqStatus, 32'h3);
    expect_write(RegIrqStatus, 32'h3);
    expect_write(RegStatus, 32'h100);
    expect_write(RegMode, 32'h0);
    idle(1);
    check(!irq, "irq_o after clearing ERROR");
    expect_write(RegIrqEnable, 32'h0);
  endtask

  initial begin
    errors   = 0;
    checks   = 0;
    cycle    = 0;
    psel     = 1'b0;
    penable  = 1'b0;
    pwrite   = 1'b0;
    paddr    = '0;
    pwdata   = '0;
    pstrb    = '0;
    events   = '0;
    building = 1'b0;
    rst_n    = 1'b0;
    idle(3);
    rst_n = 1'b1;

    reset_values();
    map_errors();
    setting_writes();
    enable_checks();
    building_checks();
    counter_checks();
    irq_checks();

    // Every register returns to its reset value.
    expect_write(RegIrqEnable, 32'h3);
    expect_write(RegMode, 32'h2);
    expect_write(RegK, 32'h4);
    expect_write(RegCtrl, 32'h1);
    pulse_event('{word: 1'b1, discard: 1'b1, drop: 1'b0, trigs: TrigsW'(1)});

    // A setup phase during reset is answered as if it had been set up in cycle 0.
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = RegId;
    idle(1);
    check(!pready && !irq && !enable, "outputs in reset");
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
    check(pready && !pslverr && prdata == IdValue,
          "first access after reset not answered in cycle 2");
    idle(1);
    psel    = 1'b0;
    penable = 1'b0;
    reset_values();

    $display("checks %0d", checks);
    if (errors == 0 && checks > 500) begin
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
