// Test arithmetic mixes 32- and 64-bit counts, which widen with zero extension on purpose.
// Tests read whole registers and check the fields they need.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

// STREAM HELPERS
// Triggers every channel of the mask as fast as its arm allows for a number of cycles.
task automatic traffic_for(logic [NumCh-1:0] mask, longint cycles);
  longint stop;
  stop = cyc + cycles;
  while (cyc < stop) begin
    @(posedge clk);
    for (int c = 0; c < NumCh; c++) begin
      if (mask[c] && trig_arm[c] && u_macro.trig_q[c].size() == 0) begin
        u_macro.trig(c, cyc + 2, longint'($urandom % 32'(TRefFs)));
      end
    end
  end
endtask

// Cycles of traffic on every channel that present more events than the FIFO holds. A channel
// triggers at most once per HOLDOFF plus the age, so 80 cycles per event is a safe rate.
function automatic longint fill_cycles();
  return longint'(FifoRecords) * 80 / NumCh + 1000;
endfunction

// Ready held high, random with a given chance, or held low.
task automatic sink_ready(int pct);
  u_axis.ready_hold = (pct >= 100);
  u_axis.ready_pct  = (pct < 0) ? 0 : 32'(pct);
endtask

// Drains with ready high and checks the drop count against the stream.
task automatic stream_settle(string what);
  logic [31:0] drops;
  sink_ready(100);
  drain(20_000);
  u_apb.read(RegDropEvents, drops);
  if (64'(drops) != u_sb.stream.events_lost) begin
    tb_error($sformatf(
             "%s: DROP_EVENTS %0d, gap markers count %0d lost", what, drops, u_sb.stream.events_lost
             ));
  end
  if (u_sb.stream.events_seen != u_sb.stream.events_kept + u_sb.stream.events_lost) begin
    tb_error($sformatf(
             "%s: %0d events presented, %0d logged and %0d lost",
             what,
             u_sb.stream.events_seen,
             u_sb.stream.events_kept,
             u_sb.stream.events_lost
             ));
  end
  if (u_sb.stream.errors != 0)
    tb_error($sformatf("%s: %0d stream errors", what, u_sb.stream.errors));
endtask

function automatic string kinds_after(int first, int count);
  string text;
  text = "";
  for (int i = first; i < first + count && i < u_sb.stream.kind_log.size(); i++) begin
    if (i >= 0) text = {text, string'(u_sb.stream.kind_log[i])};
  end
  return text;
endfunction

// STREAM
// Ready high, then random backpressure at falling rates, then a long stall.
task automatic stream_backpressure();
  logic            [31:0] config_value;
  logic            [31:0] irq_status;
  logic            [31:0] drops;
  longint unsigned        events_before;
  int                     pct           [4];
  tb_start('1);
  u_apb.read(RegConfig, config_value);
  if (config_value !== ref_config(NumCh, NumEng)) begin
    tb_error($sformatf("CONFIG 0x%08h", config_value));
  end
  u_apb.write(RegIrqEnable, 32'h1 << IrqDrop);

  // No drop with ready held high
  sink_ready(100);
  traffic_for('1, 30_000);
  stream_settle("ready high");
  if (u_sb.stream.events_lost != 0 || u_sb.stream.gap_markers != 0) begin
    tb_error("events dropped with ready held high");
  end
  u_apb.read(RegIrqStatus, irq_status);
  if (irq_status[IrqDrop] || irq !== 1'b0) tb_error("drop interrupt with ready held high");

  // Random backpressure, the slowest rates long enough to fill the FIFO several times over
  pct[0] = 60;
  pct[1] = 20;
  pct[2] = 7;
  pct[3] = 2;
  foreach (pct[i]) begin
    sink_ready(pct[i]);
    traffic_for('1, (pct[i] < 5) ? 4 * fill_cycles() : 20_000);
  end
  stream_settle("random backpressure");

  // Sustained stall: tp_o must go on while nothing leaves the stream.
  sink_ready(0);
  events_before = u_sb.events;
  traffic_for('1, 2 * fill_cycles());
  if (u_sb.events - events_before < 2 * fill_cycles() * NumCh / 100) begin
    tb_error($sformatf("only %0d events on tp_o during the stall", u_sb.events - events_before));
  end
  stream_settle("stall");
  tb_info($sformatf(
          "stream: %0d events, %0d logged, %0d lost in %0d gap markers over %0d runs",
          u_sb.stream.events_seen,
          u_sb.stream.events_kept,
          u_sb.stream.events_lost,
          u_sb.stream.gap_markers,
          u_sb.stream.drop_runs
          ));
  if (u_sb.stream.gap_markers < 2 || u_sb.stream.events_lost == 0) begin
    tb_error("backpressure did not drop events");
  end
  u_apb.read(RegIrqStatus, irq_status);
  if (!irq_status[IrqDrop] || irq !== 1'b1) tb_error("no drop interrupt");

  // DROP_EVENTS clears on a write, and ready high drops nothing more.
  u_apb.write(RegDropEvents, 0);
  u_apb.write(RegIrqStatus, 32'h1 << IrqDrop);
  sink_ready(100);
  traffic_for('1, 5000);
  drain(2000);
  u_apb.read(RegDropEvents, drops);
  if (drops != 0) tb_error($sformatf("DROP_EVENTS %0d after clear with ready high", drops));
endtask

// STREAM_REBASE
task automatic stage_offset(ts_t offset);
  u_apb.write(RegOffsetFrac, 32'(offset[23:0]));
  u_apb.write(RegOffsetLo, offset[55:24]);
  u_apb.write(RegOffsetHi, 32'(offset[71:56]));
endtask

task automatic stage_count(cyc_t count);
  u_apb.write(RegCntLoadLo, count[31:0]);
  u_apb.write(RegCntLoadHi, 32'(count[47:32]));
endtask

task automatic check_offset(ts_t offset);
  logic [31:0] data;
  u_apb.read(RegActOffsetFrac, data);
  if (data !== 32'(offset[23:0])) tb_error($sformatf("ACT_OFFSET_FRAC 0x%08h", data));
  u_apb.read(RegActOffsetLo, data);
  if (data !== offset[55:24]) tb_error($sformatf("ACT_OFFSET_LO 0x%08h", data));
  u_apb.read(RegActOffsetHi, data);
  if (data !== 32'(offset[71:56])) tb_error($sformatf("ACT_OFFSET_HI 0x%08h", data));
endtask

// Waits for STATUS.REBASE_BUSY to clear.
task automatic wait_rebase_done(longint budget);
  logic   [31:0] status;
  longint        stop;
  stop = cyc + budget;
  do begin
    u_apb.read(RegStatus, status);
  end while (status[StatusRebaseBusy] && cyc < stop);
  if (status[StatusRebaseBusy]) tb_error("REBASE_BUSY stuck");
endtask

task automatic stream_rebase();
  ts_t          offset;
  cyc_t         count;
  logic  [31:0] status;
  int           at;
  string        around;
  tb_start('1);
  sink_ready(50);

  // Offset alone, counter alone and both, under traffic
  for (int kind = 1; kind <= 3; kind++) begin
    fork
      traffic_for('1, 6000);
      begin
        wait_cycles(1000 + int'($urandom % 1000));
        offset = {16'($urandom), $urandom, 24'($urandom)};
        count  = (kind == 2) ? 48'hFFFF_FFFF_F000 : {16'($urandom), $urandom};
        stage_offset(offset);
        stage_count(count);
        u_apb.write(RegRebase, 32'(kind));
        u_apb.write(RegRebase, 32'(kind), 4'hF, 1'b1);
        wait_rebase_done(4000);
        if (kind != 2) check_offset(offset);
      end
    join
  end
  stream_settle("rebase under traffic");
  if (u_sb.stream.rebase_markers != 3) begin
    tb_error($sformatf("%0d rebase markers, expected 3", u_sb.stream.rebase_markers));
  end

  // Rebase with the FIFO full: gap markers on both sides of the rebase marker.
  sink_ready(0);
  traffic_for('1, fill_cycles());
  offset = {16'($urandom), $urandom, 24'($urandom)};
  stage_offset(offset);
  u_apb.write(RegRebase, 32'h1);
  traffic_for('1, 3000);
  u_apb.read(RegStatus, status);
  if (!status[StatusRebaseBusy]) tb_error("REBASE_BUSY clear while the marker waits");
  u_apb.write(RegRebase, 32'h1, 4'hF, 1'b1);
  stream_settle("rebase with the FIFO full");
  wait_rebase_done(100);
  check_offset(offset);
  if (u_sb.stream.rebase_markers != 4) begin
    tb_error($sformatf("%0d rebase markers, expected 4", u_sb.stream.rebase_markers));
  end
  at = -1;
  foreach (u_sb.stream.kind_log[i]) if (u_sb.stream.kind_log[i] == byte'("r")) at = i;
  around = kinds_after(at - 1, 3);
  if (around != "grg") tb_error($sformatf("records around the last rebase are \"%s\"", around));
endtask

// DISPATCH
task automatic run_stream_test(input string name, inout bit found);
  case (name)
    "stream": stream_backpressure();
    "stream_rebase": stream_rebase();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHEXPAND */
