/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`define CTDC_ACQ_SYSTEM_TESTS

localparam int unsigned SysThreshold = 128;

typedef struct {
  longint                   cycle;
  ctdc_trig_pkg::trig_rec_t rec;
} sys_trig_t;

// ENGINE RECORDS AND SAMPLES SEEN
bit                     sys_watch = 1'b0;
sys_trig_t              sys_trigs[$];
logic [7:0]             sys_samples[longint unsigned];  // by absolute sample index x 4 + channel

always @(posedge clk) begin
  sys_trig_t entry;
  if (sys_watch && rst_n && cyc >= 0) begin
    if (eng_trig.valid === 1'b1) begin
      entry.cycle = cyc;
      entry.rec = eng_trig;
      sys_trigs.push_back(entry);
    end
    if (adc_valid === 1'b1) begin
      for (int lane = 0; lane < 32; lane++) begin
        for (int ch = 0; ch < int'(NumCh); ch++) begin
          sys_samples[(((longint'(adc_cycle) << 5) + lane) << 2) + ch] = adc_word[ch][lane];
        end
      end
    end
  end
end

function automatic int sys_find(logic [71:0] ts);
  foreach (sys_trigs[i]) if (sys_trigs[i].rec.ts === ts) return i;
  return -1;
endfunction

function automatic logic [7:0] sys_record_sample(int header, int unsigned ch, int unsigned index);
  int unsigned block;
  int unsigned beats;
  logic [3:0]  mask;
  mask = u_axis.rec_data[header][131:128];
  beats = u_axis.rec_data[header][145:136];
  block = 0;
  for (int c = 0; c < int'(ch); c++) if (mask[c]) block++;
  return u_axis.rec_data[header + 1 + block * beats + index / 32][8*(index%32)+:8];
endfunction

// Every packet from beat first on: header timestamp and flags as the engine sent them, sample
// PRE at the engine's crossing, every data sample as presented.
function automatic int unsigned sys_check_packets(int first, int unsigned pre, int unsigned rec);
  int unsigned     checked;
  int              found;
  logic [71:0]     ts;
  longint unsigned t;
  longint unsigned s0;
  longint unsigned reference;
  int unsigned     at_ref;
  int unsigned     beats;
  logic [3:0]      mask;
  int              i;
  logic [7:0]      seen;
  checked = 0;
  i = first;
  while (i < u_axis.rec_data.size()) begin
    if (u_axis.rec_user[i] !== 3'b001) begin
      tb_error($sformatf("system: beat %0d is not a header", i));
      return checked;
    end
    ts = u_axis.rec_data[i][71:0];
    mask = u_axis.rec_data[i][131:128];
    beats = u_axis.rec_data[i][145:136];
    found = sys_find(ts);
    if (found < 0) begin
      tb_error($sformatf("system: header timestamp %018h was never sent by the engine", ts));
    end else if (u_axis.rec_data[i][108] !== 1'b0 ||
                 u_axis.rec_data[i][120] !== sys_trigs[found].rec.forced ||
                 u_axis.rec_data[i][122:121] !== sys_trigs[found].rec.mode ||
                 u_axis.rec_data[i][123] !== sys_trigs[found].rec.negative) begin
      tb_error($sformatf("system: header flags of %018h differ from the engine record", ts));
    end
    if (!mask[0] || beats != rec / 32) begin
      tb_error($sformatf("system: header of %018h has mask %b and %0d beats", ts, mask, beats));
      return checked;
    end
    t = trigger_sample(ts);
    s0 = (t - pre) & IndexMask;

    // A rising crossing is stamped inside the sample before it unless it lies exactly on it.
    reference = (ts[18:0] == 0) ? t : t + 1;
    at_ref = int'((reference - s0) & IndexMask);
    if (at_ref < 1 || at_ref >= rec) begin
      tb_error($sformatf("system: reference sample of %018h outside the record", ts));
    end else begin
      if (sys_record_sample(i, 0, at_ref) < SysThreshold ||
          sys_record_sample(i, 0, at_ref - 1) >= SysThreshold) begin
        tb_error($sformatf("system: record of %018h, samples %0d and %0d at the crossing, threshold %0d",
                           ts, sys_record_sample(i, 0, at_ref - 1), sys_record_sample(i, 0, at_ref),
                           SysThreshold));
      end
    end
    if (sys_record_sample(i, 0, pre) !== sys_samples[t << 2]) begin
      tb_error($sformatf("system: sample PRE of %018h is not trigger sample %0d", ts, t));
    end

    // Data beats against the words presented
    for (int ch = 0; ch < int'(NumCh); ch++) begin
      if (!mask[ch]) continue;
      for (int index = 0; index < int'(rec); index++) begin
        seen = sys_record_sample(i, ch, index);
        if (!sys_samples.exists((((s0 + index) & IndexMask) << 2) + ch) ||
            sys_samples[(((s0 + index) & IndexMask) << 2) + ch] !== seen) begin
          tb_error($sformatf("system: record of %018h, channel %0d sample %0d differs from the ADC",
                             ts, ch, index));
          break;
        end
      end
    end
    i += 1 + $countones(mask) * beats;
    checked++;
  end
  return checked;
endfunction

// SYSTEM
// The trigger engine and the controller on one ADC stream, DELAY 20, engine in edge mode.
// With drawn set, channel 0 carries rising edges drawn by the ADC model and the other channels
// noise; otherwise the pattern samples, whose crossings the holdoff spaces.
task automatic system_test(bit drawn);
  int unsigned     rec;
  int unsigned     pre;
  int unsigned     edges;
  int              first;
  int unsigned     checked;
  longint          start_fs;
  longint          edge_fs;
  int unsigned     accepted;
  acq_dump_start(drawn ? "acq_system" : "acq_system_pattern");
  start_run(random_base());
  rec = 32 * (2 + $urandom % 5);
  pre = 1 + $urandom % (rec - 2);
  edges = 16;
  sys_watch = 1'b1;
  if (drawn) begin
    // The scoreboard's expected samples follow the pattern, so its pattern check is switched off.
    u_adc.pattern(1'b0);
    u_sb.pattern_check = 1'b0;
    u_adc.hold(0, 30.0);
    for (int ch = 1; ch < int'(NumCh); ch++) begin
      u_adc.hold(ch, 60.0 + 40.0 * ch);
      u_adc.noise(ch, 3.0, seed + ch);
    end
    start_fs = u_adc.now_fs() + 400 * TRefFs;
    for (int i = 0; i < int'(edges); i++) begin
      edge_fs = start_fs + longint'(i) * 70 * TRefFs + longint'($urandom % 20_000) * 100;
      u_adc.pulse(0, edge_fs, 20 * TRefFs, 170.0 + real'($urandom % 80),
                  50_000 + longint'($urandom % 1_500_000));
    end
  end
  use_engine = 1'b1;
  set_layout(5, pre, rec, 0, EngLag + 5);
  ctrl(1'b1, 1'b1);
  first = u_axis.rec_data.size();
  engine_setup(drawn ? 64 : 32 * (70 + $urandom % 10), SysThreshold);
  engine_enable(1'b1);
  if (drawn) while (u_adc.now_fs() < start_fs + longint'(edges) * 70 * TRefFs + 40 * TRefFs) @(posedge clk);
  else wait_records(edges, 40000);
  engine_enable(1'b0);
  wait_cycles(60);
  ctrl(1'b0, 1'b1);
  drain();
  read_counters();
  read_status();
  sys_watch = 1'b0;

  accepted = u_sb.model.outcome_count[OutAccepted];
  checked = sys_check_packets(first, pre, rec);
  tb_info($sformatf("system: PRE %0d REC %0d, %0d engine records, %0d accepted, %0d packets checked",
                    pre, rec, sys_trigs.size(), accepted, checked));
  if (drawn && sys_trigs.size() != edges) begin
    tb_error($sformatf("system: %0d engine records for %0d drawn edges", sys_trigs.size(), edges));
  end
  if (accepted != sys_trigs.size() || checked != sys_trigs.size()) begin
    tb_error($sformatf("system: %0d engine records, %0d accepted, %0d packets", sys_trigs.size(),
                       accepted, checked));
  end
  acq_dump_check();
  min_records = edges;
endtask

task automatic run_system_test(input string name, inout bit found);
  case (name)
    "acq_system": system_test(1'b1);
    "acq_system_pattern": system_test(1'b0);
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
