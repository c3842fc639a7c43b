// Test support shared by the top-level testbenches, included inside the module after its clock
// section. The module must declare clk and cyc driven by a ctdc_tb_clock instance named u_clock,
// the clock period TRefFs in fs, the cycle limit DefaultMaxCycles, and the functions
// tb_reset_begin() (called once reset is low), tb_reset_end() (called at the edge that starts
// cycle 0) and tb_finish(). This file declares rst_ni, high_edges, seed, test_name, tb_errors,
// edge_count and max_cycles, so the module must not.

// RESET DRIVE
// Tests set rst_ni and wait on high_edges, and the clock module follows rst_ni. The loop is an
// initial block because Verilator runs an always block once at time 0, which would pull the
// reset low before a quarter period.
logic rst_ni = 1'b0;
int   high_edges;

initial forever @(rst_ni) u_clock.drive_reset(rst_ni);

assign high_edges = u_clock.high_edges;

// RUN SETTINGS
localparam int unsigned ErrorsShown = 30;  // later errors are only counted

int unsigned seed;
string       test_name;
int unsigned tb_errors = 0;
longint      edge_count = 0;
longint      max_cycles;

function automatic void tb_plusargs(string default_test);
  if (!$value$plusargs("SEED=%d", seed)) seed = 1;
  if (!$value$plusargs("TEST=%s", test_name)) test_name = default_test;
  if (!$value$plusargs("MAXCYC=%d", max_cycles)) max_cycles = DefaultMaxCycles;
  void'($urandom(seed));
endfunction

// MESSAGES
function automatic void tb_error(string msg);
  tb_errors++;
  if (tb_errors <= ErrorsShown) $display("ERROR cycle %0d: %s", cyc, msg);
endfunction

function automatic void tb_info(string msg);
  $display("[%0d] %s", cyc, msg);
endfunction

// WAITS
task automatic wait_cycles(int n);
  repeat (n) @(posedge clk);
endtask

// Returns just after the rising edge that starts cycle n, so that a transfer called then has its
// setup phase in cycle n.
task automatic at_cycle(longint n);
  @(negedge clk);
  if (cyc >= n) tb_error($sformatf("cycle %0d wanted, already in cycle %0d", n, cyc));
  while (cyc < n - 1) @(negedge clk);
  @(posedge clk);
endtask

// RESET
// Asserts reset away from the clock edges and returns at the edge that starts cycle 0.
task automatic tb_reset(int cycles = 4);
  @(negedge clk);
  #(TRefFs / 7);
  rst_ni = 1'b0;
  tb_reset_begin();
  repeat (cycles) @(negedge clk);
  #(TRefFs / 5);
  rst_ni = 1'b1;
  do @(posedge clk); while (high_edges != 1);
  tb_reset_end();
endtask

// WATCHDOG
always @(posedge clk) begin
  edge_count++;
  if (edge_count > max_cycles) begin
    tb_error($sformatf("watchdog: %0d cycles", max_cycles));
    tb_finish();
  end
end
