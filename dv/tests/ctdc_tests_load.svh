// Test arithmetic mixes 32- and 64-bit counts, which widen with zero extension on purpose.
// Tests read whole registers and check the fields they need.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

// LOAD WATCH
// The setup cycle of every APB transfer is taken from the pins, and so are the version and
// count of each channel's events on tp_o. The PREADY cycle is the setup cycle plus one plus
// the wait states the APB model counted, which avoids racing the model at the ready edge.
// A read with its setup phase in cycle n returns the value of cycle n + 1, and a command is
// accepted in the cycle in which PREADY ends its write.
localparam longint LoadReadLag = 1;

longint load_setup_seen = -1;
bit load_end_exact = 1'b0;  // alternates the end cycle sampled in load_wait
bit load_traffic = 1'b0;
logic [NumCh-1:0] load_traffic_mask = '0;
int unsigned load_ver_seen[NumCh];
longint unsigned load_events_seen[NumCh];
int load_arm_ch = -1;  // channel whose cal_arm_o is watched
longint load_arm_first = -1;  // first cycle it was seen high

always @(posedge clk) begin
  if (psel === 1'b1 && penable === 1'b0) load_setup_seen = cyc;
  if (load_traffic && cyc >= 0) begin
    for (int c = 0; c < NumCh; c++) begin
      if (load_traffic_mask[c] && trig_arm[c] && u_macro.trig_q[c].size() == 0) begin
        u_macro.trig(c, cyc + 2, longint'($urandom % 32'(TRefFs)));
      end
    end
  end
end

always @(negedge clk) begin
  if (cyc >= 0) begin
    for (int l = 0; l < NumCh; l++) begin
      if (tp[l].valid === 1'b1 && int'(tp[l].ch) < NumCh) begin
        load_ver_seen[int'(tp[l].ch)] = 32'(tp[l].ver);
        load_events_seen[int'(tp[l].ch)]++;
      end
    end
    if (load_arm_ch >= 0 && load_arm_first < 0 && cal_arm[load_arm_ch] === 1'b1) begin
      load_arm_first = cyc;
    end
  end
end

// TABLES
function automatic cal_table load_shifted(int shift);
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

// Table a calibration of the channel's bins would give at M = 22.
function automatic cal_table load_realistic(int c);
  longint      edge_fs[NumBins];
  int unsigned hist   [NumBins];
  cal_table    result;
  for (int k = 0; k < NumBins; k++) edge_fs[k] = u_macro.bin_edge[c][k];
  cal_uniform_hist(edge_fs, MMax, hist);
  result = cal_build_table(hist, MMax, 400, 720, 1'b0);
  if (!result.pass) tb_error($sformatf("model table of channel %0d does not pass", c));
  result.vref = 0;
  return result;
endfunction

// Nominal words over the whole code range, so the check reads all 2,048 words.
function automatic cal_table load_full_span(int shift);
  cal_table result;
  result = load_shifted(shift);
  result.k_lo = 0;
  result.k_hi = NumBins - 1;
  result.l_lo = result.word[0];
  result.l_hi = result.word[NumBins-1];
  return result;
endfunction

// Exchanges the first pair of distinct words ending at or after k, so exactly one pair steps
// back.
function automatic void load_invert(cal_table t, int unsigned k);
  int unsigned j;
  int unsigned low;
  j = k;
  while (j < NumBins - 1 && t.word[j] == t.word[j-1]) j++;
  low = t.word[j-1];
  t.word[j-1] = t.word[j];
  t.word[j] = low;
endfunction

// Lowers the last word of the span below the one before it.
function automatic void load_drop_last(cal_table t);
  t.word[t.k_hi] = t.word[t.k_hi-1] - 1;
endfunction

// REGISTER HELPERS
// Reads CH_STATUS and returns the cycle whose value was read.
task automatic load_status(int c, output logic [31:0] status, output longint seen);
  u_apb.read(reg_ch_status(c), status);
  seen = load_setup_seen + LoadReadLag;
endtask

// Reads CH_STATUS as it was in a given cycle, which must lie at least two cycles ahead.
task automatic load_status_at(int c, longint cycle, output logic [31:0] status);
  while (cyc + 1 < cycle - LoadReadLag) @(posedge clk);
  u_apb.read(reg_ch_status(c), status);
  if (load_setup_seen + LoadReadLag != cycle) begin
    tb_error($sformatf(
             "CH_STATUS read of cycle %0d sampled cycle %0d", cycle, load_setup_seen + LoadReadLag
             ));
  end
endtask

task automatic load_select(int c, bit bank, int unsigned index);
  u_apb.write(RegLutSel, (32'(bank) << 8) | 32'(c));
  u_apb.write(RegLutIndex, index);
endtask

// Writes a whole table and its edges into the channel's shadow bank.
task automatic load_write(int c, cal_table t);
  logic [31:0] status;
  ch_status(c, status);
  load_select(c, !status[StActiveBank], 0);
  for (int k = 0; k < NumBins; k++) u_apb.write(RegLutData, t.word[k]);
  u_apb.write(RegEdgeKLo, t.k_lo);
  u_apb.write(RegEdgeKHi, t.k_hi);
  u_apb.write(RegEdgeLLo, t.l_lo);
  u_apb.write(RegEdgeLHi, t.l_hi);
  u_apb.write(RegEdgeStep, t.step);
  u_apb.write(RegEdgeVref, t.vref);
endtask

// Writes SHADOW_LOADED and returns the cycle in which the command was accepted.
task automatic load_mark(logic [NumCh-1:0] mask, output longint accepted);
  u_apb.write(RegShadowLoaded, 32'(mask));
  accepted = load_setup_seen + 1 + longint'(u_apb.last_waits);
endtask

// Follows a check through CH_STATUS. CHECK_BUSY must read 1 from T + 1 to E - 1 with no result,
// and in cycle E it reads 0 with the result already set. Every other check samples E - 1 and
// E + 2, the rest sample E. Returns the status read at or after the end.
task automatic load_wait(int c, cal_table t, longint accepted, string what,
                         output logic [31:0] status);
  longint finish;
  longint seen;
  finish = accepted + longint'(t.load_end());
  if (finish > accepted + longint'(LoadCheckLimit)) begin
    tb_error($sformatf("%s: the model ends the check at T + %0d", what, finish - accepted));
  end
  load_status(c, status, seen);
  if (seen < finish
      && (!status[ChStatusCheckBusy] || status[StShadowValid] || status[StGainReady])) begin
    tb_error($sformatf(
             "%s: CH_STATUS 0x%08h at T + %0d, check due to end at T + %0d",
             what,
             status,
             seen - accepted,
             finish - accepted
             ));
  end
  if (seen < finish && st_state(status) != 32'(CalIdle)) begin
    tb_error($sformatf("%s: CAL_STATE %0d during the check", what, st_state(status)));
  end
  // A read can sample no earlier than three cycles after the one before it.
  if (seen < finish) begin
    load_end_exact = !load_end_exact;
    if (load_end_exact && seen + 3 <= finish - 1) begin
      load_status_at(c, finish - 1, status);
      if (!status[ChStatusCheckBusy] || status[StShadowValid]) begin
        tb_error($sformatf("%s: CH_STATUS 0x%08h in the last cycle of the check", what, status));
      end
      load_status(c, status, seen);
    end else if (seen + 3 <= finish) begin
      load_status_at(c, finish, status);
      seen = finish;
    end else begin
      load_status(c, status, seen);
    end
  end
  if (status[ChStatusCheckBusy] || !(status[StShadowValid] || status[ChStatusLoadFail])) begin
    tb_error($sformatf(
             "%s: CH_STATUS 0x%08h at T + %0d, check due to end at T + %0d",
             what,
             status,
             seen - accepted,
             finish - accepted
             ));
  end
endtask

// Marks a loaded table and checks the outcome against the model. A passing table must be valid
// and ready at once (its V_ref is 0), a failing one must set LOAD_FAIL and the interrupt.
task automatic load_check(int c, cal_table t, string what, output bit passed,
                          input bit fail_before = 1'b0);
  logic   [31:0] status;
  logic   [31:0] irq_status;
  longint        accepted;
  string         fault;
  fault  = t.load_fault();
  passed = (fault == "");
  ch_status(c, status);
  if (status[ChStatusCheckBusy]) tb_error($sformatf("%s: CHECK_BUSY before the command", what));
  load_mark(NumCh'(1) << c, accepted);
  load_wait(c, t, accepted, what, status);
  u_apb.read(RegIrqStatus, irq_status);
  if (passed) begin
    if (!status[StShadowValid] || status[ChStatusLoadFail] != fail_before) begin
      tb_error($sformatf("%s: passing table gave CH_STATUS 0x%08h", what, status));
    end
    wait_cycles(4);
    ch_status(c, status);
    if (!status[StShadowValid] || !status[StGainReady]) begin
      tb_error($sformatf("%s: passing table without a reference not ready: 0x%08h", what, status));
    end
    if (irq_status[IrqStatusLoadFail] != fail_before) begin
      tb_error($sformatf("%s: LOAD_FAIL interrupt %0d", what, irq_status[IrqStatusLoadFail]));
    end
  end else begin
    if (status[StShadowValid] || !status[ChStatusLoadFail]) begin
      tb_error($sformatf("%s (%s): failing table gave CH_STATUS 0x%08h", what, fault, status));
    end
    if (!irq_status[IrqStatusLoadFail] || irq !== 1'b1) begin
      tb_error($sformatf("%s: no LOAD_FAIL interrupt, IRQ_STATUS 0x%08h", what, irq_status));
    end
  end
endtask

// Waits for events of the channel whose lookups started after the call and checks the version
// of the last one.
task automatic load_expect_version(int c, int unsigned version, string what);
  longint unsigned earlier;
  longint          stop;
  wait_cycles(Latency);
  earlier = load_events_seen[c];
  stop = cyc + 4000;
  while (load_events_seen[c] < earlier + 3 && cyc < stop) wait_cycles(16);
  if (load_events_seen[c] < earlier + 3) begin
    tb_error($sformatf("%s: no events on channel %0d", what, c));
  end else if (load_ver_seen[c] != version % 256) begin
    tb_error($sformatf(
             "%s: channel %0d events carry version %0d, expected %0d",
             what,
             c,
             load_ver_seen[c],
             version % 256
             ));
  end
endtask

// Swaps a passed table in and checks that lookups use it.
task automatic load_swap(int c, cal_table t, string what);
  logic        [31:0] status;
  int unsigned        version;
  lut_words_t         words;
  ch_status(c, status);
  version = st_version(status);
  words   = t.word;
  u_sb.load_table(c, int'((version + 1) % 256), words, t.edges());
  u_apb.write(RegSwap, 32'h1 << c);
  ch_status(c, status);
  if (st_version(status) != (version + 1) % 256 || status[StShadowValid]) begin
    tb_error($sformatf("%s: SWAP left CH_STATUS 0x%08h", what, status));
  end
  load_expect_version(c, version + 1, what);
endtask

// A SWAP of the channel is refused, and lookups keep the active table.
task automatic load_swap_refused(int c, string what);
  logic [31:0] status_old;
  logic [31:0] status_new;
  ch_status(c, status_old);
  u_apb.write(RegSwap, 32'h1 << c, 4'hF, 1'b1);
  ch_status(c, status_new);
  if (st_version(
          status_new
      ) != st_version(
          status_old
      ) || status_new[StActiveBank] != status_old[StActiveBank]) begin
    tb_error($sformatf("%s: refused SWAP changed 0x%08h to 0x%08h", what, status_old, status_new));
  end
  load_expect_version(c, st_version(status_old), what);
endtask

// Clears LOAD_FAIL and its interrupt and checks that both stay clear.
task automatic load_clear(int c, string what);
  logic [31:0] status;
  logic [31:0] irq_status;
  u_apb.write(reg_ch_status(c), 32'h1 << ChStatusLoadFail);
  u_apb.write(RegIrqStatus, 32'h1 << IrqStatusLoadFail);
  ch_status(c, status);
  u_apb.read(RegIrqStatus, irq_status);
  if (status[ChStatusLoadFail] || irq_status[IrqStatusLoadFail] || irq !== 1'b0) begin
    tb_error(
        $sformatf(
        "%s: LOAD_FAIL not cleared, CH_STATUS 0x%08h IRQ_STATUS 0x%08h", what, status, irq_status));
  end
endtask

task automatic load_settings();
  u_apb.write(RegIrqEnable, 32'h1 << IrqStatusLoadFail);
  load_traffic_mask = '1;
  load_traffic = 1'b1;
  for (int c = 0; c < NumCh; c++) begin
    load_ver_seen[c] = 0;
    load_events_seen[c] = 0;
  end
endtask

task automatic load_start();
  tb_start('1);
  load_settings();
endtask

task automatic load_version(int c, output int unsigned version);
  logic [31:0] status;
  ch_status(c, status);
  version = st_version(status);
endtask

// Loads, checks and uses one table the model passes.
task automatic load_pass(int c, cal_table t, string what);
  bit          passed;
  int unsigned version;
  if (t.load_fault() != "") tb_error($sformatf("%s: model refuses the table", what));
  load_write(c, t);
  load_check(c, t, what, passed);
  load_version(c, version);
  load_expect_version(c, version, {what, ", before SWAP"});
  load_swap(c, t, what);
endtask

// Loads one table the model refuses and checks that the channel keeps its table.
task automatic load_refuse(int c, cal_table t, string what);
  bit passed;
  if (t.load_fault() == "") tb_error($sformatf("%s: model passes the table", what));
  load_write(c, t);
  load_check(c, t, what, passed);
  load_swap_refused(c, what);
  load_clear(c, what);
endtask

// LOAD_GOOD
// Tables the check passes: a calibrated one, a shifted nominal one, flat runs and steps back
// outside the span, joins at their limits, sums past 2^24, a single-word span and the whole
// code range. Each is swapped in under traffic and its events checked.
task automatic load_good();
  cal_table t;
  int       chans[2];
  load_start();
  chans[0] = 0;
  chans[1] = NumCh - 1;
  foreach (chans[i]) begin
    int c;
    c = chans[i];
    load_pass(c, load_realistic(c), $sformatf("channel %0d calibrated", c));
    load_pass(c, load_shifted(3000), $sformatf("channel %0d shifted", c));

    t = load_shifted(-2000);
    for (int k = 601; k <= 610; k++) t.word[k] = t.word[600];
    t.word[NomKLo-6]  = t.word[NomKLo-5] + 5000;
    t.word[NomKHi+20] = 100;
    load_pass(c, t, $sformatf("channel %0d flat run and steps outside the span", c));

    t = load_shifted(1000);
    t.l_lo = t.word[t.k_lo] + t.step;
    t.l_hi = t.word[t.k_hi] - t.step;
    load_pass(c, t, $sformatf("channel %0d joins at the limit", c));

    t = load_shifted(0);
    t.k_lo = NomKHi;
    t.k_hi = NomKHi + 90;
    t.l_lo = CalLutMax;
    t.l_hi = CalLutMax;
    load_pass(c, t, $sformatf("channel %0d sums past 2^24", c));

    t = load_shifted(500);
    t.k_lo = 800;
    t.k_hi = 800;
    t.l_lo = t.word[800];
    t.l_hi = t.word[800];
    load_pass(c, t, $sformatf("channel %0d single word", c));

    load_pass(c, load_full_span(-700), $sformatf("channel %0d whole range", c));
  end
  load_traffic = 1'b0;
  drain(4000);
endtask

// LOAD_BAD
// Tables the check refuses: one inverted pair inside the span, at its first and at its last
// pair, each join broken by one, and k_lo above k_hi. LOAD_FAIL is sticky over a later pass.
task automatic load_bad();
  cal_table        t;
  cal_table        good;
  longint          accepted;
  bit              passed;
  logic     [31:0] status;
  int              chans    [2];
  load_start();
  chans[0] = 0;
  chans[1] = NumCh - 1;
  foreach (chans[i]) begin
    int c;
    c = chans[i];
    t = load_realistic(c);
    load_invert(t, t.k_lo + 2 + $urandom % (t.k_hi - t.k_lo - 4));
    load_refuse(c, t, $sformatf("channel %0d inverted pair", c));

    t = load_shifted(4000);
    load_invert(t, t.k_lo + 1);
    load_refuse(c, t, $sformatf("channel %0d first pair inverted", c));

    t = load_full_span(6000);
    load_drop_last(t);
    load_refuse(c, t, $sformatf("channel %0d last of 2,048 words inverted", c));

    t = load_shifted(2500);
    t.l_lo = t.word[t.k_lo] + t.step + 1;
    load_refuse(c, t, $sformatf("channel %0d L_lo past the join", c));

    t = load_shifted(2500);
    t.l_hi = t.word[t.k_hi] - t.step - 1;
    load_refuse(c, t, $sformatf("channel %0d L_hi short of the join", c));

    t = load_shifted(1500);
    t.k_lo = 701;
    t.k_hi = 700;
    load_refuse(c, t, $sformatf("channel %0d k_lo above k_hi", c));

    // LOAD_FAIL stays set through a later passing check.
    t = load_shifted(-1500);
    load_invert(t, 900);
    load_write(c, t);
    load_check(c, t, $sformatf("channel %0d refused before a pass", c), passed);
    t = load_shifted(-1500);
    load_write(c, t);
    load_check(c, t, $sformatf("channel %0d pass after a refusal", c), passed, 1'b1);
    ch_status(c, status);
    if (!status[ChStatusLoadFail] || !status[StShadowValid]) begin
      tb_error($sformatf("channel %0d: pass after a refusal gave CH_STATUS 0x%08h", c, status));
    end
    load_clear(c, $sformatf("channel %0d pass after a refusal", c));
    load_swap(c, t, $sformatf("channel %0d pass after a refusal", c));
  end

  // One command for two channels, one table passing and one refused
  good = load_shifted(-2500);
  load_write(chans[0], good);
  t = load_shifted(3500);
  load_invert(t, 1000);
  load_write(chans[1], t);
  load_mark(NumCh'(1) << chans[0] | NumCh'(1) << chans[1], accepted);
  load_wait(chans[0], good, accepted, "passing table of a two-channel command", status);
  if (!status[StShadowValid] || status[ChStatusLoadFail]) begin
    tb_error($sformatf("passing table of a two-channel command: CH_STATUS 0x%08h", status));
  end
  load_wait(chans[1], t, accepted, "refused table of a two-channel command", status);
  if (status[StShadowValid] || !status[ChStatusLoadFail]) begin
    tb_error($sformatf("refused table of a two-channel command: CH_STATUS 0x%08h", status));
  end
  load_swap_refused(chans[1], "refused table of a two-channel command");
  load_clear(chans[1], "refused table of a two-channel command");
  load_swap(chans[0], good, "passing table of a two-channel command");
  load_traffic = 1'b0;
  drain(4000);
endtask

// LOAD_MEET
// Accesses during a check of all 2,048 words: the shadow bank and a second SHADOW_LOADED are
// refused, as is SWAP, while the active bank and another channel's shadow stay open. Then the
// scheduler must skip a checking channel, and a reset must discard a check.
task automatic load_meet();
  cal_table           t;
  cal_table           other;
  logic        [31:0] status;
  logic        [31:0] data;
  longint             accepted;
  longint             other_mark;
  longint             last_busy;
  longint             setup;
  int                 c;
  int                 d;
  int unsigned        version;
  bit                 active;
  bit                 passed;
  load_start();
  c = 0;
  d = NumCh - 1;

  // The other channel's shadow holds a good table that is not marked.
  other = load_shifted(2200);
  load_write(d, other);

  t = load_full_span(-1200);
  load_write(c, t);
  ch_status(c, status);
  active  = status[StActiveBank];
  version = st_version(status);
  load_mark(NumCh'(1) << c, accepted);
  ch_status(c, status);
  if (!status[ChStatusCheckBusy] || status[StShadowValid]) begin
    tb_error($sformatf("CH_STATUS 0x%08h just after SHADOW_LOADED", status));
  end

  // Shadow bank of the checking channel
  load_select(c, !active, 100);
  u_apb.read(RegLutData, data, 1'b1);
  u_apb.write(RegLutData, 32'h12_3456, 4'hF, 1'b1);
  u_apb.write(RegLutData, 32'h12_3456, 4'h1, 1'b1);
  u_apb.read(RegLutIndex, data);
  if (data[10:0] != 100) tb_error($sformatf("LUT_INDEX %0d after refused accesses", data[10:0]));
  u_apb.read(RegEdgeKLo, data, 1'b1);
  u_apb.write(RegEdgeKHi, 1000, 4'hF, 1'b1);
  u_apb.write(RegEdgeStep, 1, 4'hF, 1'b1);
  u_apb.read(RegEdgeVref, data, 1'b1);
  u_apb.write(RegEdgeVref, 77, 4'hF, 1'b1);

  // Active bank of the checking channel
  load_select(c, active, 700);
  u_apb.read(RegLutData, data);
  if (data != ref_nominal_word(700)) tb_error($sformatf("active word 700 reads 0x%06h", data));
  u_apb.read(RegLutIndex, data);
  if (data[10:0] != 701) tb_error($sformatf("LUT_INDEX %0d after an active read", data[10:0]));
  u_apb.read(RegEdgeKHi, data);
  if (data != NomKHi) tb_error($sformatf("active k_hi reads %0d", data));

  // Shadow bank of another channel
  load_select(d, 1'b1, 700);
  u_apb.read(RegLutData, data);
  if (data != other.word[700]) begin
    tb_error($sformatf("channel %0d shadow word 700 reads 0x%06h", d, data));
  end

  // Commands naming the checking channel
  u_apb.write(RegShadowLoaded, 32'h1 << c, 4'hF, 1'b1);
  u_apb.write(RegShadowLoaded, (32'h1 << c) | (32'h1 << d), 4'hF, 1'b1);
  other_mark = load_setup_seen + 1 + longint'(u_apb.last_waits);
  u_apb.write(RegSwap, 32'h1 << c, 4'hF, 1'b1);
  ch_status(c, status);
  if (st_version(status) != version || status[StActiveBank] != active) begin
    tb_error($sformatf("SWAP during the check changed CH_STATUS to 0x%08h", status));
  end
  if (load_setup_seen >= accepted + NumBins - 1) begin
    tb_error("accesses during the check ran past its shortest length");
  end

  load_wait(c, t, accepted, "check with refused accesses", status);
  if (!status[StShadowValid] || status[ChStatusLoadFail]) begin
    tb_error($sformatf("check with refused accesses ended with CH_STATUS 0x%08h", status));
  end

  // Refused writes left the shadow bank as loaded.
  load_select(c, !active, 100);
  u_apb.read(RegLutData, data);
  if (data != t.word[100]) tb_error($sformatf("shadow word 100 reads 0x%06h", data));
  u_apb.read(RegEdgeKHi, data);
  if (data != t.k_hi) tb_error($sformatf("shadow k_hi reads %0d", data));
  u_apb.read(RegEdgeStep, data);
  if (data != t.step) tb_error($sformatf("shadow step reads %0d", data));
  u_apb.read(RegEdgeVref, data);
  if (data != t.vref) tb_error($sformatf("shadow V_ref reads %0d", data));

  // A valid table marked again is checked again and cannot be swapped meanwhile.
  load_mark(NumCh'(1) << c, accepted);
  u_apb.write(RegSwap, 32'h1 << c, 4'hF, 1'b1);
  load_wait(c, t, accepted, "valid table marked again", status);
  if (!status[StShadowValid]) begin
    tb_error($sformatf("valid table marked again ended with CH_STATUS 0x%08h", status));
  end
  load_swap(c, t, "after refused accesses");

  // The refused command marked no channel.
  while (cyc < other_mark + LoadCheckLimit + 2) wait_cycles(16);
  ch_status(d, status);
  if (status[StShadowValid] || status[ChStatusCheckBusy] || status[ChStatusLoadFail]) begin
    tb_error($sformatf("refused SHADOW_LOADED marked channel %0d: 0x%08h", d, status));
  end
  load_check(d, other, "other channel marked after the refusal", passed);
  load_swap(d, other, "other channel marked after the refusal");

  // Scheduler: the channel is enabled for calibration during a failing check and must not be
  // selected before the check ends, then must be.
  u_apb.write(RegCtrl, 32'h1);
  u_apb.write(RegCalM, 16);
  load_traffic_mask[c] = 1'b0;
  u_apb.write(RegTrigEn, 32'(~(NumCh'(1) << c)));
  u_macro.cal_rate[c] = CalRateFull;
  t = load_full_span(800);
  load_drop_last(t);
  load_write(c, t);
  load_arm_first = -1;
  load_arm_ch = c;
  load_mark(NumCh'(1) << c, accepted);
  u_apb.write(RegCalEn, 32'h1 << c);
  last_busy = -1;
  forever begin
    load_status(c, status, setup);
    if (!status[ChStatusCheckBusy]) break;
    last_busy = setup;
    if (st_state(status) != 32'(CalIdle)) begin
      tb_error($sformatf("channel %0d selected for calibration during its check: 0x%08h", c, status
               ));
    end
    if (setup > accepted + LoadCheckLimit + 256) break;
  end
  if (!status[ChStatusLoadFail])
    tb_error($sformatf("scheduler check gave CH_STATUS 0x%08h", status));
  if (load_arm_first >= 0 && load_arm_first <= last_busy) begin
    tb_error($sformatf(
             "cal_arm_o of channel %0d high in cycle %0d during the check", c, load_arm_first));
  end
  do ch_status(c, status); while (st_state(status) == 32'(CalIdle) && cyc < accepted + 8192);
  if (st_state(status) == 32'(CalIdle)) begin
    tb_error($sformatf("channel %0d not selected after its check: 0x%08h", c, status));
  end
  load_arm_ch = -1;
  u_apb.write(RegCalEn, 0);
  u_macro.cal_rate[c] = 0;

  // Reset during a check discards it, and the edges of bank 1 make a check of it fail.
  load_traffic = 1'b0;
  t = load_full_span(300);
  load_write(d, t);
  load_mark(NumCh'(1) << d, accepted);
  wait_cycles(300);
  ch_status(d, status);
  if (!status[ChStatusCheckBusy])
    tb_error($sformatf("check not busy before the reset: 0x%08h", status));
  tb_reset();
  wait_init();
  u_apb.write(RegTrigEn, 32'(NumCh'('1)));
  load_settings();
  for (int round = 0; round < 2; round++) begin
    ch_status(d, status);
    if (status != (32'h1 << StNoRef)) begin
      tb_error($sformatf("channel %0d CH_STATUS 0x%08h after a reset in its check", d, status));
    end
    u_apb.read(RegIrqStatus, data);
    if (data != 0) tb_error($sformatf("IRQ_STATUS 0x%08h after a reset in a check", data));
    if (round == 0) wait_cycles(LoadCheckLimit + 16);
  end
  load_swap_refused(d, "reset in a check");

  other = new();
  other.set_nominal();
  other.k_lo = NumBins - 1;
  other.k_hi = 0;
  other.l_lo = 0;
  other.l_hi = 0;
  other.step = 0;
  load_select(d, 1'b1, 0);
  u_apb.read(RegEdgeKLo, data);
  if (data != other.k_lo) tb_error($sformatf("bank 1 k_lo reads %0d after reset", data));
  u_apb.read(RegEdgeKHi, data);
  if (data != other.k_hi) tb_error($sformatf("bank 1 k_hi reads %0d after reset", data));
  u_apb.read(RegEdgeLLo, data);
  if (data != 0) tb_error($sformatf("bank 1 L_lo reads %0d after reset", data));
  u_apb.read(RegEdgeLHi, data);
  if (data != 0) tb_error($sformatf("bank 1 L_hi reads %0d after reset", data));
  u_apb.read(RegEdgeStep, data);
  if (data != 0) tb_error($sformatf("bank 1 step reads %0d after reset", data));
  load_check(d, other, "bank never loaded", passed);
  load_swap_refused(d, "bank never loaded");
  load_clear(d, "bank never loaded");

  load_pass(d, t, "load after a reset in a check");
  load_traffic = 1'b0;
  drain(4000);

  // SHADOW_LOADED before INIT_DONE is refused and starts no check.
  tb_reset();
  u_apb.write(RegShadowLoaded, 32'h1 << d, 4'hF, 1'b1);
  wait_init();
  ch_status(d, status);
  if (status != (32'h1 << StNoRef)) begin
    tb_error($sformatf(
             "channel %0d CH_STATUS 0x%08h after SHADOW_LOADED in initialization", d, status));
  end
endtask

// LOAD_AFTER_ABORT
// The watchdog aborts a collection of the last channel and CAL_EN is then cleared, so no
// collection follows. A table restored through the window without an EDGE_VREF write leaves
// the shadow V_ref at 0, so the table must be ready when its check passes and swap in at once.
task automatic load_after_abort();
  cal_table               t;
  logic            [31:0] status;
  logic            [31:0] irq_status;
  logic            [31:0] data;
  longint                 accepted;
  longint                 stop;
  longint unsigned        events_before;
  int                     c;
  int unsigned            version;
  bit                     active;
  c = NumCh - 1;
  load_start();
  load_traffic_mask[c] = 1'b0;
  u_apb.write(RegIrqEnable, (32'h1 << IrqStarved) | (32'h1 << IrqStatusLoadFail));
  u_apb.write(RegCalTimeout, 2);
  u_apb.write(RegCalEn, 32'h1 << c);

  // Watchdog abort
  // CAL_EN is cleared as soon as STARVED reads 1, well inside the 2,048 cycles the engine
  // spends clearing its banks, so the engine never starts another collection.
  stop = cyc + 6 * WindowLen;
  do ch_status(c, status); while (!status[StStarved] && cyc < stop);
  u_apb.write(RegCalEn, 0);
  if (!status[StStarved]) tb_error($sformatf("channel %0d not starved: 0x%08h", c, status));
  u_apb.read(RegIrqStatus, irq_status);
  if (!irq_status[IrqStarved] || irq !== 1'b1) begin
    tb_error($sformatf("no starved interrupt, IRQ_STATUS 0x%08h", irq_status));
  end
  wait_cal_state(c, CalIdle, 4 * WindowLen);
  ch_status(c, status);
  version = st_version(status);
  active  = status[StActiveBank];
  if (version != 0 || active || status[StShadowValid] || status[StGainReady]) begin
    tb_error($sformatf("aborted collection left CH_STATUS 0x%08h", status));
  end

  // Shadow reference left by the abort
  load_select(c, !active, 0);
  u_apb.read(RegEdgeVref, data);
  if (data != 0) tb_error($sformatf("shadow V_ref reads %0d after the abort", data));

  // Restore without EDGE_VREF
  t = load_realistic(c);
  if (t.vref != 0 || t.load_fault() != "") begin
    tb_error("model table is not a passing table without a reference");
  end
  load_traffic_mask[c] = 1'b1;
  for (int k = 0; k < NumBins; k++) u_apb.write(RegLutData, t.word[k]);
  u_apb.write(RegEdgeKLo, t.k_lo);
  u_apb.write(RegEdgeKHi, t.k_hi);
  u_apb.write(RegEdgeLLo, t.l_lo);
  u_apb.write(RegEdgeLHi, t.l_hi);
  u_apb.write(RegEdgeStep, t.step);
  u_apb.read(RegEdgeVref, data);
  if (data != 0) tb_error($sformatf("shadow V_ref reads %0d after the restore", data));

  // Check and readiness
  load_mark(NumCh'(1) << c, accepted);
  load_wait(c, t, accepted, "restore after an abort", status);
  if (!status[StShadowValid] || status[ChStatusLoadFail]) begin
    tb_error($sformatf("restore after an abort: check ended with CH_STATUS 0x%08h", status));
  end
  wait_cycles(4);
  ch_status(c, status);
  if (!status[StShadowValid] || !status[StGainReady] || st_state(status) != 32'(CalReady)) begin
    tb_error($sformatf("restored table without a reference not ready: CH_STATUS 0x%08h", status));
  end
  u_apb.read(RegIrqStatus, irq_status);
  if (irq_status[IrqStatusLoadFail]) tb_error("LOAD_FAIL interrupt on a passing table");
  load_expect_version(c, version, "restore after an abort, before SWAP");

  // Swap and use
  load_swap(c, t, "restore after an abort");
  ch_status(c, status);
  if (status[StActiveBank] == active || !status[StNoRef]) begin
    tb_error($sformatf("restore after an abort: CH_STATUS 0x%08h after SWAP", status));
  end
  check_gain(c, longint'(CalGainOne), "restored table without a reference");
  events_before = load_events_seen[c];
  stop = cyc + 40_000;
  while (load_events_seen[c] < events_before + 200 && cyc < stop) wait_cycles(64);
  if (load_events_seen[c] < events_before + 200) begin
    tb_error($sformatf(
             "channel %0d gave %0d events after the swap", c, load_events_seen[c] - events_before));
  end
  if (load_ver_seen[c] != (version + 1) % 256) begin
    tb_error($sformatf("channel %0d events carry version %0d after the swap", c, load_ver_seen[c]));
  end
  check_gain(c, longint'(CalGainOne), "restored table after further windows");
  load_traffic = 1'b0;
  drain(4000);
endtask

// DISPATCH
task automatic run_load_test(input string name, inout bit found);
  case (name)
    "load_good": load_good();
    "load_bad": load_bad();
    "load_meet": load_meet();
    "load_after_abort": load_after_abort();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHEXPAND */
