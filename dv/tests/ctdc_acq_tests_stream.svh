/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// TRAFFIC
// Places triggers of the engine-record model (or of the TDC model on channel ch) on random
// samples of the words from first on, spaced by space_min to space_max words, each lag cycles
// after its word plus a random spread, end_cycle count triggers are placed. Returns the last word
// used.
function automatic longint unsigned place_triggers(longint unsigned first, int unsigned count,
                                                   int unsigned space_min,
                                                   int unsigned space_max, int lag,
                                                   int unsigned spread, bit tdc = 1'b0,
                                                   int unsigned ch = 0);
  longint unsigned word;
  longint          pc;
  int              this_lag;
  word = first;
  for (int i = 0; i < int'(count); i++) begin
    word += space_min + $urandom % (space_max - space_min + 1);
    this_lag = lag;
    if (spread != 0) this_lag += int'($urandom % (2 * spread + 1)) - int'(spread);
    pc = present_cycle(word) + this_lag;
    if (pc <= cyc + 2) continue;
    if (tdc) begin
      for (int other = 0; other < int'($urandom % NumTdc); other++) tdc_other(pc, (ch + 1) % 8);
      void'(tdc_at(sample_of(word, $urandom % 32), this_lag, ch, 8'($urandom),
                   ($urandom % 12 == 0)));
    end else if (!u_trig.busy_at(pc)) begin
      void'(trig_at(sample_of(word, $urandom % 32), this_lag));
    end
  end
  return word;
endfunction

// Random RD_MASK writes and status reads for a number of cycles, one transfer after another.
task automatic mask_churn(int unsigned cycles, bit allow_zero = 1'b1);
  longint end_cycle;
  logic [31:0] mask;
  end_cycle = cyc + cycles;
  while (cyc < end_cycle) begin
    case ($urandom % 4)
      0: reg_access(1'b0, AddrStatus);
      1: reg_access(1'b0, AddrCounters + 4 * ($urandom % NumCnt));
      default: begin
        mask = $urandom % (1 << NumCh);
        if (!allow_zero && mask == 0) mask = 1;
        reg_access(1'b1, AddrRdMask, mask);
      end
    endcase
  end
endtask

task automatic print_figures(string what);
  tb_info($sformatf("readout %s: %s", what, u_sb.stats_text()));
endtask

// STREAM
// Random and long-held TREADY, RD_MASK written back to back while packets start, a full memory
// behind a stalled port, and the idle cycles of the readout with TREADY high while acquisition
// runs and while it is stopped.
task automatic stream_test();
  longint unsigned word;
  int unsigned     rec;
  longint unsigned full_before;
  start_run(random_base());
  use_engine = 1'b0;
  rec = 32 * (4 + $urandom % 5);
  set_layout(5, 32 + $urandom % 64, rec, 0, BfmDelay);
  ctrl(1'b1, 1'b1);
  wait_cycles(60);

  // Random TREADY with RD_MASK writes back to back
  set_ready(50);
  word = next_word() + 30;
  for (int chunk = 0; chunk < 6; chunk++) begin
    word = place_triggers(word, 12, 14, 40, BfmLag, 0);
    mask_churn(400);
  end
  tb_info($sformatf("random TREADY: %0d packets", u_sb.records));

  // Long stalls: TREADY held low for 3,000 cycles fills every segment, then random stalls
  full_before = u_sb.model.outcome_count[OutFull];
  set_ready(100);
  u_axis.hold_low(3000);
  word = next_word() + 30;
  for (int chunk = 0; chunk < 8; chunk++) begin
    word = place_triggers(word, 10, 14, 30, BfmLag, 0);
    mask_churn(350, 1'b0);
  end
  if (u_sb.model.outcome_count[OutFull] == full_before) tb_error("memory never full behind the stall");
  u_axis.stall_pct = 3;
  u_axis.stall_max = 60;
  word = next_word() + 30;
  for (int chunk = 0; chunk < 4; chunk++) begin
    word = place_triggers(word, 10, 14, 30, BfmLag, 0);
    mask_churn(300);
  end
  u_axis.stall_pct = 0;
  wait_cycles(200);
  drain();

  // TREADY high, acquisition running, with odd and even gaps and jumps in the words
  set_ready(100);
  reg_write(AddrRdMask, 32'((1 << NumCh) - 1));
  u_sb.stats_clear();
  word = next_word() + 30;
  for (int chunk = 0; chunk < 6; chunk++) begin
    word = place_triggers(word, 12, 10, 24, BfmLag, 0);
    if (chunk >= 3) begin
      for (int g = 0; g < 6; g++) adc_gap(word - 10 * g - 3, 1 + $urandom % 3);
    end
    wait_cycles(350);
  end
  wait_cycles(100);
  drain();
  print_figures("with acquisition running");
  if (u_sb.stat_packets < 20) tb_error($sformatf("%0d packets with TREADY high", u_sb.stat_packets));

  // TREADY high, acquisition stopped: the memory fills with RD_ENABLE clear, then is read out
  ctrl(1'b0, 1'b1);
  drain();
  ctrl(1'b1, 1'b0);
  wait_cycles(60);
  word = place_triggers(next_word() + 30, 24, 14, 20, BfmLag, 0);
  while (present_cycle(word) + BfmLag + 30 > cyc) @(posedge clk);
  ctrl(1'b0, 1'b0);
  read_status();
  u_sb.stats_clear();
  ctrl(1'b0, 1'b1);
  drain();
  print_figures("with acquisition stopped");
  if (u_sb.stat_packets < 8) tb_error($sformatf("%0d packets read with acquisition stopped",
                                                u_sb.stat_packets));

  // Header-only packets
  reg_write(AddrRdMask, 32'h0);
  ctrl(1'b1, 1'b1);
  wait_cycles(60);
  word = place_triggers(next_word() + 30, 6, 14, 20, BfmLag, 0);
  while (present_cycle(word) + BfmLag + 30 > cyc) @(posedge clk);
  ctrl(1'b0, 1'b1);
  drain();
  read_counters();
  min_records = 60;
endtask

task automatic run_stream_test(input string name, inout bit found);
  case (name)
    "acq_stream": stream_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
