// APB4 master model with a wait-state limit.
module ctdc_apb_bfm
  import ctdc_pkg::*;
  import ctdc_ref_pkg::*;
(
    input  logic                    clk_i,
    input  longint                  cycle_i,    // cycle ending at this edge
    output logic                    psel_o,
    output logic                    penable_o,
    output logic                    pwrite_o,
    output logic   [  ApbAddrW-1:0] paddr_o,
    output logic   [  ApbDataW-1:0] pwdata_o,
    output logic   [ApbDataW/8-1:0] pstrb_o,
    output logic   [           2:0] pprot_o,
    input  logic   [  ApbDataW-1:0] prdata_i,
    input  logic                    pready_i,
    input  logic                    pslverr_i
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

  // LUT_DATA and EDGE_KLO to EDGE_STEP wait for the window. Every other transfer has exactly
  // one wait state.
  function automatic bit window_addr(logic [ApbAddrW-1:0] addr);
    logic [ApbAddrW-1:0] word;
    word = {addr[ApbAddrW-1:2], 2'b00};
    return word == RegLutData || (word >= RegEdgeKLo && word <= RegEdgeStep);
  endfunction

  function automatic void timing(logic [ApbAddrW-1:0] addr, int unsigned waits, bit err);
    if (!timing_check) return;
    if (!window_addr(addr) || err) begin
      if (waits != 1) begin
        fail($sformatf("0x%03h answered after %0d wait states, expected 1", addr, waits));
      end
    end else if (waits < 2) begin
      fail($sformatf(
           "window access 0x%03h answered after %0d wait states, expected 2 or more", addr, waits));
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
  task automatic setup_start(input bit is_write, input logic [ApbAddrW-1:0] addr,
                             input logic [ApbDataW-1:0] wdata, input logic [ApbDataW/8-1:0] strb);
    active = 1'b1;
    @(negedge clk_i);
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = is_write;
    paddr_o = addr;
    pwdata_o = is_write ? wdata : ApbDataW'($urandom);
    pstrb_o = is_write ? strb : '0;
    pprot_o = 3'($urandom);
    last_setup_cycle = cycle_i;
  endtask

  task automatic access_hold(output logic [ApbDataW-1:0] rdata, output bit err);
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
    if ($isunknown({pslverr_i, pwrite_o ? 32'h0 : prdata_i})) begin
      fail($sformatf("unknown response at 0x%03h", paddr_o));
    end
    transfers++;
    active = 1'b0;
  endtask

  task automatic xfer(input bit is_write, input logic [ApbAddrW-1:0] addr,
                      input logic [ApbDataW-1:0] wdata, input logic [ApbDataW/8-1:0] strb,
                      output logic [ApbDataW-1:0] rdata, output bit err);
    setup_start(is_write, addr, wdata, strb);
    access_hold(rdata, err);
    timing(addr, last_waits, err);
  endtask

  task automatic write(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                       input logic [ApbDataW/8-1:0] strb = '1, input bit expect_err = 1'b0);
    logic [ApbDataW-1:0] rdata;
    bit                  err;
    xfer(1'b1, addr, data, strb, rdata, err);
    if (err != expect_err) begin
      fail($sformatf("write 0x%03h = 0x%08h: PSLVERR %0d, expected %0d", addr, data, err, expect_err
           ));
    end
  endtask

  task automatic read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data,
                      input bit expect_err = 1'b0);
    bit err;
    xfer(1'b0, addr, '0, '0, data, err);
    if (err != expect_err) begin
      fail($sformatf("read 0x%03h: PSLVERR %0d, expected %0d", addr, err, expect_err));
    end
  endtask

  task automatic read_check(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] expected,
                            input logic [ApbDataW-1:0] mask = '1);
    logic [ApbDataW-1:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf(
           "read 0x%03h = 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, expected, mask));
    end
  endtask

endmodule
