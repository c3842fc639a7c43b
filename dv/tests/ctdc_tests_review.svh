// Test arithmetic mixes 32- and 64-bit counts, which widen with zero extension on purpose.
// Tests read whole registers and check the fields they need.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

// ACCURACY BOUND
// The M = 22 targets hold a calibration spread of T_ref / (2 sqrt(2^M)). A single table is one
// draw of that spread, so at lower M the bound takes the spread at 2.2 times its nominal value
// (the 99.9% point of the rms deviation of an empirical distribution) and the peak at 4 times.
function automatic real spread_fs(int unsigned m);
  return real'(TRefFs) / (2.0 * $sqrt(real'(64'd1 << m)));
endfunction

function automatic real rms_bound_fs(int unsigned m);
  real quantization2;
  quantization2 = 1600.0 * 1600.0 - spread_fs(MMax) * spread_fs(MMax);
  return $sqrt(quantization2 + (2.2 * spread_fs(m)) * (2.2 * spread_fs(m)));
endfunction

function automatic real peak_bound_fs(int unsigned m);
  return 5000.0 + 4.0 * spread_fs(m);
endfunction

// Triggers one channel and checks the timing errors against a bound.
task automatic accuracy_run(int c, longint unsigned events, real rms_max, real peak_max,
                            string what);
  real rms;
  real peak;
  u_sb.stats_reset();
  u_apb.write(RegTrigEn, 32'h1 << c);
  trigger_traffic(NumCh'(1) << c, events, longint'(events) * 200);
  u_apb.write(RegTrigEn, 0);
  drain(2000);
  rms  = u_sb.err_rms_fs();
  peak = u_sb.err_peak_fs;
  tb_info($sformatf(
          "%s: %0d timed events, rms %.1f fs (bound %.1f), peak %.1f fs (bound %.1f)",
          what,
          u_sb.err_count,
          rms,
          rms_max,
          peak,
          peak_max
          ));
  if (u_sb.err_count < events)
    tb_error($sformatf("%s: only %0d timed events", what, u_sb.err_count));
  if (rms > rms_max) tb_error($sformatf("%s: rms error %.1f fs above %.1f fs", what, rms, rms_max));
  if (peak > peak_max) begin
    tb_error($sformatf("%s: peak error %.1f fs above %.1f fs", what, peak, peak_max));
  end
endtask

// Swaps the channel's Ready shadow in and hands its gain to the scoreboard and drift follower.
task automatic swap_and_follow(int c, longint unsigned vref, string what);
  longint gain;
  gain = window_gain(c, vref);
  u_sb.gain_allow(c, 32'(gain));
  u_apb.write(RegSwap, 32'h1 << c);
  wait_cycles(4);
  check_gain(c, gain, what);
  u_sb.gain_set(c, 32'(gain));
  drift_model[c].swap(vref, 64'(gain));
  drift_follow_en = 1'b1;
  fork
    drift_follow();
  join_none
endtask

// DRIFT_RAMP
// Rings ramp by a given amount in steps of 64 cycles, then hold.
task automatic ramp_rings(int c, int ppm_end, longint cycles);
  longint start;
  longint ppm;
  start = cyc;
  while (cyc - start < cycles) begin
    wait_cycles(64);
    ppm = longint'(ppm_end) * (cyc - start) / cycles;
    if (ppm > longint'(ppm_end)) ppm = longint'(ppm_end);
    u_macro.scale_periods(c, int'(ppm));
  end
  u_macro.scale_periods(c, ppm_end);
endtask

// Reference range from the hits the macro delivered, each counted 0 to CalNearMax cycles after
// it was presented, with V of every window from the monitor counts.
function automatic bit delivered_vref(int c, int unsigned m, output longint low,
                                      output longint high);
  longint unsigned sum;
  longint unsigned counted;
  longint unsigned window;
  longint          value;
  low  = -1;
  high = -1;
  for (int d = 0; d <= CalNearMax; d++) begin
    sum = 0;
    counted = 0;
    foreach (u_macro.cal_log[c][i]) begin
      if (u_macro.cal_log[c][i].ovf) continue;
      if (counted == (64'd1 << m)) break;
      window = 64'(u_macro.cal_log[c][i].cycle + d) / WindowLen;
      if (window >= mon_v[c].size() || mon_v[c][window] < 0) return 1'b0;
      sum += 64'(mon_v[c][window]);
      counted++;
    end
    if (counted != (64'd1 << m)) return 1'b0;
    value = longint'(sum >> m);
    if (low < 0 || value < low) low = value;
    if (value > high) high = value;
  end
  return 1'b1;
endfunction

task automatic drift_ramp();
  int unsigned            m;
  int                     ramp_ppm;
  logic            [31:0] status;
  cal_table               seen;
  longint                 low;
  longint                 high;
  longint                 v_final;
  longint unsigned        events;
  if (!$value$plusargs("CAL_M=%d", m)) m = 17;
  if (!$value$plusargs("EVENTS=%d", events)) events = 5000;
  ramp_ppm = 2000;
  tb_start('0);
  watch_reset();
  drift_reset();
  u_apb.write(RegCtrl, 32'h1);
  cal_config(m, 6, 400, 720);
  u_macro.cal_log_en = 1'b1;
  u_macro.cal_log[0].delete();
  cal_run(1);

  // Ramp over the collection, which takes one hit per cycle once cal_arm_o is high.
  while (cal_arm[0] !== 1'b1) @(posedge clk);
  ramp_rings(0, ramp_ppm, 64'd1 << m);
  wait_cal_state(0, CalReady, cal_cycles(m));
  u_apb.write(RegCalEn, 0);
  u_macro.cal_rate[0] = 0;
  check_bank(0, 1'b1, "drift_ramp", seen);

  // V_ref against the hits the macro delivered, and against V once the rings hold
  wait_gain_settled();
  v_final = drift_v(64'(mon_seen[0].start), 64'(mon_seen[0].stop));
  if (!delivered_vref(0, m, low, high)) begin
    tb_error("drift_ramp: hits or windows of the collection missing");
  end else if (longint'(seen.vref) < low || longint'(seen.vref) > high) begin
    tb_error(
        $sformatf(
        "drift_ramp: V_ref %0d outside %0d to %0d from the delivered hits", seen.vref, low, high));
  end
  tb_info($sformatf(
          "drift_ramp: V_ref %0d, delivered-hit mean %0d to %0d, final V %0d",
          seen.vref,
          low,
          high,
          v_final
          ));
  if ((v_final - longint'(seen.vref)) * 2000 < v_final) begin
    tb_error($sformatf(
             "drift_ramp: final V %0d within 0.05%% of V_ref %0d, the ramp is not seen",
             v_final,
             seen.vref
             ));
  end
  ch_status(0, status);
  if (!status[StGainReady] || st_state(status) != 32'(CalReady)) begin
    tb_error($sformatf("drift_ramp: table not ready: 0x%08h", status));
  end

  // Triggers after the swap with the rings held at the final periods
  swap_and_follow(0, 64'(seen.vref), "drift_ramp swap");
  // At M = 17 the table's sampling spread dominates the error and varies from seed to seed.
  // The hits of seed 19 give a cumulative histogram up to 9 ps off the true one in mid-range,
  // about a 1-in-200 draw, so this seed measures about 5.4 ps rms with or without the ramp.
  accuracy_run(0, events, rms_bound_fs(m), peak_bound_fs(m), $sformatf("drift_ramp M = %0d", m));
  drift_follow_en = 1'b0;
  disable fork;
endtask

// CAL_HOLDOFF
// Cycles from each fall of trig_arm_o to the next rise of cal_arm_o on channel 0.
longint holdoff_fall = -1;
longint holdoff_rises = 0;
longint holdoff_gap_max = 0;
bit holdoff_watch = 1'b0;
logic holdoff_trig_last = 1'b0;
logic holdoff_cal_last = 1'b0;

always @(negedge clk) begin
  if (holdoff_watch && cyc >= 0) begin
    if (holdoff_trig_last && !trig_arm[0]) holdoff_fall = cyc;
    if (!holdoff_cal_last && cal_arm[0]) begin
      holdoff_rises++;
      if (holdoff_fall >= 0 && cyc - holdoff_fall > holdoff_gap_max) begin
        holdoff_gap_max = cyc - holdoff_fall;
      end
    end
  end
  holdoff_trig_last = trig_arm[0];
  holdoff_cal_last  = cal_arm[0];
end

task automatic cal_holdoff();
  int              age;
  logic     [31:0] status;
  logic     [31:0] irq_status;
  cal_table        seen;
  longint          budget;
  age = 12;
  tb_start(1);
  watch_reset();
  u_macro.age_min = age;
  u_macro.age_max = age;
  u_apb.write(RegCtrl, 32'h0);
  u_apb.write(RegIrqEnable, 32'h1 << IrqStarved);
  u_apb.write(RegCalTimeout, 3);
  cal_config(16, 6, 400, 720);

  // Holdoff 80 cycles past the age: hits come only if cal_arm_o rises right after the fall.
  u_apb.write(RegHoldoff, age + 80);
  holdoff_watch = 1'b1;
  budget = 1_200_000;
  cal_run(1);
  fork
    traffic_for(1, budget);
    wait_collections(0, 1, budget);
  join_any
  disable fork;
  u_apb.write(RegCalEn, 0);
  tb_info($sformatf(
          "cal_holdoff: %0d cal_arm rises, at most %0d cycles after a trig_arm fall",
          holdoff_rises,
          holdoff_gap_max
          ));
  drain(2000);
  wait_cal_state(0, CalReady, 4 * WindowLen);
  ch_status(0, status);
  if (status[StStarved] || !status[StShadowValid]) begin
    tb_error($sformatf("holdoff = age + 80: status 0x%08h", status));
  end
  check_bank(0, 1'b1, "holdoff = age + 80", seen);
  u_apb.write(RegSwap, 1);
  wait_cycles(4);
  wait_version(0, 1, 256);

  // Holdoff 60 cycles past the age: never armed for calibration, so the watchdog aborts.
  watch_reset();
  cal_config(16, 6, 400, 720);
  holdoff_rises = 0;
  u_apb.write(RegHoldoff, age + 60);
  u_apb.write(RegIrqStatus, 32'h1FF);
  u_apb.write(RegCalEn, 1);
  traffic_for(1, 12 * WindowLen);
  u_apb.write(RegCalEn, 0);
  drain(2000);
  ch_status(0, status);
  u_apb.read(RegIrqStatus, irq_status);
  if (!status[StStarved] || !irq_status[IrqStarved] || irq !== 1'b1) begin
    tb_error($sformatf("holdoff = age + 60: status 0x%08h, IRQ_STATUS 0x%03h", status, irq_status));
  end
  if (holdoff_rises != 0)
    tb_error($sformatf("holdoff = age + 60: %0d cal_arm rises", holdoff_rises));
  if (st_version(status) != 1) tb_error("holdoff = age + 60: version changed");
  holdoff_watch = 1'b0;
endtask

// RESTORE_REF
// A calibration saved through the window is restored after reset with rings 2% slower.
task automatic restore_ref();
  int unsigned            m;
  longint unsigned        events;
  logic            [31:0] status;
  cal_table               saved;
  cal_table               seen;
  string                  diff;
  longint                 gain;
  if (!$value$plusargs("CAL_M=%d", m)) m = MMax;
  if (!$value$plusargs("EVENTS=%d", events)) events = 10_000;
  tb_start('0);
  watch_reset();
  drift_reset();
  u_apb.write(RegCtrl, 32'h1);
  cal_config(m, 6, 400, 720);
  cal_run(1);
  wait_cal_state(0, CalReady, 2 * cal_cycles(m));
  u_apb.write(RegCalEn, 0);
  u_macro.cal_rate[0] = 0;
  check_bank(0, 1'b1, "restore_ref saved", saved);
  if (saved.vref == 0) tb_error("restore_ref: calibrated table has no reference");

  // Reset, slower rings, and the table back into the shadow with its reference
  tb_reset();
  wait_init();
  watch_reset();
  drift_reset();
  u_macro.scale_periods(0, 20_000);
  u_apb.write(RegCtrl, 32'h1);
  lut_write_bank(0, 1'b1, saved);
  u_apb.write(RegShadowLoaded, 1);
  wait_load_checked(0);
  ch_status(0, status);
  if (!status[StShadowValid] || status[StGainReady]) begin
    tb_error($sformatf("restore_ref: restored table must wait for its gain: 0x%08h", status));
  end
  u_apb.write(RegSwap, 1, 4'hF, 1'b1);
  wait_gain_settled();
  ch_status(0, status);
  if (!status[StGainReady]) tb_error($sformatf("restore_ref: no gain: 0x%08h", status));
  sb_load(0, 1, saved);
  gain = window_gain(0, 64'(saved.vref));
  tb_info($sformatf("restore_ref: V_ref %0d, gain 0x%06h", saved.vref, gain));
  if (gain < longint'(CalGainOne) * 1015 / 1000 || gain > longint'(CalGainOne) * 1025 / 1000) begin
    tb_error($sformatf("restore_ref: gain 0x%06h is not near 1.02", gain));
  end
  swap_and_follow(0, 64'(saved.vref), "restore_ref swap");
  ch_status(0, status);
  if (st_version(status) != 1 || !status[StActiveBank] || status[StNoRef]) begin
    tb_error($sformatf("restore_ref: after swap 0x%08h", status));
  end
  lut_read_bank(0, 1'b1, seen);
  diff = seen.compare(saved, 1'b1);
  if (diff != "") tb_error({"restore_ref: active bank ", diff});

  accuracy_run(0, events, 2000.0, peak_bound_fs(m), "restore_ref at +2%");
  drift_follow_en = 1'b0;
  disable fork;
endtask

// SWAP_GUARD
task automatic swap_refused(int c, string what);
  logic [31:0] status_old;
  logic [31:0] status_new;
  ch_status(c, status_old);
  u_apb.write(RegSwap, 32'h1 << c, 4'hF, 1'b1);
  wait_cycles(4);
  ch_status(c, status_new);
  if (st_version(
          status_new
      ) != st_version(
          status_old
      ) || status_new[StActiveBank] != status_old[StActiveBank]) begin
    tb_error($sformatf("%s: refused SWAP changed 0x%08h to 0x%08h", what, status_old, status_new));
  end
endtask

task automatic swap_guard();
  logic   [31:0] status;
  longint        stop;
  tb_start('0);
  watch_reset();
  u_apb.write(RegCtrl, 32'h0);
  cal_config(16, 6, 400, 720);

  // Bank 1 never written since reset
  u_apb.write(RegSwap, 32'((NumCh)'('1)), 4'hF, 1'b1);
  for (int c = 0; c < NumCh; c++)
    swap_refused(c, $sformatf("bank 1 of channel %0d after reset", c));

  // During a scan
  cal_run(1);
  wait_cal_state(0, CalCollect, 8 * WindowLen);
  stop = cyc + 2 * cal_cycles(16);
  do ch_status(0, status); while (st_state(status) == 32'(CalCollect) && cyc < stop);
  if (st_state(status) != 32'(CalScan)) begin
    tb_error($sformatf("swap_guard: scan not seen, status 0x%08h", status));
  end
  swap_refused(0, "during a scan");

  // A Ready table whose shadow is written through the window
  wait_cal_state(0, CalReady, 4 * WindowLen);
  u_apb.write(RegCalEn, 0);
  u_macro.cal_rate[0] = 0;
  ch_status(0, status);
  if (!status[StShadowValid] || !status[StGainReady]) begin
    tb_error($sformatf("swap_guard: Ready with status 0x%08h", status));
  end
  u_apb.write(RegLutSel, 32'h100);
  u_apb.write(RegLutIndex, 700);
  u_apb.write(RegLutData, cal_last_table[0].word[700]);
  ch_status(0, status);
  if (st_state(status) != 32'(CalIdle) || status[StShadowValid] || status[StGainReady]) begin
    tb_error($sformatf("swap_guard: shadow write left status 0x%08h", status));
  end
  swap_refused(0, "after a shadow write");

  // A failed table
  watch_reset();
  cal_config(16, 6, 400, 720);
  u_apb.write(RegCalEn, 1);
  stuck_source(0, 1, 834, 200_000);
  u_apb.write(RegCalEn, 0);
  wait_cal_state(0, CalIdle, 8 * WindowLen);
  ch_status(0, status);
  if (!status[StFailSat] || status[StShadowValid]) begin
    tb_error($sformatf("swap_guard: stuck code gave status 0x%08h", status));
  end
  swap_refused(0, "failed table");

  // A passing table still swaps after all of this.
  watch_reset();
  cal_config(16, 6, 400, 720);
  u_apb.write(reg_ch_status(0), 32'hF << StStarved);
  cal_run(1);
  wait_cal_state(0, CalReady, 2 * cal_cycles(16));
  u_apb.write(RegCalEn, 0);
  u_macro.cal_rate[0] = 0;
  u_apb.write(RegSwap, 1);
  wait_version(0, 1, 256);
endtask

// SWAP DURING A DIVISION
// Swaps channel 0 at a sweep of delays after the monitor counts arrive, so that some swaps land
// while that channel's gain is being divided. The references alternate between V/2 and V/3, so a
// gain computed against the table that was active before the swap is far from either value the
// swap may load (the pending gain of the previous or of the current window).
task automatic drift_swap_div();
  cal_table        loaded;
  logic     [31:0] status;
  logic     [31:0] data;
  longint          v;
  longint          seen;
  mon_count_t      counts_prev;
  longint          gain_before;
  longint          gain_now;
  tb_start('0);
  watch_reset();
  u_apb.write(RegCtrl, 32'h1);
  wait_gain_settled();
  v = drift_v(64'(mon_seen[0].start), 64'(mon_seen[0].stop));
  loaded = new();
  loaded.set_nominal();
  for (int round = 0; round < 16; round++) begin
    loaded.vref = 32'((round % 2 == 0) ? v / 2 : v / 3);
    ch_status(0, status);
    lut_write_bank(0, !status[StActiveBank], loaded);
    sb_load(0, round + 1, loaded);
    u_apb.write(RegShadowLoaded, 1);
    wait_gain_settled();
    wait_gain_settled();
    ch_status(0, status);
    if (!status[StGainReady]) tb_error($sformatf("round %0d: table not ready: 0x%08h", round, status));

    counts_prev = mon_seen[0];
    seen = mon_seen_cycle;
    while (mon_seen_cycle == seen) @(posedge clk);
    wait_cycles(round * 25);
    gain_before = drift_gain(drift_v(64'(counts_prev.start), 64'(counts_prev.stop)), 64'(loaded.vref));
    gain_now = window_gain(0, 64'(loaded.vref));
    u_apb.write(RegSwap, 1);
    for (int check = 0; check < 2; check++) begin
      wait_cycles(check == 0 ? 4 : GainSettle);
      u_apb.read(reg_ch_gain(0), data);
      if (longint'(data) != gain_before && longint'(data) != gain_now) begin
        tb_error($sformatf("round %0d, swap %0d cycles after the counts: CH_GAIN 0x%06h, expected 0x%06h or 0x%06h",
                           round, round * 25, data, gain_before, gain_now));
      end
    end
  end
endtask

// DISPATCH
task automatic run_review_test(input string name, inout bit found);
  case (name)
    "drift_ramp": drift_ramp();
    "cal_holdoff": cal_holdoff();
    "restore_ref": restore_ref();
    "swap_guard": swap_guard();
    "drift_swap_div": drift_swap_div();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHEXPAND */
