// Clock, checks, APB master and watchdog shared by the gate-level testbenches.

  always #(Period / 2) clk = ~clk;

  // CYCLE NUMBERING
  // Cycle 0 follows the second rising edge at which rst_ni is high.
  integer high_edges = 0;
  reg     reset_seen = 1'b0;
  integer now = -2;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      high_edges <= 0;
    end else begin
      high_edges <= high_edges + 1;
    end
  end

  always @(*) now = high_edges - 2;

  integer reset_edges = 0;

  always @(posedge clk) begin
    if (!rst_ni) reset_edges <= reset_edges + 1;
  end

  // CHECK REPORTING
  integer errors = 0;
  integer checks = 0;

  task fail(input [8*96-1:0] message);
    begin
      errors = errors + 1;
      $display("ERROR cycle %0d: %0s", now, message);
      if (errors >= 20) begin
        $display("FAILED: too many errors");
        $finish;
      end
    end
  endtask

  task check_value(input [8*40-1:0] what, input [31:0] got, input [31:0] want);
    begin
      checks = checks + 1;
      if (got !== want) begin
        fail("register value differs");
        $display("  %0s: got 0x%08h, expected 0x%08h", what, got, want);
      end
    end
  endtask

  // APB
  // The setup phase is in the cycle of the call, which starts just after a falling edge.
  task apb_access(input write, input [11:0] address, input [31:0] wdata, input integer answer,
                  input expect_err, output [31:0] rdata);
    integer setup;
    begin
      setup   = now;
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = write;
      paddr   = address;
      pwdata  = wdata;
      pstrb   = 4'hF;
      @(negedge clk);
      penable = 1'b1;
      while (pready !== 1'b1 && now < setup + 64) @(negedge clk);
      checks = checks + 1;
      if (now != setup + answer) begin
        fail("APB answer not in the specified cycle");
        $display("  0x%03h set up in cycle %0d, answered in cycle %0d", address, setup, now);
      end
      if (pslverr !== expect_err) begin
        fail("PSLVERR differs");
        $display("  0x%03h: PSLVERR %b, expected %b", address, pslverr, expect_err);
      end
      if (pslverr === 1'b1 && prdata !== 32'd0) fail("prdata_o not zero with PSLVERR");
      rdata = prdata;
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
    end
  endtask

  reg [31:0] rdata;

  task reg_write(input [11:0] address, input [31:0] wdata);
    apb_access(1'b1, address, wdata, ReadyCycles, 1'b0, rdata);
  endtask

  task reg_check(input [8*40-1:0] what, input [11:0] address, input [31:0] want);
    begin
      apb_access(1'b0, address, 32'd0, ReadyCycles, 1'b0, rdata);
      check_value(what, rdata, want);
    end
  endtask

  task wait_until(input integer cycle);
    begin
      if (now >= cycle) fail("command cycle already passed");
      while (now < cycle) @(negedge clk);
    end
  endtask

  // WATCHDOG
  initial begin
    #(Period * 4000);
    $display("FAILED: time-out in cycle %0d", now);
    $finish;
  end

