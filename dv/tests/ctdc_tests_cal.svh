// Test arithmetic mixes 32- and 64-bit counts, which widen with zero extension on purpose.
// Tests read whole registers and check the fields they need.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

// CH_STATUS FIELDS
localparam int unsigned StVersion = 0;
localparam int unsigned StActiveBank = 8;
localparam int unsigned StCalState = 9;
localparam int unsigned StShadowValid = 12;
localparam int unsigned StGainReady = 13;
localparam int unsigned StNoRef = 14;
localparam int unsigned StStarved = 15;
localparam int unsigned StFailSat = 16;
localparam int unsigned StFailSpan = 17;
localparam int unsigned StFailTotal = 18;
localparam int unsigned StDriftFault = 19;
localparam int unsigned CalRateFull = 65536;  // calibration source hit every cycle
localparam int unsigned GainSettle = 1000;  // cycles from mon_valid_i to the gain update

// CALIBRATION WATCH
// Every rise of cal_arm_o opens a collection of that channel unless one is open, and the
// channel's non-overflow calibration results fill it the way the engine must count them.
cal_collection cal_open[NumCh];
cal_collection cal_last[NumCh];
cal_table cal_last_table[NumCh];
int unsigned cal_done_count[NumCh];
int unsigned cal_pass_count[NumCh];
int unsigned cal_next_ver[NumCh];  // version the next passing table will carry
int unsigned cal_m_set;
int unsigned cal_shift_set;
int unsigned cal_span_min_set;
int unsigned cal_span_max_set;
bit cal_keep_codes;
bit cal_sb_load;  // hand each passing table to the scoreboard
logic [NumCh-1:0] cal_arm_last;
longint mon_v[NumCh][$];  // V of window j at index j, -1 on a fault
mon_count_t mon_seen[NumCh];
longint mon_seen_cycle;
longint unsigned mon_windows;
int unsigned span_lo[NumCh];  // active span, to count codes outside it
int unsigned span_hi[NumCh];
longint unsigned trig_outside[NumCh];
int unsigned tp_last_ver[NumCh];  // version of the channel's last tp_o event
bit watch_en = 1'b0;

function automatic void watch_reset();
  for (int c = 0; c < NumCh; c++) begin
    cal_open[c] = null;
    cal_last[c] = null;
    cal_last_table[c] = null;
    cal_done_count[c] = 0;
    cal_pass_count[c] = 0;
    cal_next_ver[c] = 1;
    mon_v[c].delete();
    mon_seen[c] = '0;
    span_lo[c] = NomKLo;
    span_hi[c] = NomKHi;
    trig_outside[c] = 0;
    tp_last_ver[c] = 0;
  end
  cal_m_set = MMax;
  cal_shift_set = 6;
  cal_span_min_set = 400;
  cal_span_max_set = 720;
  cal_keep_codes = 1'b0;
  cal_sb_load = 1'b1;
  cal_arm_last = '0;
  mon_seen_cycle = -1;
  mon_windows = 0;
  watch_en = 1'b1;
endfunction

// Hands a table to the scoreboard as one version of a channel.
function automatic void sb_load(int c, int unsigned version, cal_table source);
  lut_words_t words;
  words = source.word;
  u_sb.load_table(c, int'(version % 256), words, source.edges());
endfunction

function automatic void cal_finish(int c);
  cal_table result;
  result = cal_open[c].build();
  cal_last[c] = cal_open[c];
  cal_last_table[c] = result;
  cal_open[c] = null;
  cal_done_count[c]++;
  if (!result.nondecreasing()) tb_error($sformatf("model table of channel %0d steps back", c));
  if (result.pass) begin
    cal_pass_count[c]++;
    if (cal_sb_load) begin
      sb_load(c, cal_next_ver[c], result);
      cal_next_ver[c]++;
    end
  end
endfunction

function automatic void watch_cycle();
  longint     now;
  longint     window;
  macro_res_t res;
  now = cyc;  // the negative edge sees the count of the running cycle

  if (mon_strobe !== ((now % WindowLen) == WindowLen - 1)) begin
    tb_error($sformatf("mon_strobe_o is %b in cycle %0d", mon_strobe, now));
  end

  if (mon_valid === 1'b1) begin
    window = (now - WindowLen) / WindowLen;
    for (int c = 0; c < NumCh; c++) begin
      mon_seen[c] = mon_count[c];
      while (mon_v[c].size() < window) mon_v[c].push_back(-1);
      mon_v[c].push_back(drift_v(64'(mon_seen[c].start), 64'(mon_seen[c].stop)));
    end
    mon_seen_cycle = now;
    mon_windows++;
  end

  for (int c = 0; c < NumCh; c++) begin
    if (tp[c].valid === 1'b1 && int'(tp[c].ch) < NumCh) begin
      tp_last_ver[int'(tp[c].ch)] = 32'(tp[c].ver);
    end
    if (cal_arm[c] && !cal_arm_last[c] && cal_open[c] == null) begin
      cal_open[c] =
          new(cal_m_set, cal_shift_set, cal_span_min_set, cal_span_max_set, cal_keep_codes);
    end
    cal_arm_last[c] = cal_arm[c];
    res = macro_res[c];
    if (res.valid && !res.cal && !res.ovf && (res.code < span_lo[c] || res.code > span_hi[c])) begin
      trig_outside[c]++;
    end
    if (res.valid && res.cal && !res.ovf && cal_open[c] != null) begin
      void'(cal_open[c].add_hit(32'(res.code), 64'(now)));
      if (cal_open[c].done) cal_finish(c);
    end
  end
endfunction

always @(negedge clk) begin
  if (watch_en && cyc >= 0) watch_cycle();
end

// REGISTER HELPERS
task automatic cal_config(int unsigned m, int unsigned shift, int unsigned span_min,
                          int unsigned span_max);
  u_apb.write(RegCalM, m);
  u_apb.write(RegBinShift, shift);
  u_apb.write(RegSpanMin, span_min);
  u_apb.write(RegSpanMax, span_max);
  cal_m_set = m;
  cal_shift_set = shift;
  cal_span_min_set = span_min;
  cal_span_max_set = span_max;
endtask

task automatic ch_status(int c, output logic [31:0] status);
  u_apb.read(reg_ch_status(c), status);
endtask

// A table loaded through the window becomes valid only when its check ends.
task automatic wait_load_checked(int c);
  logic   [31:0] status;
  longint        start;
  start = cyc;
  do begin
    ch_status(c, status);
    if (cyc > start + longint'(LoadCheckLimit) + 64) begin
      tb_error($sformatf("channel %0d: loaded-table check still busy", c));
      return;
    end
  end while (status[ChStatusCheckBusy]);
endtask

function automatic int unsigned st_state(logic [31:0] status);
  return 32'(status[StCalState+:3]);
endfunction

function automatic int unsigned st_version(logic [31:0] status);
  return 32'(status[StVersion+:8]);
endfunction

// Polls CH_STATUS until the calibration state matches, within a cycle budget.
task automatic wait_cal_state(int c, cal_state_e state, longint budget);
  logic   [31:0] status;
  longint        stop;
  stop = cyc + budget;
  forever begin
    ch_status(c, status);
    if (st_state(status) == 32'(state)) break;
    if (cyc > stop) begin
      tb_error($sformatf(
               "channel %0d not in calibration state %0d after %0d cycles (0x%08h)",
               c,
               state,
               budget,
               status
               ));
      break;
    end
    wait_cycles(256);
  end
endtask

task automatic wait_version(int c, int unsigned version, longint budget);
  logic   [31:0] status;
  longint        stop;
  stop = cyc + budget;
  forever begin
    ch_status(c, status);
    if (st_version(status) == version % 256) break;
    if (cyc > stop) begin
      tb_error($sformatf(
               "channel %0d version %0d, expected %0d after %0d cycles",
               c,
               st_version(
                   status
               ),
               version,
               budget
               ));
      break;
    end
    wait_cycles(256);
  end
endtask

task automatic wait_collections(int c, int unsigned count, longint budget);
  longint stop;
  stop = cyc + budget;
  while (cal_done_count[c] < count && cyc <= stop) wait_cycles(64);
  if (cal_done_count[c] < count) begin
    tb_error($sformatf(
             "channel %0d finished %0d collections, expected %0d within %0d cycles",
             c,
             cal_done_count[c],
             count,
             budget
             ));
  end
endtask

function automatic longint cal_cycles(int unsigned m);
  return (64'd1 << m) + 16 * WindowLen;
endfunction

// Starts calibration on the given channels with the source at full rate.
task automatic cal_run(logic [NumCh-1:0] mask);
  for (int c = 0; c < NumCh; c++) if (mask[c]) u_macro.cal_rate[c] = CalRateFull;
  u_apb.write(RegCalEn, 32'(mask));
endtask

// LUT WINDOW
task automatic lut_read_bank(int c, bit bank, output cal_table result);
  logic [31:0] data;
  result = new();
  u_apb.write(RegLutSel, (32'(bank) << 8) | 32'(c));
  u_apb.write(RegLutIndex, 0);
  for (int k = 0; k < NumBins; k++) begin
    u_apb.read(RegLutData, data);
    result.word[k] = data;
  end
  u_apb.read(RegEdgeKLo, data);
  result.k_lo = data;
  u_apb.read(RegEdgeKHi, data);
  result.k_hi = data;
  u_apb.read(RegEdgeLLo, data);
  result.l_lo = data;
  u_apb.read(RegEdgeLHi, data);
  result.l_hi = data;
  u_apb.read(RegEdgeStep, data);
  result.step = data;
  result.span = result.k_hi - result.k_lo + 1;
  u_apb.read(RegEdgeVref, data);
  result.vref = data;
endtask

task automatic lut_write_bank(int c, bit bank, cal_table source);
  u_apb.write(RegLutSel, (32'(bank) << 8) | 32'(c));
  u_apb.write(RegLutIndex, 0);
  for (int k = 0; k < NumBins; k++) u_apb.write(RegLutData, source.word[k]);
  u_apb.write(RegEdgeKLo, source.k_lo);
  u_apb.write(RegEdgeKHi, source.k_hi);
  u_apb.write(RegEdgeLLo, source.l_lo);
  u_apb.write(RegEdgeLHi, source.l_hi);
  u_apb.write(RegEdgeStep, source.step);
  u_apb.write(RegEdgeVref, source.vref);
endtask

// Checks a bank read back against the model of the channel's last collection. The model
// allows a small range of references, because the cycle a hit is counted in is not visible;
// the value read must lie in that range and is then taken as the table's own.
task automatic check_bank(int c, bit bank, string what, output cal_table seen);
  cal_table        want;
  string           diff;
  longint          vref_low;
  longint          vref_high;
  longint unsigned total;
  int unsigned     hist      [NumBins];
  lut_read_bank(c, bank, seen);
  want = cal_last_table[c];
  if (want == null) begin
    tb_error($sformatf("%s: no collection of channel %0d was seen", what, c));
    return;
  end
  diff = seen.compare(want, 1'b0);
  if (diff != "") tb_error($sformatf("%s: channel %0d bank %0d: %s", what, c, bank, diff));
  if (!seen.nondecreasing()) tb_error($sformatf("%s: channel %0d table steps back", what, c));

  // Histogram through the window
  if (!cal_hist_from_table(seen.word, cal_last[c].m, hist)) begin
    tb_error($sformatf("%s: channel %0d words are no bin-centre table", what, c));
  end else begin
    total = 0;
    foreach (hist[k]) begin
      total += 64'(hist[k]);
      if (hist[k] != cal_last[c].hist[k]) begin
        tb_error($sformatf(
                 "%s: channel %0d bin %0d holds %0d, expected %0d",
                 what,
                 c,
                 k,
                 hist[k],
                 cal_last[c].hist[k]
                 ));
        break;
      end
    end
    if (total != (64'd1 << cal_last[c].m)) begin
      tb_error($sformatf("%s: channel %0d histogram total %0d", what, c, total));
    end
  end

  if (!cal_last[c].vref_range(mon_v[c], vref_low, vref_high)) begin
    tb_error($sformatf("%s: channel %0d windows of the collection are missing", what, c));
  end else if (longint'(seen.vref) < vref_low || longint'(seen.vref) > vref_high) begin
    tb_error($sformatf(
             "%s: channel %0d V_ref %0d outside %0d to %0d", what, c, seen.vref, vref_low, vref_high
             ));
  end
  want.vref = seen.vref;
endtask

// DRIFT FOLLOW
// Tells the scoreboard the gain each window loads, from the monitor counts and each channel's
// active reference. Old and new gains are both allowed while the update lands.
drift_channel drift_model            [NumCh];
bit           drift_follow_en = 1'b0;

function automatic void drift_reset();
  for (int c = 0; c < NumCh; c++) drift_model[c] = new();
  drift_follow_en = 1'b0;
endfunction

task automatic drift_follow();
  longint seen;
  seen = mon_seen_cycle;
  forever begin
    @(posedge clk);
    if (!drift_follow_en || mon_seen_cycle == seen) continue;
    seen = mon_seen_cycle;
    for (int c = 0; c < NumCh; c++) begin
      drift_model[c].window(64'(mon_seen[c].start), 64'(mon_seen[c].stop));
      u_sb.gain_allow(c, 32'(drift_model[c].gain));
    end
    fork
      begin
        wait_cycles(GainSettle);
        if (drift_follow_en) begin
          for (int c = 0; c < NumCh; c++) u_sb.gain_set(c, 32'(drift_model[c].gain));
        end
      end
    join_none
  end
endtask

function automatic longint window_gain(int c, longint unsigned vref);
  return drift_gain(drift_v(64'(mon_seen[c].start), 64'(mon_seen[c].stop)), vref);
endfunction

task automatic check_gain(int c, longint expected, string what);
  logic [31:0] data;
  u_apb.read(reg_ch_gain(c), data);
  if (longint'(data) != expected) begin
    tb_error($sformatf("%s: CH_GAIN[%0d] = 0x%06h, expected 0x%06h", what, c, data, expected));
  end
endtask

// Returns once the next window's gain update has landed.
task automatic wait_gain_settled();
  longint seen;
  seen = mon_seen_cycle;
  while (mon_seen_cycle == seen) @(posedge clk);
  wait_cycles(GainSettle + 8);
endtask

// TRIGGER TRAFFIC
// Keeps each channel of the mask triggering as fast as its arm allows until the scoreboard
// has checked the given number of events or the budget runs out.
task automatic trigger_traffic(logic [NumCh-1:0] mask, longint unsigned events, longint budget);
  longint          stop;
  longint unsigned start_events;
  stop = cyc + budget;
  start_events = u_sb.events;
  while (u_sb.events - start_events < events && cyc < stop) begin
    @(posedge clk);
    for (int c = 0; c < NumCh; c++) begin
      if (mask[c] && trig_arm[c] && u_macro.trig_q[c].size() == 0) begin
        u_macro.trig(c, cyc + 2, longint'($urandom % 32'(TRefFs)));
      end
    end
  end
  if (u_sb.events - start_events < events) begin
    tb_error(
        $sformatf(
        "%0d events within %0d cycles, expected %0d", u_sb.events - start_events, budget, events));
  end
endtask

// STATISTICS DUMP
string stats_dir;

function automatic void stats_open(string name);
  if (!$value$plusargs("STATS_DIR=%s", stats_dir)) begin
    stats_dir = $sformatf("build/stats/%s_%0d", name, seed);
  end
  void'($system({"mkdir -p ", stats_dir}));
endfunction

function automatic void dump_codes(int c, cal_collection col);
  int fd;
  fd = $fopen($sformatf("%s/cal_%0d.codes", stats_dir, c), "w");
  $fdisplay(fd, "m %0d", col.m);
  foreach (col.code[i]) $fdisplay(fd, "%0d", col.code[i]);
  $fclose(fd);
endfunction

function automatic void dump_lut(int c, cal_table seen);
  int fd;
  fd = $fopen($sformatf("%s/lut_%0d.words", stats_dir, c), "w");
  $fdisplay(fd, "%0d %0d %0d %0d %0d", seen.k_lo, seen.k_hi, seen.l_lo, seen.l_hi, seen.step);
  foreach (seen.word[k]) $fdisplay(fd, "%0d", seen.word[k]);
  $fclose(fd);
  fd = $fopen($sformatf("%s/edges_%0d.fs", stats_dir, c), "w");
  for (int k = 0; k < NumBins; k++) $fdisplay(fd, "%0d", u_macro.edge_fs(c, k));
  $fdisplay(fd, "%0d", 2 * u_macro.edge_fs(c, NumBins - 1) - u_macro.edge_fs(c, NumBins - 2));
  $fclose(fd);
endfunction

// Events from the scoreboard log, with the true time counted from cycle 0.
function automatic void dump_events(real rms, real peak, longint unsigned count);
  int fd;
  fd = $fopen({stats_dir, "/events.txt"}, "w");
  foreach (u_sb.ev_log[i]) begin
    if (!u_sb.ev_log[i].has_truth || u_sb.ev_log[i].ovf) continue;
    $fdisplay(fd, "%0d %0d %018h %0d %.3f", u_sb.ev_log[i].ch, u_sb.ev_log[i].ovf,
              u_sb.ev_log[i].ts, (u_sb.ev_log[i].stop - 2) * TRefFs + u_sb.ev_log[i].phase_fs,
              u_sb.ev_log[i].err_fs);
  end
  $fclose(fd);
  fd = $fopen({stats_dir, "/summary.txt"}, "w");
  $fdisplay(fd, "rms_fs %.3f", rms);
  $fdisplay(fd, "peak_fs %.3f", peak);
  $fdisplay(fd, "events %0d", count);
  $fclose(fd);
endfunction

task automatic run_stats(string args);
  string script;
  int    status;
  if (!$value$plusargs("STATS_SCRIPT=%s", script)) script = "dv/scripts/ctdc_stats.py";
  status = $system({"python3 ", script, " ", stats_dir, " ", args});
  if (status != 0) tb_error($sformatf("%s disagrees or a target is missed (%0d)", script, status));
endtask

// CALIBRATE THE ACCURACY CHANNELS
// M = 22 with the trigger disabled, automatic swap, then the gain follows the windows. One
// channel per engine unless +CH_MASK names the channels (hex).
task automatic cal_engines(output logic [NumCh-1:0] mask);
  cal_table           seen;
  longint             start_cycle;
  longint             stop;
  logic        [31:0] mask_arg;
  int unsigned        count;
  int unsigned        per_engine;
  int unsigned        busiest;
  mask = '0;
  for (int e = 0; e < NumEng; e++) mask[e] = 1'b1;
  if ($value$plusargs("CH_MASK=%h", mask_arg)) mask = mask_arg[NumCh-1:0];
  count   = 0;
  busiest = 0;
  for (int e = 0; e < NumEng; e++) begin
    per_engine = 0;
    for (int c = e; c < NumCh; c += NumEng) if (mask[c]) per_engine++;
    count += per_engine;
    if (per_engine > busiest) busiest = per_engine;
  end
  start_cycle = cyc;
  stop = cyc + longint'(busiest) * cal_cycles(MMax);
  cal_run(mask);
  for (int c = 0; c < NumCh; c++) if (mask[c]) wait_collections(c, 1, stop - cyc);
  u_apb.write(RegCalEn, 0);
  for (int c = 0; c < NumCh; c++) if (mask[c]) wait_version(c, 1, 4 * WindowLen);
  tb_info($sformatf("M = 22 calibration of %0d channels took %0d cycles", count, cyc - start_cycle
          ));
  for (int c = 0; c < NumCh; c++) begin
    if (!mask[c]) continue;
    check_bank(c, 1'b1, "M = 22", seen);
    drift_model[c].swap(64'(seen.vref), 0);
    span_lo[c] = seen.k_lo;
    span_hi[c] = seen.k_hi;
    u_macro.cal_rate[c] = 0;
    if (cal_keep_codes) begin
      dump_codes(c, cal_last[c]);
      dump_lut(c, seen);
    end
  end

  wait_gain_settled();
  for (int c = 0; c < NumCh; c++) begin
    if (!mask[c]) continue;
    drift_model[c].window(64'(mon_seen[c].start), 64'(mon_seen[c].stop));
    check_gain(c, longint'(drift_model[c].gain), "after the M = 22 swap");
    u_sb.gain_set(c, 32'(drift_model[c].gain));
  end
  drift_follow_en = 1'b1;
  fork
    drift_follow();
  join_none
endtask

// CAL_ACCURACY
task automatic cal_accuracy();
  logic   [NumCh-1:0] mask;
  real                rms;
  real                peak;
  longint             start_cycle;
  stats_open("cal_accuracy");
  tb_start('0);
  watch_reset();
  drift_reset();
  cal_keep_codes = 1'b1;
  cal_engines(mask);

  u_sb.stats_reset();
  u_sb.log_en = 1'b1;
  u_apb.write(RegTrigEn, 32'(mask));
  start_cycle = cyc;
  trigger_traffic(mask, 20_000, 2_000_000);
  drain(2000);
  drift_follow_en = 1'b0;
  rms = u_sb.err_rms_fs();
  peak = u_sb.err_peak_fs;
  tb_info($sformatf(
          "cal_accuracy: %0d errors measured in %0d cycles, rms %.1f fs, peak %.1f fs",
          u_sb.err_count,
          cyc - start_cycle,
          rms,
          peak
          ));
  if (u_sb.err_count < 20_000) tb_error($sformatf("only %0d timed events", u_sb.err_count));
  if (rms > 1600.0) tb_error($sformatf("rms error %.1f fs above 1.6 ps", rms));
  if (peak > 5000.0) tb_error($sformatf("peak error %.1f fs above 5 ps", peak));
  dump_events(rms, peak, u_sb.err_count);
  run_stats("--min-events 20000");
  disable fork;
endtask

// CAL_MODEL
// Every channel calibrates at M = 16 with manual swap. Each table is read back from the
// shadow bank while it waits, swapped in, and read back again from the active bank.
task automatic cal_model();
  int unsigned        rounds;
  logic        [31:0] status;
  cal_table           seen;
  bit                 busy;
  longint             stop;
  int unsigned        done;
  logic        [31:0] enabled;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 2;
  tb_start('0);
  watch_reset();
  u_apb.write(RegCtrl, 32'h1);
  cal_config(16, 6, 400, 720);
  enabled = 32'((NumCh)'('1));
  cal_run('1);
  done = 0;
  stop = cyc + longint'(rounds) * ((NumCh + NumEng - 1) / NumEng) * (cal_cycles(16) + 20_000);
  while (done < rounds * NumCh && cyc < stop) begin
    busy = 1'b0;
    for (int c = 0; c < NumCh; c++) begin
      ch_status(c, status);
      if (st_state(status) != 32'(CalReady)) continue;
      busy = 1'b1;
      if (!status[StShadowValid] || !status[StGainReady]) begin
        tb_error($sformatf("channel %0d Ready with status 0x%08h", c, status));
      end
      check_bank(c, !status[StActiveBank], "cal_model shadow", seen);
      if (cal_pass_count[c] >= rounds) begin
        enabled[c] = 1'b0;
        u_apb.write(RegCalEn, enabled);
      end
      u_apb.write(RegSwap, 32'd1 << c);
      wait_cycles(4);
      ch_status(c, status);
      if (st_version(status) != cal_pass_count[c] % 256 || status[StShadowValid]) begin
        tb_error($sformatf(
                 "channel %0d after swap: status 0x%08h, version %0d expected",
                 c,
                 status,
                 cal_pass_count[c]
                 ));
      end
      check_bank(c, status[StActiveBank], "cal_model active", seen);
      done++;
    end
    if (!busy) wait_cycles(2048);
  end
  tb_info($sformatf("cal_model: %0d tables checked in shadow and active banks", done));
  if (done < rounds * NumCh) begin
    tb_error($sformatf("cal_model: %0d of %0d tables checked", done, rounds * NumCh));
  end
  for (int c = 0; c < NumCh; c++) begin
    if (cal_done_count[c] != cal_pass_count[c]) begin
      tb_error($sformatf(
               "channel %0d: %0d of %0d model tables fail",
               c,
               cal_done_count[c] - cal_pass_count[c],
               cal_done_count[c]
               ));
    end
  end
  u_apb.write(RegCalEn, 0);
endtask

// CAL_SWAPS
function automatic cal_table shifted_nominal(int shift);
  cal_table result;
  result = new();
  result.set_nominal();
  foreach (result.word[k]) begin
    if (result.word[k] != 0 && result.word[k] != CalLutMax) begin
      result.word[k] = 32'(longint'(result.word[k]) + shift);
    end
  end
  result.l_lo = result.word[result.k_lo];
  result.l_hi = result.word[result.k_hi];
  return result;
endfunction

// Calibrated swaps under continuous triggers on every channel, then timed swaps of tables
// loaded through the window, then manual swap.
task automatic cal_swaps();
  int unsigned        swaps;
  int unsigned        total;
  longint             stop;
  longint             start_cycle;
  logic        [31:0] status;
  if (!$value$plusargs("SWAPS=%d", swaps)) swaps = 16;
  tb_start('1);
  watch_reset();
  u_apb.write(RegCtrl, 32'h2);
  u_apb.write(RegHoldoff, 1000);
  cal_config(16, 6, 400, 720);
  start_cycle = cyc;
  cal_run('1);

  stop = cyc + longint'(swaps) * (cal_cycles(16) + 20_000) / NumEng + 400_000;
  fork
    begin
      do begin
        total = 0;
        for (int c = 0; c < NumCh; c++) total += cal_pass_count[c];
        wait_cycles(1024);
      end while (total < swaps && cyc < stop);
    end
    traffic_for('1, stop - cyc);
  join_any
  disable fork;

  // Collections under way finish at the source rate once the triggers are off.
  u_apb.write(RegCalEn, 0);
  u_apb.write(RegTrigEn, 0);
  drain(8000);
  total = 0;
  for (int c = 0; c < NumCh; c++) begin
    wait_cal_state(c, CalIdle, 2 * cal_cycles(16));
    ch_status(c, status);
    total += cal_pass_count[c];
    if (st_version(status) != cal_pass_count[c] % 256) begin
      tb_error($sformatf(
               "channel %0d version %0d after %0d passing tables",
               c,
               st_version(
                   status
               ),
               cal_pass_count[c]
               ));
    end
    if (cal_done_count[c] != cal_pass_count[c]) tb_error($sformatf("channel %0d tables failed", c));
  end
  u_apb.write(RegTrigEn, 1);
  tb_info($sformatf(
          "cal_swaps: %0d calibrated swaps in %0d cycles, %0d events checked",
          total,
          cyc - start_cycle,
          u_sb.events
          ));
  if (total < swaps) tb_error($sformatf("only %0d swaps within the budget", total));

  cal_swaps_timed();
  cal_swaps_manual();
endtask

// A swap while an event is mid-lookup. The lookup starts at S + 57, the edge cycle plus 59,
// and the SWAP write is swept from six cycles before that to six after.
task automatic cal_swaps_timed();
  cal_table           table_next;
  logic        [31:0] status;
  int unsigned        version;
  longint             edge_cycle;
  bit                 took_new   [13];
  int unsigned        switches;
  u_apb.write(RegCtrl, 32'h0);
  u_apb.write(RegHoldoff, 64);
  for (int offset = -6; offset <= 6; offset++) begin
    ch_status(0, status);
    version = st_version(status);
    table_next = shifted_nominal(1000 * (offset + 7));
    lut_write_bank(0, !status[StActiveBank], table_next);
    sb_load(0, version + 1, table_next);
    u_apb.write(RegShadowLoaded, 1);
    wait_load_checked(0);
    ch_status(0, status);
    if (!status[StShadowValid] || !status[StGainReady]) begin
      tb_error($sformatf("window-loaded table without reference not ready: 0x%08h", status));
    end

    while (trig_arm[0] !== 1'b1) @(posedge clk);
    edge_cycle = cyc + 3;
    u_macro.trig(0, edge_cycle, longint'($urandom % 32'(TRefFs)));
    while (cyc + 1 < edge_cycle + 59 + offset) @(posedge clk);
    u_apb.write(RegSwap, 1);
    drain(200);
    took_new[offset+6] = (tp_last_ver[0] == (version + 1) % 256);
    ch_status(0, status);
    if (st_version(status) != (version + 1) % 256) tb_error("timed swap did not take");
  end

  // Early swaps give the event the new table and late ones the old, with one change between.
  switches = 0;
  for (int i = 1; i < 13; i++) if (took_new[i] != took_new[i-1]) switches++;
  if (!took_new[0] || took_new[12] || switches != 1) begin
    tb_error($sformatf("swap sweep around a lookup gave new versions %p", took_new));
  end
endtask

// A table waits in Ready, a SWAP naming an unready channel is refused for all, and a stored
// calibration is restored through the window with its reference.
task automatic cal_swaps_manual();
  logic        [31:0] status;
  logic        [31:0] status_other;
  cal_table           stored;
  cal_table           other;
  longint             gain;
  int unsigned        version;
  string              diff;
  u_apb.write(RegCtrl, 32'h0);
  u_apb.write(RegTrigEn, 0);
  ch_status(0, status);
  cal_next_ver[0] = st_version(status) + 1;
  u_apb.write(RegCalEn, 1);
  wait_cal_state(0, CalReady, 2 * cal_cycles(16) + 100_000);
  u_apb.write(RegCalEn, 0);
  ch_status(0, status);
  version = st_version(status);
  if (NumCh > 1) begin
    ch_status(1, status_other);
    if (status_other[StShadowValid]) tb_error("channel 1 unexpectedly holds a shadow table");
    u_apb.write(RegSwap, 32'h3, 4'hF, 1'b1);
    wait_cycles(8);
    ch_status(0, status);
    if (st_version(status) != version || st_state(status) != 32'(CalReady)) begin
      tb_error($sformatf("refused SWAP changed channel 0: 0x%08h", status));
    end
  end
  u_apb.write(RegSwap, 32'h1);
  wait_cycles(4);
  ch_status(0, status);
  if (st_version(status) != (version + 1) % 256) tb_error("manual SWAP did not take");
  u_apb.write(RegSwap, 32'h1, 4'hF, 1'b1);

  // Store the active calibration, replace it, then restore it with its reference.
  lut_read_bank(0, status[StActiveBank], stored);
  if (stored.vref == 0) tb_error("calibrated table has no reference");
  other = shifted_nominal(5000);
  lut_write_bank(0, !status[StActiveBank], other);
  sb_load(0, version + 2, other);
  u_apb.write(RegShadowLoaded, 1);
  wait_load_checked(0);
  u_apb.write(RegSwap, 1);
  wait_cycles(4);
  ch_status(0, status);
  lut_write_bank(0, !status[StActiveBank], stored);
  sb_load(0, version + 3, stored);
  u_apb.write(RegShadowLoaded, 1);
  wait_load_checked(0);
  ch_status(0, status);
  if (!status[StShadowValid] || status[StGainReady]) begin
    tb_error($sformatf("restored table with a reference must wait for its gain: 0x%08h", status));
  end
  u_apb.write(RegSwap, 1, 4'hF, 1'b1);
  wait_gain_settled();
  ch_status(0, status);
  if (!status[StGainReady]) tb_error("restored table never got its gain");
  gain = window_gain(0, 64'(stored.vref));
  u_apb.write(RegSwap, 1);
  wait_cycles(4);
  check_gain(0, longint'(CalGainOne), "restore with DRIFT_EN clear");
  u_apb.write(RegCtrl, 32'h1);
  check_gain(0, gain, "restore with DRIFT_EN set");
  lut_read_bank(0, !status[StActiveBank], other);
  diff = other.compare(stored, 1'b1);
  if (diff != "") tb_error({"restored table: ", diff});
endtask

// CAL_STARVE
// Engine 0 serves a quiet armed channel and a calibrating one. The quiet channel times out,
// and later again under continuous triggers at minimum holdoff.
task automatic cal_starve();
  int          idle_ch;
  int          busy;
  logic [31:0] status;
  logic [31:0] irq_status;
  idle_ch = 0;
  busy = NumEng;
  tb_start(1);
  watch_reset();
  u_apb.write(RegIrqEnable, 32'h1 << IrqStarved);
  u_apb.write(RegCalTimeout, 2);
  cal_config(16, 6, 400, 720);
  u_macro.cal_rate[idle_ch] = CalRateFull;
  cal_run((NumCh'(1) << busy) | NumCh'(1));
  wait_collections(busy, 1, 12 * WindowLen + cal_cycles(16));
  for (int i = 0; i < 64; i++) begin
    ch_status(idle_ch, status);
    if (status[StStarved]) break;
    wait_cycles(WindowLen / 4);
  end
  if (!status[StStarved]) tb_error($sformatf("quiet channel not starved: 0x%08h", status));
  if (st_version(status) != 0) tb_error("starved channel swapped");
  u_apb.read(RegIrqStatus, irq_status);
  if (!irq_status[IrqStarved] || irq !== 1'b1) tb_error("no starved interrupt");
  wait_version(busy, 1, 4 * WindowLen);

  // Minimum holdoff under continuous triggers
  u_apb.write(reg_ch_status(idle_ch), 32'h1 << StStarved);
  u_apb.write(RegIrqStatus, 32'h1 << IrqStarved);
  ch_status(idle_ch, status);
  if (status[StStarved]) tb_error("STARVED did not clear");
  if (irq !== 1'b0) tb_error("interrupt still raised after W1C");
  u_apb.write(RegHoldoff, 0);
  fork
    traffic_for(NumCh'(1) << idle_ch, 4 * cal_cycles(16));
    wait_collections(busy, 3, 4 * cal_cycles(16));
  join_any
  disable fork;
  ch_status(idle_ch, status);
  if (!status[StStarved]) tb_error($sformatf("triggered channel not starved: 0x%08h", status));
  if (st_version(status) != 0) tb_error("starved channel swapped");
  if (cal_open[idle_ch] != null && cal_open[idle_ch].counted != 0) begin
    tb_error($sformatf(
             "channel at minimum holdoff got %0d calibration hits", cal_open[idle_ch].counted));
  end
  u_apb.write(RegCalEn, 0);
  drain(1000);
endtask

// CAL_STUCK
// Calibration results forced onto one code, then onto three codes with the bin limit lifted.
task automatic stuck_source(int c, int unsigned codes, int unsigned first, longint budget);
  macro_res_t  res;
  longint      stop;
  int unsigned next;
  stop = cyc + budget;
  next = 0;
  while (cyc < stop && cal_done_count[c] == 0) begin
    @(posedge clk);
    if (cal_arm[c]) begin
      res = '0;
      res.valid = 1'b1;
      res.cal = 1'b1;
      res.code = code_t'(first + next);
      next = (next + 1) % codes;
      u_macro.inject(c, cyc + 8, res);
    end
  end
endtask

task automatic cal_stuck();
  logic     [31:0] status;
  logic     [31:0] irq_status;
  cal_table        seen;
  string           diff;
  tb_start('0);
  watch_reset();
  u_apb.write(RegIrqEnable, 32'h1 << IrqCalFail);
  cal_config(16, 6, 400, 720);
  u_apb.write(RegCalEn, 1);
  stuck_source(0, 1, 834, 200_000);
  u_apb.write(RegCalEn, 0);
  if (cal_done_count[0] == 0 || !cal_last_table[0].fail_sat) begin
    tb_error("stuck code: the model saw no saturated collection");
  end
  wait_cal_state(0, CalIdle, 8 * WindowLen);
  ch_status(0, status);
  if (!status[StFailSat] || status[StShadowValid] || st_version(status) != 0) begin
    tb_error($sformatf("stuck code: status 0x%08h", status));
  end
  u_apb.read(RegIrqStatus, irq_status);
  if (!irq_status[IrqCalFail] || irq_status[IrqCalPass] || irq !== 1'b1) begin
    tb_error($sformatf("stuck code: IRQ_STATUS 0x%03h", irq_status));
  end

  // The count at saturation is not exact, so only the edges that do not depend on it are read.
  lut_read_bank(0, 1'b1, seen);
  if (seen.k_lo != 834 || seen.k_hi != 834 || seen.step != CalStepMax) begin
    tb_error($sformatf(
             "stuck code: k_lo %0d, k_hi %0d, step %0d, expected 834, 834, %0d",
             seen.k_lo,
             seen.k_hi,
             seen.step,
             CalStepMax
             ));
  end

  // A source locked to the clock, with the bin limit out of reach: the span fails.
  u_apb.write(reg_ch_status(0), 32'hF << StStarved);
  u_apb.write(RegIrqStatus, 32'h1FF);
  watch_reset();
  cal_config(16, 0, 400, 720);
  u_apb.write(RegCalEn, 1);
  stuck_source(0, 3, 700, 300_000);
  u_apb.write(RegCalEn, 0);
  if (cal_done_count[0] == 0 || !cal_last_table[0].fail_span || cal_last_table[0].fail_sat) begin
    tb_error("locked source: the model saw no span failure");
  end
  wait_cal_state(0, CalIdle, 8 * WindowLen);
  ch_status(0, status);
  if (!status[StFailSpan] || status[StFailSat] || status[StFailTotal] || status[StShadowValid]
        || st_version(
          status
      ) != 0) begin
    tb_error($sformatf("locked source: status 0x%08h", status));
  end
  u_apb.read(RegIrqStatus, irq_status);
  if (!irq_status[IrqCalFail] || irq !== 1'b1) tb_error("locked source: no interrupt");

  // The failed table is still written to the shadow bank, and never swapped in.
  lut_read_bank(0, 1'b1, seen);
  diff = seen.compare(cal_last_table[0], 1'b0);
  if (diff != "") tb_error({"locked source shadow bank: ", diff});
  wait_cycles(2 * WindowLen);
  ch_status(0, status);
  if (st_version(status) != 0) tb_error("failed table swapped in");
endtask

// DRIFT
// Calibration at nominal rings, then +2% and -2% ring drift with no recalibration.
task automatic drift_accuracy();
  logic            [NumCh-1:0] mask;
  real                         rms;
  real                         peak;
  int                          drift_ppm[2];
  longint unsigned             outside;
  tb_start('0);
  watch_reset();
  drift_reset();
  cal_engines(mask);
  u_apb.write(RegTrigEn, 32'(mask));

  drift_ppm[0] = 20_000;
  drift_ppm[1] = -20_000;
  foreach (drift_ppm[i]) begin
    for (int c = 0; c < NumCh; c++) if (mask[c]) u_macro.scale_periods(c, drift_ppm[i]);
    wait_gain_settled();
    wait_gain_settled();
    for (int c = 0; c < NumCh; c++) begin
      if (!mask[c]) continue;
      check_gain(c, longint'(drift_model[c].gain), $sformatf("drift %0d ppm", drift_ppm[i]));
    end
    u_sb.stats_reset();
    u_sb.log_en = 1'b1;
    outside = 0;
    for (int c = 0; c < NumCh; c++) if (mask[c]) outside -= trig_outside[c];
    trigger_traffic(mask, 20_000, 2_000_000);
    drain(2000);
    for (int c = 0; c < NumCh; c++) if (mask[c]) outside += trig_outside[c];
    rms  = u_sb.err_rms_fs();
    peak = u_sb.err_peak_fs;
    tb_info($sformatf(
            "drift %0d ppm: %0d timed events, %0d outside the span, rms %.1f fs, peak %.1f fs",
            drift_ppm[i],
            u_sb.err_count,
            outside,
            rms,
            peak
            ));
    if (u_sb.err_count < 20_000) tb_error($sformatf("only %0d timed events", u_sb.err_count));
    if (rms > 2000.0) tb_error($sformatf("rms error %.1f fs above 2.0 ps", rms));
    if (outside == 0) tb_error("no code fell outside the calibrated span");

    // The drift target has no peak figure, so the script checks the rms alone.
    stats_open($sformatf("drift_%0dppm", drift_ppm[i]));
    dump_events(rms, peak, u_sb.err_count);
    run_stats("--no-tables --min-events 20000 --rms-max 2000 --peak-max inf");
  end
  drift_follow_en = 1'b0;
  disable fork;
endtask

// DRIFT_MANUAL
// A table waits for a manual swap while the rings drift by 1%. The swap must load the gain
// computed against its own reference, not 1.0.
task automatic drift_manual();
  logic     [31:0] status;
  cal_table        seen;
  longint          gain;
  tb_start('0);
  watch_reset();
  drift_reset();
  u_apb.write(RegCtrl, 32'h1);
  cal_config(16, 6, 400, 720);
  cal_run(1);
  wait_cal_state(0, CalReady, 2 * cal_cycles(16));
  u_apb.write(RegCalEn, 0);
  u_macro.cal_rate[0] = 0;
  check_bank(0, 1'b1, "drift_manual", seen);
  u_macro.scale_periods(0, 10_000);
  for (int i = 0; i < 6; i++) wait_gain_settled();
  ch_status(0, status);
  if (!status[StGainReady] || st_state(status) != 32'(CalReady)) begin
    tb_error($sformatf("waiting table not ready: 0x%08h", status));
  end
  gain = window_gain(0, 64'(seen.vref));
  if (gain < longint'(CalGainOne) + 1000) tb_error("drift too small to tell the gain from 1.0");
  check_gain(0, longint'(CalGainOne), "before swap");
  u_sb.gain_allow(0, 32'(gain));
  u_apb.write(RegSwap, 1);
  wait_cycles(4);
  check_gain(0, gain, "manual swap");
  u_sb.gain_set(0, 32'(gain));
  ch_status(0, status);
  if (status[StNoRef] || st_version(status) != 1) tb_error($sformatf("after swap 0x%08h", status));
  drift_model[0].swap(64'(seen.vref), 64'(gain));
  drift_follow_en = 1'b1;
  fork
    drift_follow();
  join_none
  u_apb.write(RegTrigEn, 1);
  trigger_traffic(1, 200, 100_000);
  drain(1000);
  drift_follow_en = 1'b0;
  disable fork;
endtask

// DRIFT_NOREF
// Windows after reset with no calibration and drifting rings: no fault, NO_REF, gain 1.0.
task automatic drift_noref();
  logic [31:0] status;
  logic [31:0] irq_status;
  tb_start('1);
  watch_reset();
  u_apb.write(RegIrqEnable, 32'h1FF);
  for (int c = 0; c < NumCh; c++) u_macro.scale_periods(c, (c % 2 == 0) ? 20_000 : -20_000);
  for (int i = 0; i < 4; i++) wait_gain_settled();
  trigger_traffic('1, 100, 50_000);
  drain(1000);
  for (int c = 0; c < NumCh; c++) begin
    ch_status(c, status);
    if (!status[StNoRef] || status[StDriftFault]) begin
      tb_error($sformatf("channel %0d status 0x%08h without a reference", c, status));
    end
    check_gain(c, longint'(CalGainOne), "no reference");
  end
  u_apb.read(RegIrqStatus, irq_status);
  if (irq_status[IrqDrift] || irq !== 1'b0) tb_error($sformatf("IRQ_STATUS 0x%03h", irq_status));
  if (mon_windows < 4) tb_error("monitor windows missing");
endtask

// DRIFT_FAULT
// A reference is restored through the window, then zero, inverted and out-of-range counts.
task automatic drift_fault_load(cal_table loaded, int unsigned version);
  logic   [31:0] status;
  longint        gain;
  ch_status(0, status);
  lut_write_bank(0, !status[StActiveBank], loaded);
  sb_load(0, version, loaded);
  u_apb.write(RegShadowLoaded, 1);
  wait_gain_settled();
  gain = window_gain(0, 64'(loaded.vref));
  u_apb.write(RegSwap, 1);
  wait_cycles(4);
  check_gain(0, gain, $sformatf("reference %0d restored", loaded.vref));
endtask

task automatic drift_fault_expect(string what, longint gain);
  logic [31:0] status;
  logic [31:0] irq_status;
  ch_status(0, status);
  u_apb.read(RegIrqStatus, irq_status);
  if (!status[StDriftFault] || !irq_status[IrqDrift] || irq !== 1'b1) begin
    tb_error($sformatf("%s: status 0x%08h, IRQ_STATUS 0x%03h, irq %b", what, status, irq_status, irq
             ));
  end
  check_gain(0, gain, what);
  u_apb.write(reg_ch_status(0), 32'h1 << StDriftFault);
  u_apb.write(RegIrqStatus, 32'h1 << IrqDrift);
endtask

task automatic drift_fault();
  logic     [31:0] status;
  cal_table        loaded;
  longint          v;
  longint          gain;
  tb_start('0);
  watch_reset();
  u_apb.write(RegCtrl, 32'h1);
  u_apb.write(RegIrqEnable, 32'h1 << IrqDrift);
  wait_gain_settled();
  v = drift_v(64'(mon_seen[0].start), 64'(mon_seen[0].stop));
  loaded = new();
  loaded.set_nominal();
  loaded.vref = 32'(v);
  drift_fault_load(loaded, 1);
  wait_gain_settled();
  gain = window_gain(0, 64'(loaded.vref));
  check_gain(0, gain, "first window");

  // Kinds: zero start, zero stop, swapped counts, both zero, equal counts.
  for (int kind = 1; kind <= 5; kind++) begin
    u_macro.mon_inject(0, kind);
    wait_gain_settled();
    if (drift_v(64'(mon_seen[0].start), 64'(mon_seen[0].stop)) >= 0) begin
      tb_error("fault injection missed");
    end
    drift_fault_expect($sformatf("monitor fault %0d", kind), gain);
  end
  wait_gain_settled();
  gain = window_gain(0, 64'(loaded.vref));
  check_gain(0, gain, "after the faults");
  ch_status(0, status);
  if (status[StDriftFault]) tb_error("sticky fault set again by good counts");

  // Count faults hold without a reference too, and the last channel is checked while the
  // previous one still divides.
  u_macro.mon_inject(NumCh - 1, 5);
  wait_gain_settled();
  ch_status(NumCh - 1, status);
  if (!status[StDriftFault] || !status[StNoRef]) begin
    tb_error($sformatf("equal counts on channel %0d: status 0x%08h", NumCh - 1, status));
  end
  u_apb.write(reg_ch_status(NumCh - 1), 32'h1 << StDriftFault);
  u_apb.write(RegIrqStatus, 32'h1 << IrqDrift);

  // A reference of a third of V gives a gain near 3. A larger ring difference then takes it
  // past 4, and a larger one still takes V past 2^24.
  loaded.vref = 32'(v / 3);
  drift_fault_load(loaded, 2);
  wait_gain_settled();
  gain = window_gain(0, 64'(loaded.vref));
  check_gain(0, gain, "gain near 3");
  ch_status(0, status);
  if (status[StDriftFault]) tb_error($sformatf("gain near 3 raised a fault: 0x%08h", status));

  u_macro.set_periods(0, 50_000, 44_600);
  wait_gain_settled();
  if (window_gain(0, 64'(loaded.vref)) >= 0) tb_error("ring difference too small for a gain of 4");
  drift_fault_expect("gain of 4", gain);
  u_macro.set_periods(0, 50_000, 41_000);
  wait_gain_settled();
  if (drift_v(64'(mon_seen[0].start), 64'(mon_seen[0].stop)) >= 0) tb_error("V stayed below 2^24");
  drift_fault_expect("V of 2^24", gain);
endtask

// DISPATCH
task automatic run_cal_test(input string name, inout bit found);
  case (name)
    "cal_accuracy": cal_accuracy();
    "cal_model": cal_model();
    "cal_swaps": cal_swaps();
    "cal_starve": cal_starve();
    "cal_stuck": cal_stuck();
    "drift": drift_accuracy();
    "drift_manual": drift_manual();
    "drift_noref": drift_noref();
    "drift_fault": drift_fault();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHEXPAND */
