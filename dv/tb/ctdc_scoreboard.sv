// Port-level scoreboard: trigger path, time base, arming rules and stream log.
module ctdc_scoreboard
  import ctdc_pkg::*;
  import ctdc_ref_pkg::*;
#(
    parameter int unsigned NumCh     = 8,
    parameter int unsigned FifoDepth = 72
) (
    input logic   clk_i,
    input logic   rst_ni,
    input longint cycle_i, // cycle ending at this edge

    // MACRO SIDE
    input macro_res_t [NumCh-1:0] macro_res_i,
    input truth_t     [NumCh-1:0] truth_i,
    input logic       [NumCh-1:0] trig_arm_i,
    input logic       [NumCh-1:0] cal_arm_i,
    input tag_t                   tag_i,
    input logic                   mon_strobe_i,

    // OUTPUTS
    input tp_lane_t [  NumCh-1:0] tp_i,
    input cyc_t                   cycle_cnt_i,
    input logic                   axis_tvalid_i,
    input logic                   axis_tready_i,
    input logic     [StreamW-1:0] axis_tdata_i,
    input logic                   axis_tlast_i,
    input logic                   irq_i,

    // APB
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [  ApbAddrW-1:0] paddr_i,
    input logic [  ApbDataW-1:0] pwdata_i,
    input logic [ApbDataW/8-1:0] pstrb_i,
    input logic [  ApbDataW-1:0] prdata_i,
    input logic                  pready_i,
    input logic                  pslverr_i
);

  timeunit 1fs; timeprecision 1fs;

  localparam int unsigned TableSlots = 4;
  localparam longint Never = -(64'd1 << 40);
  localparam longint Gap = longint'(ArmGap);
  localparam longint Margin = longint'(CalMargin);
  localparam longint InitEnd = longint'(InitCycles);
  localparam longint FirstStrobe = longint'(MonFirstStrobe);
  localparam longint Window = longint'(WindowLen);
  // A REBASE write whose setup phase is in cycle w is presented in cycle w, so the earliest
  // rebase cycle is w + 4.
  localparam longint RebaseGap = 6;

  typedef struct {
    int     ch;
    int     code;
    bit     ovf;
    longint stop;
    longint arrive;
    longint out;
    bit     has_truth;
    longint phase_fs;
  } expect_t;

  typedef struct {
    int     ch;
    int     code;
    bit     ovf;
    longint stop;
    longint phase_fs;
    bit     has_truth;
    real    err_fs;
    ts_t    ts;
  } event_log_t;

  // SETTINGS AND HOOKS
  bit stream_en = 1'b1;
  bit log_en = 1'b0;
  stream_check stream;

  // COUNTS AND STATISTICS
  int unsigned errors = 0;
  longint unsigned events = 0;
  longint unsigned accepted = 0;
  longint unsigned latency_hist[Latency+1];
  longint unsigned err_count = 0;
  real err_sum2 = 0.0;
  real err_peak_fs = 0.0;
  longint unsigned drop_age = 0;  // results dropped for age since reset
  longint unsigned drop_pend = 0;
  longint unsigned ignored_init = 0;
  longint unsigned rebases = 0;
  longint last_rebase_cycle = -1;
  event_log_t ev_log[$];

  // MODEL STATE
  expect_t exp_q[$];
  longint wait_until[NumCh];
  int unsigned tab_words[NumCh][TableSlots][NumBins];
  lut_edge_t tab_edges[NumCh][TableSlots];
  int tab_ver[NumCh][TableSlots];
  int last_ver[NumCh];
  int unsigned gain_q[NumCh][$];
  cyc_t model_cnt;
  ts_t model_offset;

  // Register shadows kept from the APB pins.
  logic [NumCh-1:0] trig_en;
  logic [NumCh-1:0] trig_en_prev;
  int unsigned holdoff;
  longint holdoff_setup;  // setup cycle of the last HOLDOFF write
  logic [31:0] staged_frac;
  logic [31:0] staged_off_lo;
  logic [31:0] staged_off_hi;
  logic [31:0] staged_cnt_lo;
  logic [31:0] staged_cnt_hi;
  bit rebase_pending;
  longint rebase_earliest;
  bit rebase_load;
  bit rebase_set;
  cyc_t rebase_cnt;
  ts_t rebase_offset;
  longint apb_setup_cycle;

  // Arming monitor state.
  longint hold_from[NumCh];
  longint hold_until[NumCh];
  longint hold_base[NumCh];  // holdoff base of a result whose HOLDOFF is sampled next cycle
  bit hold_due[NumCh];
  longint other_low_until[NumCh];
  longint last_result[NumCh];
  longint last_trig_fall[NumCh];
  bit fall_by_result[NumCh];
  longint trig_last_high[NumCh];
  longint cal_last_high[NumCh];
  logic [NumCh-1:0] trig_prev;
  logic [NumCh-1:0] cal_prev;

  int dump_fd = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR %m cycle %0d: %s", cycle_i, msg);
  endfunction

  // TABLES AND GAINS
  function automatic void load_table(int ch, int ver, const ref lut_words_t words,
                                     input lut_edge_t edges);
    int slot;
    slot = ver % TableSlots;
    for (int k = 0; k < NumBins; k++) tab_words[ch][slot][k] = words[k];
    tab_edges[ch][slot] = edges;
    tab_ver[ch][slot]   = ver % 256;
  endfunction

  function automatic void gain_set(int ch, int unsigned gain);
    gain_q[ch].delete();
    gain_q[ch].push_back(gain);
  endfunction

  function automatic void gain_allow(int ch, int unsigned gain);
    for (int i = 0; i < gain_q[ch].size(); i++) if (gain_q[ch][i] == gain) return;
    gain_q[ch].push_back(gain);
  endfunction

  function automatic void stats_reset();
    err_count = 0;
    err_sum2 = 0.0;
    err_peak_fs = 0.0;
    ev_log.delete();
  endfunction

  function automatic real err_rms_fs();
    return (err_count == 0) ? 0.0 : $sqrt(err_sum2 / real'(err_count));
  endfunction

  function automatic int in_flight();
    return exp_q.size();
  endfunction

  function automatic void reset_model();
    lut_words_t nominal;
    ref_nominal_table(nominal);
    exp_q.delete();
    for (int ch = 0; ch < NumCh; ch++) begin
      wait_until[ch] = Never;
      for (int s = 0; s < TableSlots; s++) tab_ver[ch][s] = -1;
      load_table(ch, 0, nominal, ref_nominal_edges());
      last_ver[ch] = 0;
      gain_set(ch, GainOne);
      hold_from[ch] = Never;
      hold_until[ch] = Never;
      hold_base[ch] = Never;
      hold_due[ch] = 1'b0;
      other_low_until[ch] = Never;
      last_result[ch] = Never;
      last_trig_fall[ch] = Never;
      fall_by_result[ch] = 1'b0;
      trig_last_high[ch] = Never;
      cal_last_high[ch] = Never;
    end
    trig_prev = '0;
    cal_prev = '0;
    trig_en = '0;
    trig_en_prev = '0;
    holdoff = HoldoffMin;
    holdoff_setup = Never;
    staged_frac = '0;
    staged_off_lo = '0;
    staged_off_hi = '0;
    staged_cnt_lo = '0;
    staged_cnt_hi = '0;
    rebase_pending = 1'b0;
    model_cnt = '0;
    model_offset = '0;
    apb_setup_cycle = Never;
    drop_age = 0;
    drop_pend = 0;
    stream = new("stream", FifoDepth);
  endfunction

  initial begin
    string path;
    for (int i = 0; i <= Latency; i++) latency_hist[i] = 0;
    if ($value$plusargs("DUMP=%s", path)) begin
      dump_fd = $fopen(path, "w");
      if (dump_fd == 0) fail($sformatf("cannot open %s", path));
    end
    reset_model();
  end

  // APB MONITOR
  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] data,
                                              logic [3:0] strb);
    logic [31:0] value;
    value = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  function automatic void apb_step(longint cycle);
    logic [31:0] value;
    if (psel_i && !penable_i) apb_setup_cycle = cycle;
    if (!(psel_i && penable_i && pready_i) || !pwrite_i || pslverr_i) return;
    case ({
      paddr_i[ApbAddrW-1:2], 2'b00
    })
      RegTrigEn: begin
        value   = merge_bytes(32'(trig_en), pwdata_i, pstrb_i);
        trig_en = value[NumCh-1:0];
      end
      RegHoldoff: begin
        value = merge_bytes(32'(holdoff), pwdata_i, pstrb_i);
        holdoff = (value[15:0] < HoldoffMin) ? HoldoffMin : value[15:0];
        holdoff_setup = apb_setup_cycle;
      end
      RegOffsetFrac: staged_frac = merge_bytes(staged_frac, pwdata_i, pstrb_i) & 32'hFF_FFFF;
      RegOffsetLo: staged_off_lo = merge_bytes(staged_off_lo, pwdata_i, pstrb_i);
      RegOffsetHi: staged_off_hi = merge_bytes(staged_off_hi, pwdata_i, pstrb_i) & 32'hFFFF;
      RegCntLoadLo: staged_cnt_lo = merge_bytes(staged_cnt_lo, pwdata_i, pstrb_i);
      RegCntLoadHi: staged_cnt_hi = merge_bytes(staged_cnt_hi, pwdata_i, pstrb_i) & 32'hFFFF;
      RegRebase: begin
        value = pwdata_i & {24'h0, {8{pstrb_i[0]}}};
        if (rebase_pending) fail("REBASE accepted while a rebase is still pending");
        rebase_pending = 1'b1;
        rebase_earliest = apb_setup_cycle + RebaseGap;
        rebase_set = value[RebaseSetOffset];
        rebase_load = value[RebaseLoadCnt];
        rebase_cnt = {staged_cnt_hi[15:0], staged_cnt_lo};
        rebase_offset = {staged_off_hi[15:0], staged_off_lo, staged_frac[23:0]};
      end
      default: ;
    endcase
  endfunction

  // RESULT ARRIVALS
  function automatic void take_results(longint cycle);
    macro_res_t res;
    expect_t    want;
    int         age;
    longint     base;
    for (int ch = 0; ch < NumCh; ch++) begin
      res = macro_res_i[ch];
      if (!res.valid || res.cal) continue;
      if (cycle < InitEnd) begin
        ignored_init++;
        continue;
      end
      age = int'(tag_t'(tag_t'(cycle) - res.tag));
      last_result[ch] = cycle;
      base = (age >= 1 && age <= MaxAge) ? cycle - longint'(age) : cycle;
      hold_from[ch] = cycle + 2;
      hold_base[ch] = base;
      hold_due[ch] = 1'b1;
      if (age < 1 || age > MaxAge) begin
        drop_age++;
      end else if (cycle < wait_until[ch]) begin
        drop_pend++;
      end else begin
        want.ch = ch;
        want.code = int'(res.code);
        want.ovf = res.ovf;
        want.stop = cycle - longint'(age);
        want.arrive = cycle;
        want.out = want.stop + longint'(Latency);
        want.has_truth = truth_i[ch].valid && (truth_i[ch].stop_cycle == want.stop);
        want.phase_fs = truth_i[ch].phase_fs;
        wait_until[ch] = want.stop + longint'(ReleaseAge);
        exp_q.push_back(want);
        accepted++;
      end
    end
  endfunction

  // HOLDOFF is sampled in cycle A + 1 for a result presented in cycle A, and a write of it is
  // used from the cycle in which PREADY rises, so the holdoff ends once that cycle is seen.
  function automatic void hold_step();
    for (int ch = 0; ch < NumCh; ch++) begin
      if (hold_due[ch] && hold_base[ch] + longint'(holdoff) > hold_until[ch]) begin
        hold_until[ch] = hold_base[ch] + longint'(holdoff);
      end
      hold_due[ch] = 1'b0;
    end
  endfunction

  // TIME BASE
  function automatic bit due_in(longint cycle);
    foreach (exp_q[i]) if (exp_q[i].out == cycle) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void time_base_step(longint cycle);
    model_cnt = (cycle == 0) ? '0 : model_cnt + 1'b1;
    if (rebase_pending && cycle >= rebase_earliest && !due_in(cycle)) begin
      rebase_pending = 1'b0;
      if (rebase_load) model_cnt = rebase_cnt;
      if (rebase_set) model_offset = rebase_offset;
      rebases++;
      last_rebase_cycle = cycle;
      if (stream_en) begin
        stream.push_rebase(longint'(cycle), rebase_load, rebase_set, model_cnt, model_offset);
      end
    end
    if (cycle_cnt_i !== model_cnt) begin
      fail($sformatf("cycle_o = 0x%012h, expected 0x%012h", cycle_cnt_i, model_cnt));
      model_cnt = cycle_cnt_i;
    end
  endfunction

  // TRIGGER-POSITION BUS
  function automatic int find_slot(int ch, int ver);
    for (int s = 0; s < TableSlots; s++) if (tab_ver[ch][s] == ver) return s;
    return -1;
  endfunction

  function automatic frac_t model_frac(int ch, int slot, int unsigned gain, int code, bit ovf);
    lut_words_t words;
    if (ovf) return '0;
    for (int k = 0; k < NumBins; k++) words[k] = tab_words[ch][slot][k];
    return ref_event_frac(words, tab_edges[ch][slot], gain, code, ovf);
  endfunction

  function automatic void record_error(expect_t want, ts_t ts);
    real        err;
    event_log_t entry;
    cyc_t       cnt_base;
    cnt_base = model_cnt - cyc_t'(Latency + 2);
    err = ref_error_fs(ts, cnt_base, want.phase_fs);
    if (want.has_truth && !want.ovf) begin
      err_count++;
      err_sum2 += err * err;
      if ((err < 0.0 ? -err : err) > err_peak_fs) err_peak_fs = (err < 0.0) ? -err : err;
      if (dump_fd != 0) begin
        $fdisplay(dump_fd, "%0d %0d %0d %0d %0d %018h %.3f", want.ch, want.code, want.ovf,
                  cnt_base, want.phase_fs, ts, err);
      end
    end
    if (log_en) begin
      entry.ch = want.ch;
      entry.code = want.code;
      entry.ovf = want.ovf;
      entry.stop = want.stop;
      entry.phase_fs = want.phase_fs;
      entry.has_truth = want.has_truth;
      entry.err_fs = err;
      entry.ts = ts;
      ev_log.push_back(entry);
    end
  endfunction

  function automatic void check_group(longint cycle);
    expect_t  want_q     [$];
    expect_t  keep_q     [$];
    bit       used       [$];
    int       lanes;
    bit       gap;
    tp_lane_t lane;
    tp_lane_t model_lane;
    tp_lane_t group      [$];
    frac_t    frac;
    frac_t    prev_frac;
    int       prev_ch;
    int       slot;
    int       match;
    ts_t      want_ts;

    foreach (exp_q[i]) begin
      if (exp_q[i].out == cycle) want_q.push_back(exp_q[i]);
      else keep_q.push_back(exp_q[i]);
    end
    exp_q = keep_q;
    foreach (want_q[i]) used.push_back(1'b0);

    lanes = 0;
    gap   = 1'b0;
    for (int l = 0; l < NumCh; l++) begin
      if ($isunknown(tp_i[l].valid)) fail($sformatf("lane %0d valid unknown", l));
      if (tp_i[l].valid === 1'b1) begin
        if (gap) fail($sformatf("lane %0d valid above an empty lane", l));
        lanes++;
      end else begin
        gap = 1'b1;
      end
    end
    if (lanes != want_q.size()) begin
      fail($sformatf("%0d lanes valid, expected %0d events", lanes, want_q.size()));
    end

    prev_frac = '0;
    prev_ch   = -1;
    for (int l = 0; l < NumCh; l++) begin
      lane = tp_i[l];
      if (lane.valid !== 1'b1) continue;
      if ($isunknown(lane)) fail($sformatf("lane %0d has unknown bits: %h", l, lane));
      match = -1;
      foreach (want_q[i]) if (!used[i] && want_q[i].ch == int'(lane.ch)) match = i;
      if (match < 0) begin
        fail($sformatf("lane %0d: unexpected event on channel %0d, ts 0x%018h", l, lane.ch, lane.ts
             ));
        continue;
      end
      used[match] = 1'b1;

      slot = find_slot(want_q[match].ch, int'(lane.ver));
      if (slot < 0) begin
        fail($sformatf("channel %0d: version %0d has no table", lane.ch, lane.ver));
        slot = find_slot(want_q[match].ch, last_ver[want_q[match].ch]);
      end
      if (8'(int'(lane.ver) - last_ver[want_q[match].ch]) >= 8'd128) begin
        fail($sformatf(
             "channel %0d: version went back from %0d to %0d",
             lane.ch,
             last_ver[want_q[match].ch],
             lane.ver
             ));
      end
      last_ver[want_q[match].ch] = int'(lane.ver);

      frac = model_frac(want_q[match].ch, slot, gain_q[want_q[match].ch][0], want_q[match].code,
                        want_q[match].ovf);
      want_ts = ref_ts(model_cnt, frac, model_offset);
      for (int g = 1; g < gain_q[want_q[match].ch].size() && lane.ts !== want_ts; g++) begin
        frac = model_frac(
            want_q[match].ch,
            slot,
            gain_q[want_q[match].ch][g],
            want_q[match].code,
            want_q[match].ovf
        );
        want_ts = ref_ts(model_cnt, frac, model_offset);
      end
      if (lane.ts !== want_ts || lane.ovf !== want_q[match].ovf) begin
        fail($sformatf(
             "lane %0d ch %0d code %0d ovf %0d S %0d: ts 0x%018h ovf %0d, expected 0x%018h ovf %0d",
             l,
             lane.ch,
             want_q[match].code,
             want_q[match].ovf,
             want_q[match].stop,
             lane.ts,
             lane.ovf,
             want_ts,
             want_q[match].ovf
             ));
      end
      if (prev_ch >= 0 && !ref_lane_before(prev_frac, prev_ch, frac, int'(lane.ch))) begin
        fail($sformatf(
             "lane %0d (ch %0d, frac 0x%06h) out of order after ch %0d frac 0x%06h",
             l,
             lane.ch,
             frac,
             prev_ch,
             prev_frac
             ));
      end
      prev_frac = frac;
      prev_ch   = int'(lane.ch);

      events++;
      latency_hist[cycle-want_q[match].stop]++;
      record_error(want_q[match], lane.ts);
      model_lane.valid = 1'b1;
      model_lane.ovf = want_q[match].ovf;
      model_lane.ch = ch_t'(want_q[match].ch);
      model_lane.ver = lane.ver;
      model_lane.ts = want_ts;
      group.push_back(model_lane);
    end

    foreach (want_q[i]) begin
      if (!used[i]) begin
        fail($sformatf(
             "event of ch %0d code %0d S %0d (arrived %0d) missing",
             want_q[i].ch,
             want_q[i].code,
             want_q[i].stop,
             want_q[i].arrive
             ));
      end
    end
    if (stream_en && group.size() != 0) stream.push_group(longint'(cycle), group);
  endfunction

  // ARMING RULES
  function automatic void arming_step(longint cycle);
    bit trig;
    bit cal;
    for (int ch = 0; ch < NumCh; ch++) begin
      trig = trig_arm_i[ch];
      cal  = cal_arm_i[ch];
      if ($isunknown({trig, cal})) fail($sformatf("ch %0d arms unknown", ch));
      if (trig && cal) fail($sformatf("ch %0d both arms high", ch));
      if (cycle < InitEnd && (trig || cal)) fail($sformatf("ch %0d armed in initialization", ch));
      if (trig && cycle >= hold_from[ch] && cycle < hold_until[ch]) begin
        fail($sformatf(
             "ch %0d trig_arm high in holdoff to %0d (result in %0d, HOLDOFF write in %0d)",
             ch,
             hold_until[ch],
             last_result[ch],
             holdoff_setup
             ));
      end
      if (trig && cycle < other_low_until[ch]) begin
        fail($sformatf(
             "ch %0d trig_arm back within 64 cycles of the fall in %0d", ch, last_trig_fall[ch]));
      end
      if (trig && !trig_en_prev[ch]) fail($sformatf("ch %0d trig_arm high with TRIG_EN clear", ch));
      if (trig && !trig_prev[ch] && cal_last_high[ch] > cycle - Gap - 1) begin
        fail($sformatf(
             "ch %0d trig_arm rose %0d cycles after cal_arm", ch, cycle - cal_last_high[ch]));
      end
      if (!trig && trig_prev[ch]) begin
        fall_by_result[ch] = (cycle - last_result[ch] == 1) || (cycle - last_result[ch] == 2);
        last_trig_fall[ch] = cycle;
        if (!fall_by_result[ch]) other_low_until[ch] = cycle + Gap;
      end
      if (cal && !cal_prev[ch] && trig_last_high[ch] > cycle - Gap - 1
          && !(fall_by_result[ch] && trig_last_high[ch] == last_trig_fall[ch] - 1)) begin
        fail($sformatf(
             "ch %0d cal_arm rose %0d cycles after trig_arm", ch, cycle - trig_last_high[ch]));
      end
      if (cal && trig_en_prev[ch] && cycle >= hold_until[ch] - Margin) begin
        fail($sformatf(
             "ch %0d cal_arm high with TRIG_EN set and holdoff ending in %0d", ch, hold_until[ch]));
      end
      if (trig) trig_last_high[ch] = cycle;
      if (cal) cal_last_high[ch] = cycle;
    end
    trig_prev = trig_arm_i;
    cal_prev  = cal_arm_i;
  endfunction

  // FREE-RUNNING OUTPUTS
  function automatic void counters_step(longint cycle);
    bit strobe_due;
    if (tag_i !== tag_t'(cycle)) fail($sformatf("tag_o = %0d, expected %0d", tag_i, cycle % 128));
    strobe_due = cycle >= FirstStrobe && (cycle - FirstStrobe) % Window == 0;
    if (mon_strobe_i !== strobe_due) fail($sformatf("mon_strobe_o = %b", mon_strobe_i));
  endfunction

  function automatic void reset_outputs_check();
    string names;
    names = "";
    if (trig_arm_i !== '0) names = {names, " trig_arm_o"};
    if (cal_arm_i !== '0) names = {names, " cal_arm_o"};
    if (tag_i !== '0) names = {names, " tag_o"};
    if (mon_strobe_i !== 1'b0) names = {names, " mon_strobe_o"};
    if (tp_i !== '0) names = {names, " tp_o"};
    if (cycle_cnt_i !== '0) names = {names, " cycle_o"};
    if ({axis_tvalid_i, axis_tdata_i, axis_tlast_i} !== '0) names = {names, " axis"};
    if ({prdata_i, pready_i, pslverr_i} !== '0) names = {names, " apb"};
    if (irq_i !== 1'b0) names = {names, " irq_o"};
    if (names != "") fail($sformatf("outputs not low in reset:%s", names));
  endfunction

  // CLOCKED CHECKS
  // Random initial state can leave the synchronized reset low from time 0, so the flops see no
  // falling edge and are reset by the first clock edge instead. Checking starts after that edge.
  bit reset_clocked = 1'b0;

  always @(posedge clk_i) begin
    if ((!rst_ni || cycle_i < 0) && reset_clocked) reset_outputs_check();
    if (!rst_ni) reset_clocked = 1'b1;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_model();
    end else if (cycle_i >= 0) begin
      trig_en_prev = trig_en;
      apb_step(cycle_i);
      hold_step();
      take_results(cycle_i);
      time_base_step(cycle_i);
      check_group(cycle_i);
      arming_step(cycle_i);
      counters_step(cycle_i);
      if (stream_en && axis_tvalid_i === 1'b1 && axis_tready_i) begin
        stream.pop_record(longint'(cycle_i), axis_tdata_i);
      end
    end
  end

  // END OF TEST
  function automatic void end_check();
    foreach (exp_q[i]) begin
      fail($sformatf("event of ch %0d S %0d never presented", exp_q[i].ch, exp_q[i].stop));
    end
    if (rebase_pending) fail("rebase never applied");
    if (stream_en) begin
      stream.finish();
      errors += stream.errors;
    end
    if (dump_fd != 0) $fclose(dump_fd);
  endfunction

endmodule
