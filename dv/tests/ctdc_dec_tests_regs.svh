/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// REGISTERS
// Reset values, read-only and unmapped addresses, strobes, W1C bits and counter clears. The
// model checks every answer. The values the interface fixes are also checked here by hand.
task automatic regs_test();
  logic [11:0] unmapped[$];
  logic [31:0] data;
  longint      n;
  start_run(0, 0, random_base(), 1'b0);

  // Reset values
  read_expect("ID", AddrId, 32'h4443_0100);
  read_expect("ID, low address bits ignored", AddrId | 12'h3, 32'h4443_0100);
  read_expect("CONFIG", AddrConfig, {16'd0, 8'(NumTdc), 8'(NumCh)});
  read_expect("CTRL", AddrCtrl, 32'h0);
  read_expect("STATUS", AddrStatus, 32'h0);
  read_expect("IRQ_STATUS", AddrIrqStatus, 32'h0);
  read_expect("IRQ_ENABLE as written", AddrIrqEnable, 32'h3);
  read_expect("MODE", AddrMode, 32'h0);
  read_expect("K", AddrK, 32'h0);

  // Read-only and unmapped
  reg_write(AddrId, 32'h0, '1, 1'b1);
  reg_write(AddrConfig, 32'hFFFF_FFFF, '1, 1'b1);
  unmapped = '{12'h00C, 12'h01C, 12'h028, 12'h02C, 12'h03C, 12'h050, 12'h100, 12'h800, 12'hFFC};
  for (int i = 0; i < 4; i++) unmapped.push_back({4'($urandom % 15 + 1), 6'($urandom), 2'b00});
  foreach (unmapped[i]) begin
    reg_write(unmapped[i], $urandom, '1, 1'b1);
    reg_read(unmapped[i], data, 1'b1);
    if (data !== '0) tb_error($sformatf("0x%03h read 0x%08h with PSLVERR", unmapped[i], data));
  end
  read_expect("ID after writes", AddrId, 32'h4443_0100);

  // Fields and strobes
  reg_write(AddrIrqEnable, 32'hFFFF_FFFF);
  read_expect("IRQ_ENABLE fields", AddrIrqEnable, 32'h3);
  reg_write(AddrIrqEnable, 32'h0, 4'b1110);
  read_expect("IRQ_ENABLE with byte 0 not strobed", AddrIrqEnable, 32'h3);
  reg_write(AddrMode, 32'hFFFF_FFFE);
  read_expect("MODE fields", AddrMode, 32'h2);
  reg_write(AddrK, 32'hFFFF_FFEC);
  read_expect("K fields", AddrK, 32'h0C);
  reg_write(AddrK, 32'h3, 4'b0000);
  read_expect("K with no strobe", AddrK, 32'h0C);
  reg_write(AddrMode, 32'h1, 4'b0010);
  read_expect("MODE with byte 0 not strobed", AddrMode, 32'h2);
  reg_write(AddrCtrl, 32'h1, 4'b1110);
  read_expect("CTRL with byte 0 not strobed", AddrCtrl, 32'h0);
  reg_write(AddrCtrl, 32'hFFFF_FFFF);
  read_expect("CTRL fields", AddrCtrl, 32'h1);
  read_expect("STATUS enabled", AddrStatus, 32'h1, 32'h1);
  reg_write(AddrStatus, 32'hFFFF_FFFF);
  reg_write(AddrCtrl, 32'h0);

  // CFG_ERR and IRQ_STATUS.ERROR are W1C, and a byte lane not strobed counts as zero.
  set_dec(ctdc_dec_pkg::DecReserved, 1);
  enable(1'b1, 1'b1);
  read_expect("CFG_ERR after a refused ENABLE", AddrStatus, 32'h100, 32'h101);
  read_expect("ERROR after a refused ENABLE", AddrIrqStatus, 32'h2);
  reg_write(AddrStatus, 32'h100, 4'b1101);
  read_expect("CFG_ERR after a W1C without its byte", AddrStatus, 32'h100, 32'h100);
  reg_write(AddrStatus, 32'h100, 4'b0010);
  read_expect("CFG_ERR after its W1C", AddrStatus, 32'h0, 32'h100);
  reg_write(AddrIrqStatus, 32'h2, 4'b1110);
  read_expect("ERROR after a W1C without its byte", AddrIrqStatus, 32'h2);
  reg_write(AddrIrqStatus, 32'h2);
  read_expect("ERROR after its W1C", AddrIrqStatus, 32'h0);

  // Counters count, and any write clears them whatever its strobes, also while they count.
  set_dec(ctdc_dec_pkg::DecSample, 0);
  enable(1'b1);
  n = cyc + 2;
  for (int i = 0; i < 300; i++) tdc_add(n + i, 0, ts_of(word_at(n + i - 20) << 5, '0));
  wait_cycles(40);
  read_counters();
  for (int i = 0; i < NumCnt; i++) begin
    reg_write(AddrCounters + 12'(4 * i), $urandom, 4'($urandom));
    reg_access(1'b0, AddrCounters + 12'(4 * i));
    reg_access(1'b1, AddrCounters + 12'(4 * i), 32'h0, 4'h0);
    read_counters();
  end
  wait_cycles(300);
  enable(1'b0);
  wait_cycles(20);
  read_counters();
  reg_write(AddrCounters, 32'h0, 4'h0);
  read_expect("WORD_COUNT after a write with no strobe", AddrCounters, 32'h0);
  min_responses = 60;
endtask

// SETTINGS
// MODE and K are refused while ENABLE is set and take effect after it falls. Every
// inconsistent pair refuses ENABLE, sets CFG_ERR and IRQ_STATUS.ERROR and raises irq_o.
task automatic settings_test();
  int unsigned modes[$];
  int unsigned ks[$];
  start_run(2, 3, random_base());
  random_triggers(cyc + 2, cyc + 400, 10);
  reg_write(AddrMode, 32'h1, '1, 1'b1);
  reg_write(AddrK, 32'h5, '1, 1'b1);
  reg_write(AddrK, 32'h0, 4'h1, 1'b1);
  read_expect("MODE after a refused write", AddrMode, 32'h2);
  read_expect("K after a refused write", AddrK, 32'h3);
  wait_cycles(30);
  enable(1'b0);
  reg_write(AddrMode, 32'h1);
  reg_write(AddrK, 32'h5);
  enable(1'b1);
  wait_cycles(100);

  // Inconsistent pairs, each refused from ENABLE clear
  modes = '{3, 3, 1, 0, 2, 1, 3};
  ks = '{0, 5, 0, 17, 31, 20, 16};
  foreach (modes[i]) begin
    enable(1'b0);
    reg_write(AddrIrqStatus, 32'h3);
    reg_write(AddrStatus, 32'h100);
    reg_write(AddrIrqEnable, (i % 2 == 0) ? 32'h2 : 32'h0);
    set_dec(mode_of(modes[i]), ks[i]);
    enable(1'b1, 1'b1);
    read_expect("CTRL after a refused ENABLE", AddrCtrl, 32'h0);
    read_expect("CFG_ERR after a refused ENABLE", AddrStatus, 32'h100, 32'h101);
    read_expect("ERROR after a refused ENABLE", AddrIrqStatus, 32'h2, 32'h2);
    if (i % 2 == 0 && irq !== 1'b1) tb_error("irq_o low after a refused ENABLE with ERROR enabled");
    // Refused again while already refused, and a consistent pair is then taken.
    enable(1'b1, 1'b1);
    set_dec(mode_of(modes[i] == 3 ? 0 : modes[i]), (modes[i] == 1) ? 1 : 16);
    enable(1'b1);
    read_expect("CTRL after a consistent pair", AddrCtrl, 32'h1);
    random_triggers(cyc + 2, cyc + 20, 50);
    wait_cycles(30);
  end
  // Limits that are consistent
  enable(1'b0);
  set_dec(ctdc_dec_pkg::DecPeak, 1);
  enable(1'b1);
  enable(1'b0);
  set_dec(ctdc_dec_pkg::DecBoxcar, 16);
  enable(1'b1);
  enable(1'b1);
  enable(1'b0);
  set_dec(ctdc_dec_pkg::DecBoxcar, 0);
  enable(1'b1);
  random_triggers(cyc + 2, cyc + 100, 20);
  wait_cycles(120);
  read_counters();
  if (u_sb.model.refused_enables < 14) begin
    tb_error($sformatf("%0d ENABLE writes refused in the model, 14 built",
                       u_sb.model.refused_enables));
  end
  if (u_sb.model.refused_settings < 3) begin
    tb_error($sformatf("%0d MODE or K writes refused in the model, 3 built",
                       u_sb.model.refused_settings));
  end
  min_words = 20;
  min_responses = 100;
endtask

task automatic run_regs_test(input string name, inout bit found);
  case (name)
    "dec_regs": regs_test();
    "dec_settings": settings_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
