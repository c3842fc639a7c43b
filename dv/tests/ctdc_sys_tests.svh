/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

localparam logic [7:0] SysMark = ctdc_sys_pkg::Mark;
localparam longint SysTwoT = 2 * TRefFs;
localparam real SysFracFs = real'(TRefFs) / real'(64'd1 << 24);  // fs per fraction unit
localparam longint SysPruneAge = 8192;  // cycles a presented word is kept for the model
localparam int unsigned SysSettle = 200;  // cycles after ENABLE before triggers are judged
localparam int unsigned ChActiveBank = 8;  // CH_STATUS fields of the TDC
localparam int unsigned ChShadowValid = 12;
localparam int unsigned ChGainReady = 13;

typedef struct {
  longint              cycle;
  int unsigned         lane;
  ctdc_pkg::tp_lane_t  event_lane;
} sys_event_t;

typedef struct {
  int unsigned first_beat;
  int unsigned epoch;
  int unsigned seg_log2;
  int unsigned pre;
  int unsigned rec;
  int unsigned delay;
  int unsigned ch;
} sys_phase_t;

typedef struct {
  longint      word;
  longint      cycle;
} sys_word_t;

// LAYOUTS AND BOUNDS
int unsigned sys_ch = 0;  // TRIG_SRC.CH, whose true times are marked
real         sys_bound[int unsigned][int unsigned];  // accuracy bound by channel and version
sys_phase_t  sys_phases[$];
int unsigned sys_wrapped = 0;  // packets whose words pass the 48-bit wrap of the count

// EVENTS OF THE SELECTED CHANNEL ON TP_O
sys_event_t      sys_events[$];
longint unsigned sys_lane_hits[ctdc_pkg::MaxCh];
longint unsigned sys_ovf_seen = 0;

always @(posedge clk) begin
  sys_event_t entry;
  if (rst_n && cyc >= 0) begin
    for (int lane = 0; lane < int'(NumCh); lane++) begin
      if (tp[lane].valid === 1'b1 && tp[lane].ch === 3'(sys_ch)) begin
        entry.cycle = cyc;
        entry.lane = lane;
        entry.event_lane = tp[lane];
        sys_events.push_back(entry);
        sys_lane_hits[lane]++;
        if (tp[lane].ovf) sys_ovf_seen++;
      end
    end
  end
end

// PRESENTED SAMPLES
// The model keeps every presented sample to predict the beats, so words older than the prune age
// are dropped. A record read out after that fails on unknown samples rather than passing.
sys_word_t sys_kept[$];

always @(posedge clk) begin
  sys_word_t       entry;
  longint unsigned base;
  if (rst_n && cyc >= 0) begin
    if (adc_valid === 1'b1) begin
      entry.word = longint'(adc_cycle);
      entry.cycle = cyc;
      sys_kept.push_back(entry);
    end
    while (sys_kept.size() != 0 && sys_kept[0].cycle < cyc - SysPruneAge) begin
      base = longint'(sys_kept[0].word) << 5;
      for (int ch = 0; ch < int'(AcqCh); ch++) begin
        if (presented.exists(ch)) begin
          for (int lane = 0; lane < 32; lane++) presented[ch].delete((base + lane) & IndexMask);
        end
      end
      void'(sys_kept.pop_front());
    end
  end
end

// TRIGGER TRAFFIC
// A channel gets its next edge only after its arm has fallen and risen again, so no edge is
// lost to a consumed arm. In group mode every channel of the mask triggers in one cycle, the
// selected channel at a chosen rank of the edge phases, and so on a chosen lane.
bit               traffic_on = 1'b0;
bit               traffic_groups = 1'b0;
logic [NumCh-1:0] traffic_mask = '0;
int unsigned      traffic_gap = 200;  // random extra cycles between edges of a channel
int unsigned      traffic_ovf_pct = 0;
bit               traffic_placed[NumCh];
longint           traffic_next[NumCh];
longint unsigned  traffic_groups_placed = 0;

// Schedules an edge at a phase of edge cycle e, given as the true time the macro model takes.
function automatic void sys_edge(int ch, longint e, longint edge_phase_fs, bit ovf);
  longint true_fs;
  longint true_cycle;
  true_fs = e * TRefFs + edge_phase_fs - InsertionFs;
  true_cycle = true_fs / TRefFs;
  u_macro.trig(ch, true_cycle, true_fs - true_cycle * TRefFs, -1, ovf);
  traffic_placed[ch] = 1'b1;
endfunction

function automatic void traffic_single();
  for (int ch = 0; ch < int'(NumCh); ch++) begin
    if (!traffic_mask[ch] || !trig_arm[ch] || traffic_placed[ch] || cyc < traffic_next[ch]) continue;
    sys_edge(ch, cyc + 4, longint'($urandom % 32'(TRefFs)), ($urandom % 100) < traffic_ovf_pct);
    traffic_next[ch] = cyc + longint'($urandom % (traffic_gap + 1));
  end
endfunction

function automatic void traffic_group();
  int unsigned members[$];
  int unsigned slots[$];
  int unsigned rank;
  int unsigned pick;
  int unsigned slot;
  longint      width;
  for (int ch = 0; ch < int'(NumCh); ch++) begin
    if (!traffic_mask[ch]) continue;
    if (!trig_arm[ch] || traffic_placed[ch] || cyc < traffic_next[ch]) return;
    members.push_back(ch);
  end
  if (members.size() == 0) return;

  // Slots are a quarter of their width apart at least, far more than the table errors.
  width = TRefFs / longint'(members.size());
  rank = traffic_groups_placed % members.size();
  for (int i = 0; i < members.size(); i++) if (i != int'(rank)) slots.push_back(i);
  foreach (members[i]) begin
    if (members[i] == sys_ch) begin
      slot = rank;
    end else begin
      pick = $urandom % slots.size();
      slot = slots[pick];
      slots.delete(pick);
    end
    sys_edge(members[i], cyc + 5, longint'(slot) * width + width / 4
             + longint'($urandom % 32'(width / 2)), ($urandom % 100) < traffic_ovf_pct);
    traffic_next[members[i]] = cyc + longint'($urandom % (traffic_gap + 1));
  end
  traffic_groups_placed++;
endfunction

always @(posedge clk) begin
  if (rst_n && cyc >= 0) begin
    for (int ch = 0; ch < int'(NumCh); ch++) if (!trig_arm[ch]) traffic_placed[ch] = 1'b0;
    if (traffic_on && !traffic_groups) traffic_single();
    if (traffic_on && traffic_groups) traffic_group();
  end
end

task automatic traffic_start(logic [NumCh-1:0] mask, bit groups, int unsigned gap,
                             int unsigned ovf_pct);
  traffic_mask = mask;
  traffic_groups = groups;
  traffic_gap = gap;
  traffic_ovf_pct = ovf_pct;
  for (int ch = 0; ch < int'(NumCh); ch++) traffic_next[ch] = cyc;
  traffic_on = 1'b1;
endtask

// Stops placing edges and waits until every placed edge has left on tp_o.
task automatic traffic_stop();
  traffic_on = 1'b0;
  wait_cycles(12);
  while (!u_macro.idle() || u_tdc_sb.in_flight() != 0) @(posedge clk);
  wait_cycles(4);
endtask

// CRESCENT-TDC SET-UP
task automatic tdc_rebase(bit load_cnt, longint unsigned cnt, bit set_offset);
  logic [31:0] status;
  longint      start;
  u_tdc_apb.write(ctdc_ref_pkg::RegOffsetFrac, 32'(InsertionTs[23:0]));
  u_tdc_apb.write(ctdc_ref_pkg::RegOffsetLo, InsertionTs[55:24]);
  u_tdc_apb.write(ctdc_ref_pkg::RegOffsetHi, 32'(InsertionTs[71:56]));
  u_tdc_apb.write(ctdc_ref_pkg::RegCntLoadLo, cnt[31:0]);
  u_tdc_apb.write(ctdc_ref_pkg::RegCntLoadHi, 32'(cnt[47:32]));
  u_tdc_apb.write(ctdc_ref_pkg::RegRebase, {30'd0, load_cnt, set_offset});
  start = cyc;
  do begin
    u_tdc_apb.read(ctdc_ref_pkg::RegStatus, status);
    if (cyc > start + 2000) begin
      tb_error("TDC rebase still busy");
      break;
    end
  end while (status[ctdc_ref_pkg::StatusRebaseBusy]);
endtask

// Resets both blocks, waits for the TDC's initialization, sets the insertion offset and starts
// the ADC words. The macro model's edges are the true times plus the insertion offset, and the
// TDC subtracts the same offset, so a perfect TDC gives the true time.
task automatic sys_start(bit nominal_bins);
  logic [31:0] status;
  tb_reset();
  u_macro.set_nominal(nominal_bins);
  u_macro.insertion_fs = InsertionFs;
  u_adc.start();
  do begin
    u_tdc_apb.read(ctdc_ref_pkg::RegStatus, status);
    if (cyc > 3 * ctdc_ref_pkg::InitCycles) begin
      tb_error("TDC INIT_DONE never set");
      break;
    end
  end while (!status[ctdc_ref_pkg::StatusInitDone]);
  u_tdc_apb.read_check(ctdc_ref_pkg::RegId, 32'h4354_0100);
  u_apb.read_check(AddrId, AcqId);
  tdc_rebase(1'b0, 0, 1'b1);
  u_tdc_apb.write(ctdc_ref_pkg::RegTrigEn, 32'((64'd1 << NumCh) - 1));
  u_apb.write(AddrIrqEnable, 32'hF);
endtask

// TABLES
// Table that an M-bit calibration gives on the macro model's own bins, rounded to whole hits.
function automatic ctdc_ref_pkg::cal_table sys_table(int ch, int unsigned m);
  longint                  edge_fs[ctdc_pkg::NumBins];
  int unsigned             hist   [ctdc_pkg::NumBins];
  ctdc_ref_pkg::cal_table  result;
  for (int k = 0; k < int'(ctdc_pkg::NumBins); k++) edge_fs[k] = u_macro.bin_edge[ch][k];
  ctdc_ref_pkg::cal_uniform_hist(edge_fs, m, hist);
  result = ctdc_ref_pkg::cal_build_table(hist, m, 400, 720, 1'b0);
  if (!result.pass) tb_error($sformatf("table of channel %0d at M = %0d does not pass", ch, m));
  result.vref = 0;
  return result;
endfunction

// Largest error of a timestamp against its true time that the table allows on the model's bins
// at gain 1.0: the distance from a code's fraction to either end of its bin, over every code an
// interval in (T_ref, 2 T_ref] can give, plus 1 fs.
function automatic real sys_table_bound(int ch, ctdc_ref_pkg::cal_table table_words);
  real    worst;
  real    frac_fs;
  real    low_err;
  real    high_err;
  longint low;
  longint high;
  worst = 0.0;
  for (int k = 0; k < int'(ctdc_pkg::NumBins); k++) begin
    low = u_macro.bin_edge[ch][k];
    high = (k == int'(ctdc_pkg::NumBins) - 1) ? SysTwoT : u_macro.bin_edge[ch][k+1];
    if (low < TRefFs) low = TRefFs;
    if (high > SysTwoT) high = SysTwoT;
    if (high <= low) continue;
    frac_fs = real'(table_words.frac(k, 32'(ctdc_pkg::GainOne), 1'b0)) * SysFracFs;
    low_err = frac_fs - real'(SysTwoT - low);
    high_err = frac_fs - real'(SysTwoT - high);
    if (low_err < 0.0) low_err = -low_err;
    if (high_err < 0.0) high_err = -high_err;
    if (low_err > worst) worst = low_err;
    if (high_err > worst) worst = high_err;
  end
  return worst + 1.0;
endfunction

function automatic void sys_nominal_bound(int ch);
  ctdc_ref_pkg::cal_table nominal;
  nominal = new();
  nominal.set_nominal();
  sys_bound[ch][0] = sys_table_bound(ch, nominal);
  tb_info($sformatf("channel %0d version 0 (nominal table): bound %.1f fs", ch, sys_bound[ch][0]));
endfunction

// Loads a table into the channel's shadow bank through the window, marks it loaded, waits for
// its check and swaps it in as the given version. The scoreboard learns the table before the
// swap, because lookups from the cycle after it use the new bank.
task automatic sys_load(int ch, ctdc_ref_pkg::cal_table table_words, int unsigned version);
  logic [31:0]               status;
  longint                    start;
  ctdc_ref_pkg::lut_words_t  words;
  u_tdc_apb.read(ctdc_ref_pkg::reg_ch_status(ch), status);
  u_tdc_apb.write(ctdc_ref_pkg::RegLutSel, {23'd0, !status[ChActiveBank], 5'd0, 3'(ch)});
  u_tdc_apb.write(ctdc_ref_pkg::RegLutIndex, 0);
  for (int k = 0; k < int'(ctdc_pkg::NumBins); k++) begin
    u_tdc_apb.write(ctdc_ref_pkg::RegLutData, table_words.word[k]);
  end
  u_tdc_apb.write(ctdc_ref_pkg::RegEdgeKLo, table_words.k_lo);
  u_tdc_apb.write(ctdc_ref_pkg::RegEdgeKHi, table_words.k_hi);
  u_tdc_apb.write(ctdc_ref_pkg::RegEdgeLLo, table_words.l_lo);
  u_tdc_apb.write(ctdc_ref_pkg::RegEdgeLHi, table_words.l_hi);
  u_tdc_apb.write(ctdc_ref_pkg::RegEdgeStep, table_words.step);
  u_tdc_apb.write(ctdc_ref_pkg::RegEdgeVref, table_words.vref);
  u_tdc_apb.write(ctdc_ref_pkg::RegShadowLoaded, 32'(1 << ch));
  start = cyc;
  do begin
    u_tdc_apb.read(ctdc_ref_pkg::reg_ch_status(ch), status);
    if (cyc > start + ctdc_ref_pkg::LoadCheckLimit + 100) begin
      tb_error($sformatf("channel %0d: loaded table not valid and ready (0x%08h)", ch, status));
      return;
    end
  end while (status[ctdc_ref_pkg::ChStatusCheckBusy] || !status[ChShadowValid]
             || !status[ChGainReady]);

  words = table_words.word;
  u_tdc_sb.load_table(ch, int'(version % 256), words, table_words.edges());
  sys_bound[ch][version%256] = sys_table_bound(ch, table_words);
  u_tdc_apb.write(ctdc_ref_pkg::RegSwap, 32'(1 << ch));
  u_tdc_apb.read(ctdc_ref_pkg::reg_ch_status(ch), status);
  if (status[7:0] != 8'(version)) begin
    tb_error($sformatf("channel %0d: version %0d after the swap, expected %0d", ch, status[7:0],
                       version));
  end
  tb_info($sformatf("channel %0d version %0d loaded, k_lo %0d k_hi %0d, bound %.1f fs", ch,
                    version, table_words.k_lo, table_words.k_hi, sys_bound[ch][version%256]));
endtask

// CONTROLLER
// Layout with the TDC source on channel ch, then CLEAR and a clear of every counter, with
// acquisition disabled and nothing queued.
task automatic sys_layout(int unsigned seg_log2, int unsigned pre, int unsigned rec,
                          int unsigned delay, int unsigned ch);
  sys_phase_t phase;
  u_apb.write(AddrSegLog2, 32'(seg_log2));
  u_apb.write(AddrPre, 32'(pre));
  u_apb.write(AddrRec, 32'(rec));
  u_apb.write(AddrRecCount, 0);
  u_apb.write(AddrDelay, 32'(delay));
  u_apb.write(AddrTrigSrc, {21'd0, 3'(ch), 7'd0, 1'b1});
  u_apb.write(AddrCmd, 32'h1);
  for (int i = 0; i < NumCnt; i++) u_apb.write(AddrCounters + 12'(4 * i), 0);
  sys_ch = ch;
  u_adc.mark_ch = int'(ch);
  u_adc.new_epoch();
  phase.epoch = u_adc.epoch;
  phase.first_beat = u_axis.rec_data.size();
  phase.seg_log2 = seg_log2;
  phase.pre = pre;
  phase.rec = rec;
  phase.delay = delay;
  phase.ch = ch;
  sys_phases.push_back(phase);
  tb_info($sformatf("layout SEG_LOG2 %0d PRE %0d REC %0d DELAY %0d, TDC channel %0d", seg_log2,
                    pre, rec, delay, ch));
endtask

task automatic sys_enable(bit enable);
  u_apb.write(AddrCtrl, {30'd0, 1'b1, enable});
endtask

task automatic sys_read_all();
  logic [31:0] data;
  u_apb.read(AddrStatus, data);
  u_apb.read(AddrIrqStatus, data);
  for (int i = 0; i < NumCnt; i++) u_apb.read(AddrCounters + 12'(4 * i), data);
endtask

// Waits until every complete record has been sent.
task automatic sys_drain(int limit = 60000);
  int waited;
  waited = 0;
  while ((u_sb.in_pkt || u_sb.model.complete() != 0) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (u_sb.in_pkt || u_sb.model.complete() != 0) tb_error("readout not drained");
  wait_cycles(8);
endtask

// Outcomes of the selected channel's triggers presented from cycle first to last.
function automatic void sys_outcomes(longint first, longint last,
                                     ref longint unsigned count[NumOut]);
  foreach (count[i]) count[i] = 0;
  foreach (u_sb.model.judge_log[i]) begin
    if (u_sb.model.judge_log[i].p < first || u_sb.model.judge_log[i].p > last) continue;
    count[u_sb.model.judge_log[i].outcome]++;
  end
endfunction

function automatic string sys_outcome_text(const ref longint unsigned count[NumOut]);
  string text;
  text = "";
  for (int i = 0; i < NumOut; i++) begin
    if (count[i] != 0) text = {text, $sformatf(" %s %0d", outcome_name(outcome_e'(i)), count[i])};
  end
  return text;
endfunction

// Fails unless every trigger of the window has one of the allowed outcomes.
function automatic void sys_expect_outcomes(string what, longint first, longint last,
                                            logic [NumOut-1:0] allowed,
                                            int unsigned min_accepted);
  longint unsigned count[NumOut];
  sys_outcomes(first, last, count);
  tb_info($sformatf("%s: triggers judged%s", what, sys_outcome_text(count)));
  for (int i = 0; i < NumOut; i++) begin
    if (count[i] != 0 && !allowed[i]) begin
      tb_error($sformatf("%s: %0d triggers judged %s", what, count[i], outcome_name(outcome_e'(i))));
    end
  end
  if (count[OutAccepted] < min_accepted) begin
    tb_error($sformatf("%s: %0d triggers accepted, expected at least %0d", what,
                       count[OutAccepted], min_accepted));
  end
endfunction

// PACKET CHECK
function automatic logic [7:0] sys_sample(int header, int unsigned block, int unsigned beats,
                                          int unsigned index);
  return u_axis.rec_data[header+1+block*beats+index/32][8*(index%32)+:8];
endfunction

function automatic longint sys_signed(longint unsigned value, int unsigned bits);
  return longint'(value << (64 - bits)) >>> (64 - bits);
endfunction

// Error of a timestamp against a true time, in fs.
function automatic real sys_error_fs(logic [71:0] ts, ctdc_sys_pkg::truth_rec_t truth_entry);
  longint cycles;
  cycles = sys_signed({16'd0, ts[71:24]} - {16'd0, truth_entry.cnt}, 48);
  return real'(cycles) * real'(TRefFs) + real'(ts[23:0]) * SysFracFs - real'(truth_entry.phase_fs);
endfunction

// Every packet of a phase: header timestamp, version and channel as on tp_o, the start word and
// offset of the record, every sample against the pattern and the marks, and the record's own
// mark at PRE, or at a neighbour only where the true time lies within the accuracy bound of a
// sample boundary.
function automatic int unsigned sys_check_phase(sys_phase_t phase, int last_beat,
                                                ref int unsigned versions[int unsigned]);
  int unsigned     checked;
  int              i;
  int              found;
  int              own;
  logic [71:0]     ts;
  logic [7:0]      version;
  logic [3:0]      mask;
  int unsigned     beats;
  int unsigned     block;
  longint unsigned t;
  longint unsigned s0;
  real             err;
  real             best;
  real             bound;
  longint          shift;
  longint          boundary_fs;
  longint          position;
  logic [7:0]      seen;
  logic [7:0]      want;
  checked = 0;
  i = phase.first_beat;
  while (i < last_beat) begin
    if (u_axis.rec_user[i] !== 3'b001) begin
      tb_error($sformatf("system: beat %0d is not a header", i));
      return checked;
    end
    ts = u_axis.rec_data[i][71:0];
    version = u_axis.rec_data[i][119:112];
    mask = u_axis.rec_data[i][131:128];
    beats = u_axis.rec_data[i][145:136];
    if (beats != phase.rec / 32 || mask != 4'((1 << AcqCh) - 1)) begin
      tb_error($sformatf("system: header of %018h has mask %b and %0d beats", ts, mask, beats));
      return checked;
    end
    if (i + 1 + AcqCh * beats > last_beat) begin
      tb_error($sformatf("system: packet of %018h cut short", ts));
      return checked;
    end

    // Header against tp_o
    found = -1;
    foreach (sys_events[e]) begin
      if (sys_events[e].event_lane.ts === ts && !sys_events[e].event_lane.ovf
          && sys_events[e].event_lane.ch == 3'(phase.ch)) found = e;
    end
    if (found < 0) begin
      tb_error($sformatf("system: header timestamp %018h never left on tp_o for channel %0d", ts,
                         phase.ch));
    end else if (sys_events[found].event_lane.ver !== version) begin
      tb_error($sformatf("system: header of %018h has version %0d, tp_o %0d", ts, version,
                         sys_events[found].event_lane.ver));
    end
    if (u_axis.rec_data[i][108] !== 1'b1 || u_axis.rec_data[i][111:109] !== 3'(phase.ch)) begin
      tb_error($sformatf("system: header of %018h names source %b channel %0d", ts,
                         u_axis.rec_data[i][108], u_axis.rec_data[i][111:109]));
    end

    // Start word and offset
    t = trigger_sample(ts);
    s0 = (t - phase.pre) & IndexMask;
    if ((s0 >> 5) + longint'(phase.rec / 32) + (s0 % 32 != 0 ? 1 : 0) - 1 > CycMask) sys_wrapped++;
    if (u_axis.rec_data[i][107:103] !== 5'(s0) ||
        u_axis.rec_data[i][96:88] !== 9'((s0 >> 5) % (1 << phase.seg_log2))) begin
      tb_error($sformatf("system: header of %018h has start %0d off %0d for sample %0d", ts,
                         u_axis.rec_data[i][96:88], u_axis.rec_data[i][107:103], t));
    end

    // Every sample, sample PRE being the timestamp's own sample t
    for (int ch = 0; ch < int'(AcqCh); ch++) begin
      for (int index = 0; index < int'(phase.rec); index++) begin
        seen = sys_sample(i, ch, beats, index);
        want = u_adc.sample_in(phase.epoch, (s0 + index) & IndexMask, ch);
        if (seen !== want) begin
          tb_error($sformatf("system: record of %018h, channel %0d sample %0d is %02h, the sample of index %0d is %02h",
                             ts, ch, index, seen, (s0 + index) & IndexMask, want));
          break;
        end
      end
    end

    // The record's own true time, the nearest in time to its timestamp
    own = -1;
    best = 0.0;
    foreach (u_adc.truths[k]) begin
      if (u_adc.truths[k].ovf || u_adc.truths[k].ch != phase.ch) continue;
      if (u_adc.truths[k].epoch != phase.epoch) continue;
      err = sys_error_fs(ts, u_adc.truths[k]);
      if (own < 0 || (err < 0.0 ? -err : err) < (best < 0.0 ? -best : best)) begin
        own = k;
        best = err;
      end
    end
    bound = sys_bound.exists(phase.ch) && sys_bound[phase.ch].exists(32'(version)) ?
        sys_bound[phase.ch][32'(version)] : 0.0;
    if (own < 0) begin
      tb_error($sformatf("system: no true time for the record of %018h", ts));
    end else if ((best < 0.0 ? -best : best) > bound) begin
      tb_error($sformatf("system: timestamp %018h is %.1f fs from its true time, bound %.1f fs",
                         ts, best, bound));
    end else begin
      shift = sys_signed(t - u_adc.truths[own].index, 53);
      boundary_fs = (u_adc.truths[own].phase_fs * 32) % TRefFs;  // 32 x fs past the boundary
      if (shift == -1 && real'(boundary_fs) > 32.0 * bound) begin
        tb_error($sformatf("system: record of %018h starts one sample early, true time %.1f fs past a boundary",
                           ts, real'(boundary_fs) / 32.0));
      end else if (shift == 1 && real'(TRefFs - boundary_fs) > 32.0 * bound) begin
        tb_error($sformatf("system: record of %018h starts one sample late, true time %.1f fs before a boundary",
                           ts, real'(TRefFs - boundary_fs) / 32.0));
      end else if (shift < -1 || shift > 1) begin
        tb_error($sformatf("system: record of %018h is %0d samples from its true time", ts, shift));
      end
      position = longint'(phase.pre) - shift;
      if (position >= 0 && position < longint'(phase.rec)) begin
        for (int ch = 0; ch < int'(AcqCh); ch++) begin
          if (sys_sample(i, ch, beats, position) !== SysMark) begin
            tb_error($sformatf("system: record of %018h, channel %0d has no mark at sample %0d",
                               ts, ch, position));
          end
        end
      end
    end
    if (!versions.exists(32'(version))) versions[32'(version)] = 0;
    versions[32'(version)]++;
    i += 1 + AcqCh * beats;
    checked++;
  end
  return checked;
endfunction

// Checks the packets of every phase, and that each accepted trigger gave one.
task automatic sys_check_all(int unsigned min_packets);
  int unsigned checked;
  int unsigned versions[int unsigned];
  int          last_beat;
  string       text;
  checked = 0;
  foreach (sys_phases[p]) begin
    last_beat = (p == sys_phases.size() - 1) ? u_axis.rec_data.size() : sys_phases[p+1].first_beat;
    checked += sys_check_phase(sys_phases[p], last_beat, versions);
  end
  text = "";
  foreach (versions[v]) text = {text, $sformatf(" version %0d: %0d", v, versions[v])};
  tb_info($sformatf("system: %0d packets checked,%s", checked, text));
  if (checked != u_sb.model.outcome_count[OutAccepted]) begin
    tb_error($sformatf("system: %0d packets for %0d accepted triggers", checked,
                       u_sb.model.outcome_count[OutAccepted]));
  end
  if (checked < min_packets) begin
    tb_error($sformatf("system: %0d packets checked, the test needs %0d", checked, min_packets));
  end
  min_records = min_packets;
endtask

// DUMP AND NUMPY CHECK
// Written at the end of a test: layouts, accuracy bounds, the true times and tp_o events of the
// selected channels, and every beat of the controller's stream.
task automatic sys_dump_check();
  string dir;
  string path;
  string script;
  int    fd;
  int    status;
  int    beat;
  if (!$value$plusargs("DUMPDIR=%s", dir)) dir = "build/sys_dump";
  if (!$value$plusargs("CHECK_SCRIPT=%s", script)) script = "dv/scripts/ctdc_sys_check.py";
  void'($system({"mkdir -p ", dir}));
  path = $sformatf("%s/%s_%0d_%0d.dump", dir, test_name, NumCh, seed);
  fd = $fopen(path, "w");
  if (fd == 0) begin
    tb_error($sformatf("cannot open %s", path));
    return;
  end
  $fwrite(fd, "# system dump of %s, seed %0d\n", test_name, seed);
  $fwrite(fd, "# c tdc_channels adc_channels front_latency insertion_fs t_ref_fs mark(hex)\n");
  $fwrite(fd, "# l first_beat epoch seg_log2 pre rec delay channel\n");
  $fwrite(fd, "# v channel version bound_fs\n");
  $fwrite(fd, "# k cycle epoch channel ovf true_cycle cycle_o(hex) phase_fs\n");
  $fwrite(fd, "# e cycle lane channel version ovf ts(hex)\n");
  $fwrite(fd, "# b beat tuser(bin) tlast tdata(hex, bits 255 to 0)\n");
  $fwrite(fd, "c %0d %0d %0d %0d %0d %02h\n", NumCh, AcqCh, FrontLatency, InsertionFs, TRefFs,
          SysMark);
  foreach (sys_bound[ch]) begin
    foreach (sys_bound[ch][v]) $fwrite(fd, "v %0d %0d %.3f\n", ch, v, sys_bound[ch][v]);
  end
  foreach (u_adc.truths[k]) begin
    $fwrite(fd, "k %0d %0d %0d %0d %0d %012h %0d\n", u_adc.truths[k].seen,
            u_adc.truths[k].epoch, u_adc.truths[k].ch,
            u_adc.truths[k].ovf, u_adc.truths[k].cycle, u_adc.truths[k].cnt,
            u_adc.truths[k].phase_fs);
  end
  foreach (sys_events[e]) begin
    $fwrite(fd, "e %0d %0d %0d %0d %0d %018h\n", sys_events[e].cycle, sys_events[e].lane,
            sys_events[e].event_lane.ch, sys_events[e].event_lane.ver,
            sys_events[e].event_lane.ovf, sys_events[e].event_lane.ts);
  end
  beat = 0;
  foreach (sys_phases[p]) begin
    for (; beat < int'(sys_phases[p].first_beat); beat++) begin
      $fwrite(fd, "b %0d %03b %0d %064h\n", beat, u_axis.rec_user[beat], u_axis.rec_last[beat],
              u_axis.rec_data[beat]);
    end
    $fwrite(fd, "l %0d %0d %0d %0d %0d %0d %0d\n", sys_phases[p].first_beat,
            sys_phases[p].epoch, sys_phases[p].seg_log2,
            sys_phases[p].pre, sys_phases[p].rec, sys_phases[p].delay, sys_phases[p].ch);
  end
  for (; beat < u_axis.rec_data.size(); beat++) begin
    $fwrite(fd, "b %0d %03b %0d %064h\n", beat, u_axis.rec_user[beat], u_axis.rec_last[beat],
            u_axis.rec_data[beat]);
  end
  $fclose(fd);
  status = $system({"python3 ", script, " ", path});
  if (status != 0) begin
    tb_error($sformatf("%s %s failed or could not run (%0d)", script, path, status));
  end else begin
    tb_info($sformatf("%s %s agrees", script, path));
  end
endtask

// TESTS
// A phase of acquisition under traffic: ENABLE, triggers for the given number of cycles, traffic
// stopped, ENABLE low, readout drained, every register read. Returns the first and last cycle in
// which the selected channel's triggers were presented with acquisition settled.
task automatic sys_run(logic [NumCh-1:0] mask, bit groups, int unsigned gap, int unsigned ovf_pct,
                       longint cycles, output longint first, output longint last);
  sys_enable(1'b1);
  wait_cycles(SysSettle);
  first = cyc + 80;
  traffic_start(mask, groups, gap, ovf_pct);
  wait_cycles(int'(cycles));
  traffic_stop();
  last = cyc;
  wait_cycles(40);
  sys_read_all();
  sys_enable(1'b0);
  sys_drain();
  sys_read_all();
endtask

function automatic logic [NumCh-1:0] sys_all();
  return NumCh'((64'd1 << NumCh) - 1);
endfunction

// Nominal bins and the nominal table, single triggers on every channel. Records of 200 words
// then hold the marks of the channel's later triggers, which are busy, a trigger whose
// pre-window reaches back before the next segment is early, and the two segments fill faster
// than they are read, so some triggers are full.
task automatic sys_smoke();
  longint      first;
  longint      last;
  int unsigned ch;
  sys_start(1'b1);
  ch = $urandom % NumCh;
  sys_nominal_bound(ch);
  sys_layout(6, 64 + $urandom % 64, 256, SysDelay, ch);
  sys_run(sys_all(), 1'b0, 100, 0, 12000, first, last);
  sys_expect_outcomes("short records", first, last, NumOut'(1 << OutAccepted), 20);

  sys_layout(8, 32 * 100 + $urandom % 32, 32 * 200, SysDelay, ch);
  sys_run(sys_all(), 1'b0, 100, 0, 12000, first, last);
  sys_expect_outcomes("long records", first, last,
                      NumOut'((1 << OutAccepted) | (1 << OutBusy) | (1 << OutEarly) | (1 << OutFull)),
                      10);
  sys_check_all(30);
  sys_dump_check();
endtask

// Every channel triggers in one cycle with the selected one on each lane in turn, overflow codes
// on every channel, random TREADY on the controller's stream.
task automatic sys_lanes();
  longint          first;
  longint          last;
  int unsigned     ch;
  logic [31:0]     overflow;
  longint unsigned ovf_before;
  sys_start(1'b0);
  ch = $urandom % NumCh;
  sys_load(ch, sys_table(ch, 22), 1);
  sys_layout(6, 32 * ($urandom % 4) + $urandom % 32, 192, SysDelay, ch);
  u_axis.ready_hold = 1'b0;
  u_axis.ready_pct = 70;
  ovf_before = sys_ovf_seen;
  sys_run(sys_all(), 1'b1, 30, 12, 16000 + 2000 * NumCh, first, last);
  sys_expect_outcomes("lanes", first, last, NumOut'((1 << OutAccepted) | (1 << OutOverflow)),
                      8 * NumCh);
  u_apb.read(AddrCounters + 12'(4 * CntOverflow), overflow);
  tb_info($sformatf("OVERFLOW_COUNT %0d, %0d overflow events of channel %0d on tp_o", overflow,
                    sys_ovf_seen - ovf_before, ch));
  if (longint'(overflow) != sys_ovf_seen - ovf_before || overflow == 0) begin
    tb_error($sformatf("OVERFLOW_COUNT %0d, %0d overflow events of channel %0d on tp_o", overflow,
                       sys_ovf_seen - ovf_before, ch));
  end
  for (int lane = 0; lane < int'(NumCh); lane++) begin
    tb_info($sformatf("channel %0d on lane %0d: %0d events", ch, lane, sys_lane_hits[lane]));
    if (sys_lane_hits[lane] == 0) tb_error($sformatf("channel %0d never on lane %0d", ch, lane));
  end
  sys_check_all(8 * NumCh);
  sys_dump_check();
endtask

// A table loaded and swapped in during acquisition: records before the swap carry version 1 and
// after it version 2.
task automatic sys_swap();
  longint          first;
  longint          last;
  int unsigned     ch;
  int unsigned     old_version;
  int unsigned     new_version;
  sys_start(1'b0);
  ch = $urandom % NumCh;
  sys_load(ch, sys_table(ch, 22), 1);
  sys_layout(5, 96, 160, SysDelay, ch);
  sys_enable(1'b1);
  wait_cycles(SysSettle);
  first = cyc + 80;
  traffic_start(sys_all(), 1'b0, 120, 5);
  wait_cycles(3000);
  sys_load(ch, sys_table(ch, 19), 2);
  wait_cycles(6000);
  traffic_stop();
  last = cyc;
  wait_cycles(40);
  sys_read_all();
  sys_enable(1'b0);
  sys_drain();
  sys_read_all();
  sys_expect_outcomes("swap", first, last, NumOut'((1 << OutAccepted) | (1 << OutOverflow)), 40);
  sys_check_all(40);
  old_version = 0;
  new_version = 0;
  foreach (sys_events[e]) begin
    if (sys_events[e].event_lane.ovf) continue;
    if (sys_events[e].event_lane.ver == 8'd1) old_version++;
    if (sys_events[e].event_lane.ver == 8'd2) new_version++;
  end
  tb_info($sformatf("swap: %0d events of version 1 and %0d of version 2", old_version,
                    new_version));
  if (old_version < 10 || new_version < 10) tb_error("swap: too few events on one side of the swap");
  sys_dump_check();
endtask

// The TDC counter loaded a few hundred cycles before 2^48 in each round, so that a record of
// the selected channel holds the wrap, and the ADC cycle numbers follow the same count. Every
// channel triggers after the wrap.
task automatic sys_wrap();
  longint          first;
  longint          last;
  int unsigned     ch;
  longint unsigned load;
  longint unsigned cnt_now;
  longint          wrap_cycle;
  longint          place;
  int unsigned     rounds;
  sys_start(1'b0);
  ch = $urandom % NumCh;
  sys_load(ch, sys_table(ch, 22), 1);
  rounds = 4;
  for (int round = 0; round < int'(rounds); round++) begin
    sys_layout(4 + round % 3, 32 * (1 + round), 32 * (4 + round), SysDelay, ch);
    load = ((64'd1 << 48) - 600 - $urandom % 200) & CycMask;
    tdc_rebase(1'b1, load, 1'b0);
    sys_enable(1'b1);
    wait_cycles(SysSettle);
    first = cyc;
    traffic_start(sys_all() & ~NumCh'(1 << ch), 1'b0, 150, 5);

    // True time of the selected channel's edge a quarter cycle either side of the wrap
    @(negedge clk);
    cnt_now = longint'(cycle_cnt);
    wrap_cycle = cyc + longint'(((64'd1 << 48) - cnt_now) & CycMask);
    place = wrap_cycle * TRefFs + longint'(round - 2) * (TRefFs / 8) + longint'($urandom % 50_000);
    if (!trig_arm[ch] || cyc > wrap_cycle - 40) begin
      tb_error($sformatf("round %0d: channel %0d not armed 40 cycles before the wrap", round, ch));
    end
    u_macro.trig(ch, place / TRefFs, place % TRefFs);
    wait_cycles(int'(wrap_cycle - cyc) + 200);

    // Every channel after the wrap
    traffic_stop();
    traffic_start(sys_all(), 1'b0, 150, 5);
    wait_cycles(1500);
    traffic_stop();
    last = cyc;
    sys_read_all();
    sys_enable(1'b0);
    sys_drain();
    sys_expect_outcomes($sformatf("wrap round %0d", round), first, last,
                        NumOut'((1 << OutAccepted) | (1 << OutOverflow)), 5);
  end
  sys_read_all();
  sys_check_all(5 * rounds);
  tb_info($sformatf("wrap: %0d packets hold the wrap of the count", sys_wrapped));
  if (sys_wrapped < rounds) tb_error($sformatf("wrap: %0d packets across the wrap, expected %0d",
                                                sys_wrapped, rounds));
  sys_dump_check();
endtask

// DELAY = Lt - La + 5 (SysDelay), then two settings too short for the TDC's lag: DELAY 0
// with 16-word segments, where every trigger finds its pre-window overwritten or not yet in a
// fresh segment and is late or early, and a DELAY 12 cycles short with 64-word segments, where
// the record is already written when the trigger is judged and closes at once.
task automatic sys_delay_test();
  longint      first;
  longint      last;
  int unsigned ch;
  sys_start(1'b0);
  ch = $urandom % NumCh;
  sys_load(ch, sys_table(ch, 22), 1);

  sys_layout(6, 32 + $urandom % 64, 128, SysDelay, ch);
  sys_run(sys_all(), 1'b0, 150, 5, 8000, first, last);
  sys_expect_outcomes($sformatf("DELAY %0d", SysDelay), first, last,
                      NumOut'((1 << OutAccepted) | (1 << OutOverflow)), 10);

  sys_layout(4, 32 + $urandom % 64, 128, 0, ch);
  sys_run(sys_all(), 1'b0, 150, 5, 8000, first, last);
  sys_expect_outcomes("DELAY 0", first, last,
                      NumOut'((1 << OutLate) | (1 << OutEarly) | (1 << OutOverflow)), 0);

  sys_layout(6, 32 + $urandom % 64, 128, SysDelay - 12, ch);
  sys_run(sys_all(), 1'b0, 150, 5, 8000, first, last);
  sys_expect_outcomes($sformatf("DELAY %0d", SysDelay - 12), first, last,
                      NumOut'((1 << OutAccepted) | (1 << OutOverflow)), 10);

  sys_check_all(20);
  sys_dump_check();
endtask

task automatic run_sys_test(input string name, inout bit found);
  case (name)
    "sys_smoke": sys_smoke();
    "sys_lanes": sys_lanes();
    "sys_swap": sys_swap();
    "sys_wrap": sys_wrap();
    "sys_delay": sys_delay_test();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
