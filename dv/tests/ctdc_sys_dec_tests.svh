/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

localparam int unsigned SdRing = 64;  // cycles of decimator inputs kept for the output check
localparam int unsigned SdLag = ctdc_dec_ref_pkg::TrigLag;  // L_DT
localparam int unsigned SdSettle = 200;  // cycles after ENABLE before triggers start
localparam longint SdPruneAge = 8192;  // cycles a decimated word is kept for the model
localparam int unsigned SdPruneWords = 256;  // decimated words kept whatever their age
localparam int unsigned SdDecModeBit = 160;  // header field DEC.MODE
localparam int unsigned SdDecKBit = 168;  // header field DEC.K

typedef struct {
  longint             from;  // first presentation cycle under this state
  bit                 enable;
  ctdc_dec_pkg::dec_t dec;
} sd_span_t;

typedef struct {
  bit                       taken;
  ctdc_pkg::tp_lane_t       lanes[ctdc_dec_pkg::MaxTdc];
  ctdc_trig_pkg::trig_rec_t trig;
  ctdc_dec_pkg::ext_t       ext;
} sd_input_t;

typedef struct {
  longint             p;  // presentation cycle at the decimator
  bit                 tdc;
  int unsigned        lane;
  logic [2:0]         ch;
  bit                 ovf;
  logic [71:0]        ts;
  logic [71:0]        ts_out;
  ctdc_dec_pkg::dec_t dec;
  ctdc_dec_pkg::ext_t ext;
  logic [68:0]        sample;  // decimated trigger sample on the extended time base
} sd_conv_t;

typedef struct {
  int unsigned        first_beat;
  longint             first_cycle;
  ctdc_dec_pkg::dec_t dec;
  int unsigned        seg_log2;
  int unsigned        pre;
  int unsigned        rec;
  int unsigned        delay;
  bit                 tdc;
  int unsigned        ch;
  int unsigned        epoch;  // marks of the ADC driver
  bit                 wrap;  // the TDC count passes 2^48 during the phase
  int unsigned        before_wrap;  // packets whose trigger came before the wrap
  int unsigned        after_wrap;
  int unsigned        across_wrap;  // packets whose input samples pass the wrap
} sd_phase_t;

typedef struct {
  longint      cycle;
  logic [47:0] word;
  longint      count;
} sd_run_t;

typedef struct {
  longint word;
  longint cycle;
} sd_kept_t;

// STATE
ctdc_dec_pkg::ext_t sd_ext;  // E after the words presented up to the current cycle
bit                 sd_enable_reg = 1'b0;
ctdc_dec_pkg::dec_t sd_dec_reg;
sd_span_t           sd_spans[$];
sd_input_t          sd_ring[SdRing];
sd_conv_t           sd_convs[$];
sd_phase_t          sd_phases[$];
sd_run_t            sd_runs[$];
sd_kept_t           sd_kept[$];
longint unsigned    sd_lanes = 0;  // converted lanes and records compared
int unsigned        sd_checked = 0;  // packets checked against the full-rate samples
int unsigned        sd_ch = 0;  // TDC channel of the present phase

// Transfer on the decimator's APB
bit                 sd_xfer = 1'b0;
longint             sd_setup;
logic [11:0]        sd_addr;
logic [31:0]        sd_wdata;
logic [3:0]         sd_strb;
bit                 sd_write;

// EXTENDED TIME AND CONVERSION
function automatic logic [63:0] sd_extend(logic [47:0] x, ctdc_dec_pkg::ext_t e);
  logic [47:0] delta;
  if (!e.seen) return {16'd0, x};
  delta = x - e.cycle;
  if (!delta[47] && x < e.cycle) return {e.epoch + 16'd1, x};
  if (delta[47] && x > e.cycle) return {e.epoch - 16'd1, x};
  return {e.epoch, x};
endfunction

function automatic void sd_ext_step(logic [47:0] c);
  logic [47:0] delta;
  if (!sd_ext.seen) begin
    sd_ext.seen = 1'b1;
    sd_ext.epoch = '0;
  end else begin
    delta = c - sd_ext.cycle;
    if (!delta[47] && c < sd_ext.cycle) sd_ext.epoch = sd_ext.epoch + 16'd1;
    else if (delta[47] && c > sd_ext.cycle) sd_ext.epoch = sd_ext.epoch - 16'd1;
  end
  sd_ext.cycle = c;
endfunction

// The decimated sample that a converted timestamp names, kept on the extended time base so that
// its input samples can be found whatever the wrap count.
function automatic logic [68:0] sd_trigger_sample(ctdc_dec_pkg::dec_t dec, logic [71:0] ts,
                                                  ctdc_dec_pkg::ext_t e);
  logic [71:0] a;
  logic [87:0] t;
  logic [68:0] index;
  int unsigned k;
  k = int'(dec.k);
  a = ts;
  if (dec.mode == ctdc_dec_pkg::DecBoxcar) a = ts - (((72'd1 << k) - 72'd1) << 18);
  t = {sd_extend(a[71:24], e), a[23:0]};
  index = 69'(t >> 19);
  if (dec.mode == ctdc_dec_pkg::DecPeak) return (index >> (k + 1)) << 1;
  return index >> k;
endfunction

function automatic sd_span_t sd_state_at(longint p);
  sd_span_t state;
  state.from = 0;
  state.enable = 1'b0;
  state.dec = '0;
  foreach (sd_spans[i]) if (sd_spans[i].from <= p) state = sd_spans[i];
  return state;
endfunction

function automatic void sd_clear_state();
  sd_ext = '0;
  sd_enable_reg = 1'b0;
  sd_dec_reg = '0;
  sd_spans.delete();
  sd_xfer = 1'b0;
  foreach (sd_ring[i]) sd_ring[i].taken = 1'b0;
endfunction

// DECIMATOR WATCH
// Follows the settings written through the decimator's APB, tracks E from its input words and
// checks every converted lane and record on its outputs L_DT cycles after presentation.
function automatic void sd_watch_apb();
  logic [11:0] word_addr;
  if (dec_psel === 1'b1 && dec_penable === 1'b0) begin
    sd_xfer = 1'b1;
    sd_setup = cyc;
    sd_addr = dec_paddr;
    sd_wdata = dec_pwdata;
    sd_strb = dec_pstrb;
    sd_write = dec_pwrite;
  end
  if (sd_xfer && dec_psel === 1'b1 && dec_penable === 1'b1 && dec_pready === 1'b1) begin
    sd_xfer = 1'b0;
    word_addr = {sd_addr[11:2], 2'b00};
    if (sd_write && dec_pslverr === 1'b0 && sd_strb[0]) begin
      if (word_addr == ctdc_dec_ref_pkg::AddrCtrl && sd_wdata[0] != sd_enable_reg) begin
        sd_span_t span;
        sd_enable_reg = sd_wdata[0];
        span.from = sd_setup + 1;
        span.enable = sd_enable_reg;
        span.dec = sd_dec_reg;
        sd_spans.push_back(span);
      end
      if (word_addr == ctdc_dec_ref_pkg::AddrMode) begin
        sd_dec_reg.mode = ctdc_dec_pkg::dec_mode_e'(sd_wdata[1:0]);
      end
      if (word_addr == ctdc_dec_ref_pkg::AddrK) sd_dec_reg.k = sd_wdata[4:0];
    end
  end
endfunction

function automatic ctdc_pkg::tp_lane_t sd_lane_out(ctdc_pkg::tp_lane_t lane, sd_span_t state,
                                                   ctdc_dec_pkg::ext_t e);
  ctdc_pkg::tp_lane_t result;
  if (lane.valid !== 1'b1 || !state.enable) return '0;
  result = lane;
  result.ts = ctdc_dec_ref_pkg::dec_ref_convert(state.dec, lane.ts, e);
  return result;
endfunction

function automatic ctdc_trig_pkg::trig_rec_t sd_rec_out(ctdc_trig_pkg::trig_rec_t rec,
                                                        sd_span_t state, ctdc_dec_pkg::ext_t e);
  ctdc_trig_pkg::trig_rec_t result;
  if (rec.valid !== 1'b1 || !state.enable) return '0;
  result = rec;
  result.ts = ctdc_dec_ref_pkg::dec_ref_convert(state.dec, rec.ts, e);
  return result;
endfunction

function automatic void sd_log(longint p, bit tdc, int unsigned lane, logic [2:0] ch, bit ovf,
                               logic [71:0] ts, logic [71:0] ts_out, sd_span_t state,
                               ctdc_dec_pkg::ext_t e);
  sd_conv_t entry;
  entry.p = p;
  entry.tdc = tdc;
  entry.lane = lane;
  entry.ch = ch;
  entry.ovf = ovf;
  entry.ts = ts;
  entry.ts_out = ts_out;
  entry.dec = state.dec;
  entry.ext = e;
  entry.sample = sd_trigger_sample(state.dec, ts, e);
  sd_convs.push_back(entry);
endfunction

// Compares the outputs of cycle e with the inputs presented in cycle e - L_DT.
function automatic void sd_check_outputs(longint e);
  longint                   p;
  sd_span_t                 state;
  ctdc_pkg::tp_lane_t       want;
  ctdc_trig_pkg::trig_rec_t want_rec;
  p = e - longint'(SdLag);
  if (p < 0 || !sd_ring[p%SdRing].taken) return;
  state = sd_state_at(p);
  for (int lane = 0; lane < int'(NumCh); lane++) begin
    want = sd_lane_out(sd_ring[p%SdRing].lanes[lane], state, sd_ring[p%SdRing].ext);
    if (dec_tp[lane] !== want) begin
      tb_error($sformatf("decimator tp_o lane %0d: %0d %0d ch %0d ver %0d ts %018h, expected %0d %0d ch %0d ver %0d ts %018h (presented in cycle %0d)",
                         lane, dec_tp[lane].valid, dec_tp[lane].ovf, dec_tp[lane].ch,
                         dec_tp[lane].ver, dec_tp[lane].ts, want.valid, want.ovf, want.ch,
                         want.ver, want.ts, p));
    end
    if (want.valid) begin
      sd_lanes++;
      sd_log(p, 1'b1, lane, want.ch, want.ovf, sd_ring[p%SdRing].lanes[lane].ts, want.ts, state,
             sd_ring[p%SdRing].ext);
    end
  end
  want_rec = sd_rec_out(sd_ring[p%SdRing].trig, state, sd_ring[p%SdRing].ext);
  if (dec_trig !== want_rec) begin
    tb_error($sformatf("decimator trig_o: %0d ts %018h, expected %0d ts %018h (presented in cycle %0d)",
                       dec_trig.valid, dec_trig.ts, want_rec.valid, want_rec.ts, p));
  end
  if (want_rec.valid) begin
    sd_lanes++;
    sd_log(p, 1'b0, 0, '0, 1'b0, sd_ring[p%SdRing].trig.ts, want_rec.ts, state,
           sd_ring[p%SdRing].ext);
  end
endfunction

always @(posedge clk or negedge rst_n) begin
  sd_run_t run;
  if (!rst_n) begin
    sd_clear_state();
  end else if (cyc >= 0) begin
    sd_watch_apb();

    // E after the word of this cycle, which is the E of this cycle's triggers
    if (adc_valid === 1'b1) begin
      sd_ext_step(adc_cycle);
      if (sd_runs.size() != 0 && sd_runs[$].cycle + sd_runs[$].count == cyc
          && sd_runs[$].word + 48'(sd_runs[$].count) == adc_cycle) begin
        sd_runs[$].count++;
      end else begin
        run.cycle = cyc;
        run.word = adc_cycle;
        run.count = 1;
        sd_runs.push_back(run);
      end
    end
    sd_ring[cyc%SdRing].taken = 1'b1;
    for (int lane = 0; lane < int'(ctdc_dec_pkg::MaxTdc); lane++) begin
      sd_ring[cyc%SdRing].lanes[lane] = (lane < int'(NumCh)) ? tp[lane] : '0;
    end
    sd_ring[cyc%SdRing].trig = eng_trig;
    sd_ring[cyc%SdRing].ext = sd_ext;
    sd_check_outputs(cyc);
  end
end

// DECIMATED WORDS KEPT FOR THE CONTROLLER'S MODEL
// The model keeps every presented sample to predict the beats. Old words are dropped once they
// are both older than the prune age and further back than the kept word count, which a record
// of the slowest decimation still needs.
always @(posedge clk) begin
  sd_kept_t        entry;
  longint unsigned base;
  if (rst_n && cyc >= 0) begin
    if (dec_valid === 1'b1) begin
      entry.word = longint'(dec_cycle);
      entry.cycle = cyc;
      sd_kept.push_back(entry);
    end
    while (sd_kept.size() > SdPruneWords && sd_kept[0].cycle < cyc - SdPruneAge) begin
      base = longint'(sd_kept[0].word) << 5;
      for (int ch = 0; ch < int'(AcqCh); ch++) begin
        if (presented.exists(ch)) begin
          for (int lane = 0; lane < 32; lane++) presented[ch].delete((base + lane) & IndexMask);
        end
      end
      void'(sd_kept.pop_front());
    end
  end
end

// TDC TRAFFIC
// A channel gets its next edge only after its arm has fallen and risen again.
bit               sd_traffic = 1'b0;
logic [NumCh-1:0] sd_mask = '0;
int unsigned      sd_gap = 200;
int unsigned      sd_ovf_pct = 0;
bit               sd_placed[NumCh];
longint           sd_next[NumCh];

// Places an edge in cycle e, at a phase after its start, through the true time the macro takes.
function automatic void sd_edge(int ch, longint e, longint phase_fs, bit ovf);
  longint true_fs;
  true_fs = e * TRefFs + phase_fs - InsertionFs;
  u_macro.trig(ch, true_fs / TRefFs, true_fs % TRefFs, -1, ovf);
  sd_placed[ch] = 1'b1;
endfunction

always @(posedge clk) begin
  if (rst_n && cyc >= 0) begin
    for (int ch = 0; ch < int'(NumCh); ch++) begin
      if (!trig_arm[ch]) sd_placed[ch] = 1'b0;
      if (!sd_traffic || !sd_mask[ch] || !trig_arm[ch] || sd_placed[ch] || cyc < sd_next[ch]) begin
        continue;
      end
      sd_edge(ch, cyc + 4, longint'($urandom % 32'(TRefFs)), ($urandom % 100) < sd_ovf_pct);
      sd_next[ch] = cyc + longint'($urandom % (sd_gap + 1));
    end
  end
end

task automatic sd_traffic_start(logic [NumCh-1:0] mask, int unsigned gap, int unsigned ovf_pct);
  sd_mask = mask;
  sd_gap = gap;
  sd_ovf_pct = ovf_pct;
  for (int ch = 0; ch < int'(NumCh); ch++) sd_next[ch] = cyc + longint'($urandom % (gap + 1));
  sd_traffic = 1'b1;
endtask

// Stops placing edges and waits stop_at every placed edge has left the decimator.
task automatic sd_traffic_stop();
  sd_traffic = 1'b0;
  wait_cycles(12);
  while (!u_macro.idle() || u_tdc_sb.in_flight() != 0) @(posedge clk);
  wait_cycles(SdLag + 4);
endtask

function automatic logic [NumCh-1:0] sd_all();
  return NumCh'((64'd1 << NumCh) - 1);
endfunction

// START
task automatic sd_rebase(bit load_cnt, longint unsigned cnt);
  logic [31:0] status;
  longint      start;
  u_tdc_apb.write(ctdc_ref_pkg::RegOffsetFrac, 32'(InsertionTs[23:0]));
  u_tdc_apb.write(ctdc_ref_pkg::RegOffsetLo, InsertionTs[55:24]);
  u_tdc_apb.write(ctdc_ref_pkg::RegOffsetHi, 32'(InsertionTs[71:56]));
  u_tdc_apb.write(ctdc_ref_pkg::RegCntLoadLo, cnt[31:0]);
  u_tdc_apb.write(ctdc_ref_pkg::RegCntLoadHi, 32'(cnt[47:32]));
  u_tdc_apb.write(ctdc_ref_pkg::RegRebase, {30'd0, load_cnt, 1'b1});
  start = cyc;
  do begin
    u_tdc_apb.read(ctdc_ref_pkg::RegStatus, status);
    if (cyc > start + 2000) begin
      tb_error("TDC rebase still busy");
      break;
    end
  end while (status[ctdc_ref_pkg::StatusRebaseBusy]);
endtask

// Resets every block, waits for the TDC's initialization, sets its insertion offset and starts
// the ADC words. Nominal bins and the nominal table, so the TDC stamps the true times to 2 ps.
task automatic sd_start();
  logic [31:0] status;
  tb_reset();
  u_macro.set_nominal(1'b1);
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
  u_dec_apb.read_check(ctdc_dec_ref_pkg::AddrId, ctdc_dec_ref_pkg::DecIdValue);
  sd_rebase(1'b0, 0);
  u_tdc_apb.write(ctdc_ref_pkg::RegTrigEn, 32'(sd_all()));
  u_apb.write(AddrIrqEnable, 32'hF);
  u_eng_apb.write(ctdc_trig_pkg::RegLevelA, 32'd128);
endtask

// PHASES
// Sets the decimator and the controller to one DEC and layout while both are disabled and the
// readout is drained, clears the controller's records and counters, and enables both.
task automatic sd_phase_begin(ctdc_dec_pkg::dec_mode_e mode, int unsigned k, bit tdc,
                              int unsigned ch, int unsigned seg_log2, int unsigned pre,
                              int unsigned rec);
  sd_phase_t          phase;
  ctdc_dec_pkg::dec_t dec;
  dec.mode = mode;
  dec.k = 5'(k);
  u_dec_apb.write(ctdc_dec_ref_pkg::AddrMode, 32'(mode));
  u_dec_apb.write(ctdc_dec_ref_pkg::AddrK, 32'(k));
  u_dec_apb.read_check(ctdc_dec_ref_pkg::AddrMode, 32'(mode));
  u_dec_apb.read_check(ctdc_dec_ref_pkg::AddrK, 32'(k));
  u_apb.write(AddrSegLog2, 32'(seg_log2));
  u_apb.write(AddrPre, 32'(pre));
  u_apb.write(AddrRec, 32'(rec));
  u_apb.write(AddrRecCount, 0);
  u_apb.write(AddrDelay, 32'(tdc ? TdcDelay : EngDelay));
  u_apb.write(AddrTrigSrc, {21'd0, 3'(ch), 7'd0, tdc});
  u_apb.write(AddrDec, {19'd0, 5'(k), 6'd0, 2'(mode)});
  u_apb.read_check(AddrDec, {19'd0, 5'(k), 6'd0, 2'(mode)});
  u_apb.write(AddrCmd, 32'h1);
  for (int i = 0; i < NumCnt; i++) u_apb.write(AddrCounters + 12'(4 * i), 0);
  for (int i = 0; i < ctdc_dec_ref_pkg::NumCnt; i++) begin
    u_dec_apb.write(ctdc_dec_ref_pkg::AddrCounters + 12'(4 * i), 0);
  end
  sd_ch = ch;
  u_adc.mark_ch = int'(ch);
  phase.first_beat = u_axis.rec_data.size();
  phase.first_cycle = cyc;
  phase.dec = dec;
  phase.seg_log2 = seg_log2;
  phase.pre = pre;
  phase.rec = rec;
  phase.delay = tdc ? TdcDelay : EngDelay;
  phase.tdc = tdc;
  phase.ch = ch;
  phase.epoch = u_adc.epoch;
  phase.wrap = 1'b0;
  phase.before_wrap = 0;
  phase.after_wrap = 0;
  phase.across_wrap = 0;
  sd_phases.push_back(phase);
  tb_info($sformatf("phase %0d: mode %0d k %0d, SEG_LOG2 %0d PRE %0d REC %0d DELAY %0d, source %s",
                    sd_phases.size() - 1, mode, k, seg_log2, pre, rec, phase.delay,
                    tdc ? $sformatf("TDC channel %0d", ch) : "engine"));
  u_dec_apb.write(ctdc_dec_ref_pkg::AddrCtrl, 32'h1);
  u_apb.write(AddrCtrl, 32'h3);
endtask

task automatic sd_read_all();
  logic [31:0] data;
  u_apb.read(AddrStatus, data);
  u_apb.read(AddrIrqStatus, data);
  for (int i = 0; i < NumCnt; i++) u_apb.read(AddrCounters + 12'(4 * i), data);
  u_dec_apb.read(ctdc_dec_ref_pkg::AddrStatus, data);
  u_dec_apb.read(ctdc_dec_ref_pkg::AddrIrqStatus, data);
  for (int i = 0; i < ctdc_dec_ref_pkg::NumCnt; i++) begin
    u_dec_apb.read(ctdc_dec_ref_pkg::AddrCounters + 12'(4 * i), data);
  end
endtask

// Waits stop_at every complete record has been sent.
task automatic sd_drain(int limit = 60000);
  int waited;
  waited = 0;
  while ((u_sb.in_pkt || u_sb.model.complete() != 0) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (u_sb.in_pkt || u_sb.model.complete() != 0) tb_error("readout not drained");
endtask

// Disables the controller, then the decimator, once the open record has had time to close, and
// checks the outcomes of the phase's triggers.
task automatic sd_phase_end(longint unsigned base_count[NumOut], longint unsigned packets_before,
                            int unsigned min_packets, longint close_wait);
  longint unsigned count[NumOut];
  longint unsigned packets;
  string           text;
  wait_cycles(int'(close_wait));
  sd_read_all();
  u_apb.write(AddrCtrl, 32'h2);
  sd_drain();
  u_dec_apb.write(ctdc_dec_ref_pkg::AddrCtrl, 32'h0);
  u_eng_apb.write(ctdc_trig_pkg::RegCtrl, 32'h0);
  wait_cycles(SdLag + 4);
  sd_read_all();
  text = "";
  for (int i = 0; i < NumOut; i++) begin
    count[i] = u_sb.model.outcome_count[i] - base_count[i];
    text = {text, $sformatf(" %s %0d", outcome_name(outcome_e'(i)), count[i])};
  end
  packets = u_sb.records - packets_before;
  tb_info($sformatf("phase %0d: judged%s, %0d packets", sd_phases.size() - 1, text, packets));
  foreach (count[i]) begin
    if ((i == OutBroken || i == OutRange || i == OutLate) && count[i] != 0) begin
      tb_error($sformatf("phase %0d: %0d triggers %s on an unbroken stream", sd_phases.size() - 1,
                         count[i], outcome_name(outcome_e'(i))));
    end
  end
  if (packets < min_packets) begin
    tb_error($sformatf("phase %0d: %0d packets, the phase needs %0d", sd_phases.size() - 1,
                       packets, min_packets));
  end
endtask

// A phase with TDC triggers: the selected channel's edges among those of every channel, stop_at
// enough packets have been read or the cycle limit is reached.
task automatic sd_phase_tdc(ctdc_dec_pkg::dec_mode_e mode, int unsigned k, int unsigned seg_log2,
                            int unsigned pre, int unsigned rec, int unsigned packets,
                            longint limit);
  longint unsigned base_count[NumOut];
  longint unsigned packets_before;
  longint          stop_at;
  int unsigned     ch;
  int unsigned     words;
  ch = $urandom % NumCh;
  sd_phase_begin(mode, k, 1'b1, ch, seg_log2, pre, rec);
  wait_cycles(SdSettle + 2 * (1 << k));
  foreach (base_count[i]) base_count[i] = u_sb.model.outcome_count[i];
  packets_before = u_sb.records;
  sd_traffic_start(sd_all(), 100 + 4 * (1 << k), 5);
  stop_at = cyc + limit;
  while (cyc < stop_at && u_sb.records < packets_before + packets) @(posedge clk);
  sd_traffic_stop();
  words = rec / 32 + 2;
  sd_phase_end(base_count, packets_before, packets, longint'(words) * longint'(1 << k) + 200);
endtask

// A phase with the trigger engine's records: edges of ADC channel 0 across the threshold, with a
// holdoff that leaves room for a record between them, and TDC traffic beside them.
task automatic sd_phase_engine(ctdc_dec_pkg::dec_mode_e mode, int unsigned k,
                               int unsigned seg_log2, int unsigned pre, int unsigned rec,
                               int unsigned packets, longint limit);
  longint unsigned base_count[NumOut];
  longint unsigned packets_before;
  longint          stop_at;
  int unsigned     words;
  words = rec / 32 + 2;
  sd_phase_begin(mode, k, 1'b0, 0, seg_log2, pre, rec);
  wait_cycles(SdSettle + 2 * (1 << k));
  foreach (base_count[i]) base_count[i] = u_sb.model.outcome_count[i];
  packets_before = u_sb.records;
  u_eng_apb.write(ctdc_trig_pkg::RegHoldoff, 32 * (words + 2) * (1 << k) + 32 * ($urandom % 40));
  u_eng_apb.write(ctdc_trig_pkg::RegApply, 32'h1);
  u_eng_apb.write(ctdc_trig_pkg::RegCtrl, 32'h1);
  sd_traffic_start(sd_all(), 300, 5);
  stop_at = cyc + limit;
  while (cyc < stop_at && u_sb.records < packets_before + packets) @(posedge clk);
  u_eng_apb.write(ctdc_trig_pkg::RegCtrl, 32'h0);
  sd_traffic_stop();
  sd_phase_end(base_count, packets_before, packets, longint'(words) * longint'(1 << k) + 200);
endtask

// A k = 16 phase. The TDC counter is loaded a little before an interval boundary so the first
// decimated word comes soon, and the selected channel's edge is placed in the first input words
// of the interval after it, so its record is one word long and follows the first word.
task automatic sd_phase_slow(ctdc_dec_pkg::dec_mode_e mode);
  longint unsigned base_count[NumOut];
  longint unsigned packets_before;
  longint unsigned cnt_now;
  longint unsigned load;
  longint          boundary;
  int unsigned     ch;
  longint          D;
  D = 64'd1 << 16;
  ch = $urandom % NumCh;
  sd_phase_begin(mode, 16, 1'b1, ch, 3, 0, 32);
  foreach (base_count[i]) base_count[i] = u_sb.model.outcome_count[i];
  packets_before = u_sb.records;
  @(negedge clk);
  cnt_now = longint'(cycle_cnt);
  load = ((cnt_now + 2 * D) & ~(D - 1)) - 400;
  sd_rebase(1'b1, load);

  // Cycle in which the count reads the boundary after the first whole interval
  @(negedge clk);
  cnt_now = longint'(cycle_cnt);
  boundary = cyc + longint'(((load + 400 + D) - cnt_now) & CycMask);
  sd_traffic_start(sd_all() & ~NumCh'(1 << ch), 3000, 0);
  while (cyc < boundary - 200) @(posedge clk);
  if (!trig_arm[ch]) tb_error($sformatf("channel %0d not armed before the interval boundary", ch));
  sd_edge(int'(ch), boundary + 40, longint'($urandom % 32'(TRefFs)), 1'b0);
  while (cyc < boundary + D + 400 && u_sb.records == packets_before) @(posedge clk);
  sd_traffic_stop();
  sd_phase_end(base_count, packets_before, 1, 200);
endtask

// A phase across the 48-bit wrap. The TDC count is loaded a little before 2^48, a step that E
// takes as a step back across the wrap, so the wrap count is 0xFFFF until the count wraps and 0
// after it. The selected channel's edges are placed on both sides of the wrap. The one placed in
// cycle 4 after it has its true time 1.5 to 2.5 cycles after the wrap, because the macro's edges
// come the insertion offset after their true times, so its pre-window holds input samples from
// before the wrap.
task automatic sd_phase_wrap(ctdc_dec_pkg::dec_mode_e mode, int unsigned k);
  longint unsigned base_count[NumOut];
  longint unsigned packets_before;
  longint unsigned cnt_now;
  longint unsigned load;
  longint          wrap_cycle;
  longint          offsets[$];
  int unsigned     ch;
  int unsigned     pre;
  ch = $urandom % NumCh;
  pre = 96 + 2 * ($urandom % 8);

  // Each load passes the same counts again, so the marks of each phase are kept apart.
  u_adc.new_epoch();
  sd_phase_begin(mode, k, 1'b1, ch, 5, pre, 160);
  sd_phases[$].wrap = 1'b1;
  load = ((64'd1 << 48) - 3000 - $urandom % 300) & CycMask;
  sd_rebase(1'b1, load);
  @(negedge clk);
  cnt_now = longint'(cycle_cnt);
  wrap_cycle = cyc + longint'(((64'd1 << 48) - cnt_now) & CycMask);
  wait_cycles(SdSettle + 2 * (1 << k));
  foreach (base_count[i]) base_count[i] = u_sb.model.outcome_count[i];
  packets_before = u_sb.records;
  sd_traffic_start(sd_all() & ~NumCh'(1 << ch), 200, 5);
  offsets = '{-1500, -800, 4, 900, 1700};
  foreach (offsets[i]) begin
    while (cyc < wrap_cycle + offsets[i] - 30) @(posedge clk);
    if (!trig_arm[ch]) tb_error($sformatf("channel %0d not armed for its edge near the wrap", ch));
    sd_edge(int'(ch), wrap_cycle + offsets[i], longint'($urandom % 32'(TRefFs)), 1'b0);
  end
  wait_cycles(400);
  sd_traffic_stop();
  sd_phase_end(base_count, packets_before, offsets.size(), 6 * (1 << k) + 200);
endtask

// PACKET CHECK
function automatic logic [7:0] sd_beat_sample(int header, int unsigned block, int unsigned beats,
                                              int unsigned index);
  return u_axis.rec_data[header+1+block*beats+index/32][8*(index%32)+:8];
endfunction

// Every packet of a phase: its header against a converted trigger of the phase's source, the
// DEC field, start and offset, and every sample against the decimation of the full-rate samples
// from its converted trigger sample on. The full-rate samples of each record go to the sample
// file for the NumPy check.
function automatic int unsigned sd_check_phase(int p, int last_beat, int dump_fd, int bin_fd,
                                               ref longint unsigned bin_bytes);
  sd_phase_t       phase;
  int unsigned     checked;
  int              i;
  int              found;
  logic [71:0]     ts;
  logic [3:0]      mask;
  int unsigned     beats;
  int unsigned     d;
  int unsigned     span;
  logic [68:0]     s0;
  longint unsigned first_index;
  longint unsigned t;
  byte unsigned    full[];
  byte unsigned    part[];
  logic [7:0]      seen;
  logic [7:0]      want;
  logic [31:0]     packed_word;
  phase = sd_phases[p];
  checked = 0;
  i = phase.first_beat;
  d = 1 << phase.dec.k;
  span = (phase.dec.mode == ctdc_dec_pkg::DecPeak) ? 2 * d : d;
  while (i < last_beat) begin
    if (u_axis.rec_user[i] !== 3'b001) begin
      tb_error($sformatf("phase %0d: beat %0d is not a header", p, i));
      return checked;
    end
    ts = u_axis.rec_data[i][71:0];
    mask = u_axis.rec_data[i][131:128];
    beats = u_axis.rec_data[i][145:136];
    if (beats != phase.rec / 32 || mask != 4'((1 << AcqCh) - 1)) begin
      tb_error($sformatf("phase %0d: header of %018h has mask %b and %0d beats", p, ts, mask,
                         beats));
      return checked;
    end
    if (i + 1 + AcqCh * beats > last_beat) begin
      tb_error($sformatf("phase %0d: packet of %018h cut short", p, ts));
      return checked;
    end
    if (u_axis.rec_data[i][SdDecModeBit+:2] !== 2'(phase.dec.mode)
        || u_axis.rec_data[i][SdDecKBit+:5] !== phase.dec.k) begin
      tb_error($sformatf("phase %0d: header of %018h carries DEC mode %0d k %0d", p, ts,
                         u_axis.rec_data[i][SdDecModeBit+:2], u_axis.rec_data[i][SdDecKBit+:5]));
    end
    if (u_axis.rec_data[i][108] !== phase.tdc
        || u_axis.rec_data[i][111:109] !== (phase.tdc ? 3'(phase.ch) : 3'd0)) begin
      tb_error($sformatf("phase %0d: header of %018h names source %b channel %0d", p, ts,
                         u_axis.rec_data[i][108], u_axis.rec_data[i][111:109]));
    end

    // Header against the converted triggers of the phase
    found = -1;
    foreach (sd_convs[e]) begin
      if (sd_convs[e].p < phase.first_cycle || sd_convs[e].ts_out !== ts) continue;
      if (sd_convs[e].tdc != phase.tdc || sd_convs[e].dec != phase.dec) continue;
      if (phase.tdc && (sd_convs[e].ch != 3'(phase.ch) || sd_convs[e].ovf)) continue;
      found = e;
    end
    if (found < 0) begin
      tb_error($sformatf("phase %0d: header timestamp %018h is no converted trigger of the source",
                         p, ts));
      i += 1 + AcqCh * beats;
      continue;
    end
    t = trigger_sample(ts);
    if (t !== 53'(sd_convs[found].sample)) begin
      tb_error($sformatf("phase %0d: header %018h names sample %0d, its trigger %0d", p, ts, t,
                         53'(sd_convs[found].sample)));
    end

    // Start word and offset
    s0 = sd_convs[found].sample - 69'(phase.pre);
    if (u_axis.rec_data[i][107:103] !== 5'(s0) ||
        u_axis.rec_data[i][96:88] !== 9'((53'(s0) >> 5) % (1 << phase.seg_log2))) begin
      tb_error($sformatf("phase %0d: header of %018h has start %0d off %0d for sample %0d", p, ts,
                         u_axis.rec_data[i][96:88], u_axis.rec_data[i][107:103], t));
    end

    // Every sample against its decimation
    first_index = 64'(s0 * 69'(d)) & IndexMask;
    if (phase.wrap) begin
      if (sd_convs[found].ext.epoch == 16'h0000) sd_phases[p].after_wrap++;
      else sd_phases[p].before_wrap++;
      if (first_index + longint'(phase.rec * d) > IndexMask) sd_phases[p].across_wrap++;
    end
    full = new[phase.rec * d];
    part = new[span];
    for (int ch = 0; ch < int'(AcqCh); ch++) begin
      for (int n = 0; n < int'(phase.rec * d); n++) begin
        full[n] = u_adc.sample_in(phase.epoch, (first_index + longint'(n)) & IndexMask, ch);
      end
      for (int index = 0; index < int'(phase.rec); index++) begin
        if (phase.dec.mode == ctdc_dec_pkg::DecPeak) begin
          for (int n = 0; n < int'(span); n++) part[n] = full[(index & ~1) * d + n];
        end else begin
          for (int n = 0; n < int'(span); n++) part[n] = full[index * d + n];
        end
        want = ctdc_dec_ref_pkg::dec_ref_reduce(phase.dec.mode, phase.dec.k, index % 2 == 1, part);
        seen = sd_beat_sample(i, ch, beats, index);
        if (seen !== want) begin
          tb_error($sformatf("phase %0d: record of %018h, channel %0d sample %0d is %02h, its decimation is %02h",
                             p, ts, ch, index, seen, want));
          break;
        end
      end

      // Full-rate samples, four to a little-endian word
      $fwrite(dump_fd, "s %0d %0d %0d %0d %0d\n", i, ch, first_index, phase.rec * d, bin_bytes);
      for (int n = 0; n < int'(phase.rec * d); n += 4) begin
        packed_word = {full[n+3], full[n+2], full[n+1], full[n]};
        $fwrite(bin_fd, "%u", packed_word);
      end
      bin_bytes += longint'(phase.rec * d);
    end
    i += 1 + AcqCh * beats;
    checked++;
  end
  return checked;
endfunction

// Checks the packets of every phase, writes the dump and runs the NumPy check on it.
task automatic sd_check_all(int unsigned min_packets);
  string           dir;
  string           path;
  string           bin_path;
  string           script;
  int              dump_fd;
  int              bin_fd;
  int              status;
  int              last_beat;
  int              beat;
  longint unsigned bin_bytes;
  if (!$value$plusargs("DUMPDIR=%s", dir)) dir = "build/sys_dec_dump";
  if (!$value$plusargs("CHECK_SCRIPT=%s", script)) script = "dv/scripts/ctdc_sys_dec_check.py";
  void'($system({"mkdir -p ", dir}));
  path = $sformatf("%s/%s_%0d_%0d.dump", dir, test_name, NumCh, seed);
  bin_path = $sformatf("%s/%s_%0d_%0d.bin", dir, test_name, NumCh, seed);
  dump_fd = $fopen(path, "w");
  bin_fd = $fopen(bin_path, "wb");
  if (dump_fd == 0 || bin_fd == 0) begin
    tb_error($sformatf("cannot open %s or %s", path, bin_path));
    return;
  end
  $fwrite(dump_fd, "# system dump of %s with the decimator, seed %0d\n", test_name, seed);
  $fwrite(dump_fd, "# c tdc_channels adc_channels sample_file\n");
  $fwrite(dump_fd, "# l first_beat first_cycle mode k seg_log2 pre rec tdc channel\n");
  $fwrite(dump_fd, "# n from_cycle enable mode k (decimator ENABLE and setting)\n");
  $fwrite(dump_fd, "# w first_cycle first_adc_cycle(hex) count (contiguous full-rate words)\n");
  $fwrite(dump_fd, "# t cycle tdc lane channel ovf ts(hex) (valid inputs of the decimator)\n");
  $fwrite(dump_fd, "# b beat tuser(bin) tlast tdata(hex, bits 255 to 0)\n");
  $fwrite(dump_fd, "# s header_beat adc_channel first_index count byte_offset\n");
  $fwrite(dump_fd, "c %0d %0d %s\n", NumCh, AcqCh, bin_path);
  foreach (sd_spans[i]) begin
    $fwrite(dump_fd, "n %0d %0d %0d %0d\n", sd_spans[i].from, sd_spans[i].enable,
            sd_spans[i].dec.mode, sd_spans[i].dec.k);
  end
  foreach (sd_runs[i]) begin
    $fwrite(dump_fd, "w %0d %012h %0d\n", sd_runs[i].cycle, sd_runs[i].word, sd_runs[i].count);
  end
  foreach (sd_convs[e]) begin
    $fwrite(dump_fd, "t %0d %0d %0d %0d %0d %018h\n", sd_convs[e].p, sd_convs[e].tdc,
            sd_convs[e].lane, sd_convs[e].ch, sd_convs[e].ovf, sd_convs[e].ts);
  end
  foreach (sd_phases[p]) begin
    $fwrite(dump_fd, "l %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", sd_phases[p].first_beat,
            sd_phases[p].first_cycle, sd_phases[p].dec.mode, sd_phases[p].dec.k,
            sd_phases[p].seg_log2, sd_phases[p].pre, sd_phases[p].rec, sd_phases[p].tdc,
            sd_phases[p].ch);
  end
  for (beat = 0; beat < u_axis.rec_data.size(); beat++) begin
    $fwrite(dump_fd, "b %0d %03b %0d %064h\n", beat, u_axis.rec_user[beat], u_axis.rec_last[beat],
            u_axis.rec_data[beat]);
  end

  bin_bytes = 0;
  sd_checked = 0;
  if (sd_phases.size() != 0 && sd_phases[0].first_beat != 0) begin
    tb_error($sformatf("%0d beats before the first phase", sd_phases[0].first_beat));
  end
  foreach (sd_phases[p]) begin
    last_beat = (p == sd_phases.size() - 1) ? u_axis.rec_data.size() : sd_phases[p+1].first_beat;
    sd_checked += sd_check_phase(p, last_beat, dump_fd, bin_fd, bin_bytes);
  end
  $fclose(dump_fd);
  $fclose(bin_fd);
  tb_info($sformatf("system: %0d packets checked against the full-rate samples", sd_checked));
  foreach (sd_phases[p]) begin
    if (!sd_phases[p].wrap) continue;
    tb_info($sformatf("phase %0d: %0d packets before the wrap, %0d after it, %0d holding it", p,
                      sd_phases[p].before_wrap, sd_phases[p].after_wrap,
                      sd_phases[p].across_wrap));
    if (sd_phases[p].before_wrap == 0 || sd_phases[p].after_wrap == 0
        || sd_phases[p].across_wrap == 0) begin
      tb_error($sformatf("phase %0d: the packets do not cover both sides of the wrap", p));
    end
  end
  if (sd_checked != u_sb.records) begin
    tb_error($sformatf("system: %0d packets checked, the controller's scoreboard compared %0d",
                       sd_checked, u_sb.records));
  end
  min_records = min_packets;

  status = $system({"python3 ", script, " ", path});
  if (status != 0) begin
    tb_error($sformatf("%s %s failed or could not run (%0d)", script, path, status));
  end else begin
    tb_info($sformatf("%s %s agrees", script, path));
  end
endtask

// TESTS
function automatic bit sd_large();
  return NumCh > 2;
endfunction

// A TDC phase with the layout chosen by k. Above k = 6 a record of a few words already takes
// thousands of cycles, so the records are short and few.
task automatic sd_phase_k(ctdc_dec_pkg::dec_mode_e mode, int unsigned k);
  int unsigned pre;
  bit          peak;
  peak = mode == ctdc_dec_pkg::DecPeak;
  if (k >= 10) begin
    pre = peak ? 2 * ($urandom % 10) : 1 + $urandom % 20;
    sd_phase_tdc(mode, k, 4, pre, 64, 3, 40000);
  end else begin
    pre = peak ? 2 * (16 + $urandom % 32) : 32 + $urandom % 64;
    sd_phase_tdc(mode, k, 6, pre, 128 + 64 * ($urandom % 3), 8, 12000);
  end
endtask

// Sample mode at several k with TDC triggers on every channel.
task automatic sys_dec_sample();
  int unsigned ks[$];
  sd_start();
  if (sd_large()) ks = '{0, 1, 4, 10};
  else ks = '{0, 5, 6, 10};
  foreach (ks[i]) sd_phase_k(ctdc_dec_pkg::DecSample, ks[i]);
  sd_check_all(20);
endtask

// Peak detect at several k, PRE even so every record holds whole pairs.
task automatic sys_dec_peak();
  int unsigned ks[$];
  sd_start();
  if (sd_large()) ks = '{1, 5, 10};
  else ks = '{4, 6, 1};
  foreach (ks[i]) sd_phase_k(ctdc_dec_pkg::DecPeak, ks[i]);
  sd_check_all(15);
endtask

// Boxcar at several k, where the conversion moves each trigger to the middle of its D samples.
task automatic sys_dec_boxcar();
  int unsigned ks[$];
  sd_start();
  if (sd_large()) ks = '{0, 6, 4};
  else ks = '{1, 5, 10};
  foreach (ks[i]) sd_phase_k(ctdc_dec_pkg::DecBoxcar, ks[i]);
  sd_check_all(15);
endtask

// The trigger engine on the full-rate stream, its records converted by the decimator and
// selected by TRIG_SRC, in all three modes.
task automatic sys_dec_engine();
  sd_start();
  if (sd_large()) begin
    sd_phase_engine(ctdc_dec_pkg::DecBoxcar, 4, 6, 32 + $urandom % 64, 128, 6, 15000);
    sd_phase_engine(ctdc_dec_pkg::DecPeak, 6, 6, 2 * (8 + $urandom % 16), 96, 4, 20000);
    sd_phase_engine(ctdc_dec_pkg::DecSample, 0, 6, 32 + $urandom % 64, 128, 6, 10000);
  end else begin
    sd_phase_engine(ctdc_dec_pkg::DecSample, 5, 6, 32 + $urandom % 64, 128, 6, 15000);
    sd_phase_engine(ctdc_dec_pkg::DecBoxcar, 1, 6, 32 + $urandom % 64, 128, 6, 10000);
    sd_phase_engine(ctdc_dec_pkg::DecPeak, 4, 6, 2 * (8 + $urandom % 16), 96, 4, 15000);
  end
  sd_check_all(12);
endtask

// k = 16, one short record. The mode comes from +DEC_MODE (sample, peak or boxcar), so that the
// run list spreads the three long runs over the builds.
task automatic sys_dec_k16();
  string mode_name;
  if (!$value$plusargs("DEC_MODE=%s", mode_name)) mode_name = sd_large() ? "sample" : "peak";
  sd_start();
  case (mode_name)
    "sample": sd_phase_slow(ctdc_dec_pkg::DecSample);
    "peak": sd_phase_slow(ctdc_dec_pkg::DecPeak);
    "boxcar": sd_phase_slow(ctdc_dec_pkg::DecBoxcar);
    default: tb_error($sformatf("unknown DEC_MODE %s", mode_name));
  endcase
  sd_check_all(1);
endtask

// The TDC count and the ADC cycle numbers passing 2^48, where E steps its wrap count and the
// decimated word numbers run on across the wrap.
task automatic sys_dec_wrap();
  sd_start();
  if (sd_large()) begin
    sd_phase_wrap(ctdc_dec_pkg::DecSample, 0);
    sd_phase_wrap(ctdc_dec_pkg::DecBoxcar, 4);
  end else begin
    sd_phase_wrap(ctdc_dec_pkg::DecPeak, 1);
    sd_phase_wrap(ctdc_dec_pkg::DecSample, 5);
  end
  sd_check_all(10);
endtask

task automatic run_sys_dec_test(input string name, inout bit found);
  case (name)
    "sys_dec_sample": sys_dec_sample();
    "sys_dec_peak": sys_dec_peak();
    "sys_dec_boxcar": sys_dec_boxcar();
    "sys_dec_engine": sys_dec_engine();
    "sys_dec_k16": sys_dec_k16();
    "sys_dec_wrap": sys_dec_wrap();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
