// APB4 master model with a wait-state check.
module ctdc_apb_bfm #(
    parameter int unsigned AddrW = 12,
    parameter int unsigned DataW = 32
) (
    input  logic                 clk_i,
    input  longint               cycle_i,    // cycle ending at this edge
    output logic                 psel_o,
    output logic                 penable_o,
    output logic                 pwrite_o,
    output logic   [  AddrW-1:0] paddr_o,
    output logic   [  DataW-1:0] pwdata_o,
    output logic   [DataW/8-1:0] pstrb_o,
    output logic   [        2:0] pprot_o,
    input  logic   [  DataW-1:0] prdata_i,
    input  logic                 pready_i,
    input  logic                 pslverr_i
);

  timeunit 1fs; timeprecision 1fs;

  int unsigned     max_wait = 8192;
  int unsigned     errors = 0;
  bit              timing_check = 1'b1;
  longint          last_setup_cycle = -1;
  longint          last_ready_cycle = -1;
  int unsigned     last_waits = 0;
  longint unsigned transfers = 0;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  function automatic void fail(string msg);
    errors++;
    $display("ERROR %m cycle %0d: %s", cycle_i, msg);
  endfunction

  // WAIT-STATE RULES
  // A transfer to a word inside a listed range is answered after min_waits to max_waits wait
  // states. Every other transfer, and every transfer ending with PSLVERR, has exactly one.
  typedef struct {
    logic [AddrW-1:0] first;
    logic [AddrW-1:0] last;
    int unsigned      min_waits;
    int unsigned      max_waits;
  } wait_rule_t;

  wait_rule_t wait_rules[$];

  function automatic void clear_wait_rules();
    wait_rules.delete();
  endfunction

  function automatic void add_wait_rule(logic [AddrW-1:0] first, logic [AddrW-1:0] last,
                                        int unsigned min_waits, int unsigned max_waits);
    wait_rule_t rule;
    rule.first = first;
    rule.last = last;
    rule.min_waits = min_waits;
    rule.max_waits = max_waits;
    wait_rules.push_back(rule);
  endfunction

  function automatic void timing(logic [AddrW-1:0] addr, int unsigned waits, bit err);
    logic [AddrW-1:0] word;
    int unsigned      min_waits;
    int unsigned      max_waits;
    if (!timing_check) return;
    word = {addr[AddrW-1:2], 2'b00};
    min_waits = 1;
    max_waits = 1;
    if (!err) begin
      foreach (wait_rules[index]) begin
        if (word >= wait_rules[index].first && word <= wait_rules[index].last) begin
          min_waits = wait_rules[index].min_waits;
          max_waits = wait_rules[index].max_waits;
          break;
        end
      end
    end
    if (waits < min_waits || waits > max_waits) begin
      if (min_waits == max_waits) begin
        fail($sformatf("0x%03h answered after %0d wait states, expected %0d", addr, waits,
                       min_waits));
      end else begin
        fail($sformatf("0x%03h answered after %0d wait states, expected %0d to %0d", addr, waits,
                       min_waits, max_waits));
      end
    end
  endfunction

  // PREADY is high only in the last cycle of an access phase.
  always @(posedge clk_i) begin
    if (timing_check && cycle_i >= 0 && pready_i === 1'b1 && !(psel_o && penable_o)) begin
      fail("PREADY high outside an access phase");
    end
  end

  // Signals change at falling edges, away from the edges at which the block samples them. A
  // transfer called right after a rising edge has its setup phase in the cycle that edge starts,
  // and transfers called back to back leave no idle cycle between them.
  bit active = 1'b0;

  always @(negedge clk_i) begin
    if (!active) begin
      psel_o = 1'b0;
      penable_o = 1'b0;
    end
  end

  // TRANSFERS
  // A transfer is a setup phase and an access phase held until PREADY. A test of a transfer that
  // meets a reset calls the two phases itself, since the master is not reset and the wait-state
  // check does not apply there.
  task automatic setup_start(input bit is_write, input logic [AddrW-1:0] addr,
                             input logic [DataW-1:0] wdata, input logic [DataW/8-1:0] strb);
    active = 1'b1;
    @(negedge clk_i);
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = is_write;
    paddr_o = addr;
    pwdata_o = is_write ? wdata : DataW'($urandom);
    pstrb_o = is_write ? strb : '0;
    pprot_o = 3'($urandom);
    last_setup_cycle = cycle_i;
  endtask

  task automatic access_hold(output logic [DataW-1:0] rdata, output bit err);
    int unsigned waits;
    @(negedge clk_i);
    penable_o = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk_i);
      if ($isunknown(pready_i)) fail($sformatf("PREADY unknown at 0x%03h", paddr_o));
      if (pready_i === 1'b1) break;
      waits++;
      if (waits > max_wait) begin
        fail($sformatf("no PREADY after %0d wait states at 0x%03h", waits, paddr_o));
        break;
      end
    end
    last_waits = waits;
    last_ready_cycle = cycle_i;
    rdata = prdata_i;
    err = (pslverr_i === 1'b1);
    if ($isunknown({pslverr_i, pwrite_o ? DataW'(0) : prdata_i})) begin
      fail($sformatf("unknown response at 0x%03h", paddr_o));
    end
    transfers++;
    active = 1'b0;
  endtask

  task automatic xfer(input bit is_write, input logic [AddrW-1:0] addr,
                      input logic [DataW-1:0] wdata, input logic [DataW/8-1:0] strb,
                      output logic [DataW-1:0] rdata, output bit err);
    setup_start(is_write, addr, wdata, strb);
    access_hold(rdata, err);
    timing(addr, last_waits, err);
  endtask

  task automatic write(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                       input logic [DataW/8-1:0] strb = '1, input bit expect_err = 1'b0);
    logic [DataW-1:0] rdata;
    bit               err;
    xfer(1'b1, addr, data, strb, rdata, err);
    if (err != expect_err) begin
      fail($sformatf("write 0x%03h = 0x%08h: PSLVERR %0d, expected %0d", addr, data, err, expect_err
           ));
    end
  endtask

  task automatic read(input logic [AddrW-1:0] addr, output logic [DataW-1:0] data,
                      input bit expect_err = 1'b0);
    bit err;
    xfer(1'b0, addr, '0, '0, data, err);
    if (err != expect_err) begin
      fail($sformatf("read 0x%03h: PSLVERR %0d, expected %0d", addr, err, expect_err));
    end
  endtask

  task automatic read_check(input logic [AddrW-1:0] addr, input logic [DataW-1:0] expected,
                            input logic [DataW-1:0] mask = '1);
    logic [DataW-1:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf(
           "read 0x%03h = 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, expected, mask));
    end
  endtask

endmodule
