// TRAFFIC
bit traffic_on = 1'b0;

// Fires an edge on armed channels of the mask, each with the given chance per cycle.
task automatic traffic_loop(int pct, logic [NumCh-1:0] mask, int ovf_pct);
  while (traffic_on) begin
    @(posedge clk);
    if (cyc < 0) continue;
    for (int ch = 0; ch < NumCh; ch++) begin
      if (mask[ch] && trig_arm[ch] && !u_macro.consumed[ch] && int'($urandom % 100) < pct) begin
        u_macro.trig(ch, cyc + 1, longint'($urandom % TRefFs), -1, int'($urandom % 100) < ovf_pct);
      end
    end
  end
endtask

task automatic traffic_start(int pct = 50, logic [NumCh-1:0] mask = '1, int ovf_pct = 0);
  traffic_on = 1'b1;
  fork
    traffic_loop(pct, mask, ovf_pct);
  join_none
endtask

task automatic traffic_stop();
  traffic_on = 1'b0;
  @(posedge clk);
endtask

// Waits until the channel can take an edge: armed, and the macro has seen the arm low since
// its last edge.
task automatic wait_armed(int ch, int limit);
  int waited;
  waited = 0;
  while (!(trig_arm[ch] && !u_macro.consumed[ch]) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit) tb_error($sformatf("channel %0d not armed after %0d cycles", ch, limit));
endtask

task automatic wait_until_cycle(longint cycle);
  while (cyc < cycle) @(posedge clk);
endtask

// LATENCY
task automatic test_latency();
  longint unsigned target;
  longint          start;
  target = (NumCh == 8) ? 4000 : 1200;
  tb_start('1);
  u_axis.ready_hold = 1'b0;
  u_axis.ready_pct = 60;
  start = cyc;
  traffic_start(40, '1, 3);
  while (u_sb.accepted < target && cyc - start < 400_000) @(posedge clk);
  traffic_stop();
  u_axis.ready_hold = 1'b1;
  drain();
  if (u_sb.accepted < target) tb_error($sformatf("only %0d triggers accepted", u_sb.accepted));
  if (u_sb.events != u_sb.accepted || u_sb.latency_hist[Latency] != u_sb.events) begin
    tb_error($sformatf(
             "%0d accepted, %0d presented, %0d at latency 72",
             u_sb.accepted,
             u_sb.events,
             u_sb.latency_hist[Latency]
             ));
  end
  for (int ch = 0; ch < NumCh; ch++) begin
    if (u_macro.accepted[ch] == 0) tb_error($sformatf("channel %0d never triggered", ch));
  end
  tb_info($sformatf("latency: %0d events, all at 72 cycles", u_sb.events));
endtask

// ALL CHANNELS IN ONE CYCLE
task automatic test_all_channels();
  longint   edge_cycle;
  longint   phase         [NumCh];
  int       order         [NumCh];
  int       swap_with;
  int       tmp;
  int       want_ch;
  longint   events_before;
  tp_lane_t lane;
  tb_start('1);
  u_macro.set_nominal(1'b1);
  for (int round = 0; round < 8; round++) begin
    for (int ch = 0; ch < NumCh; ch++) wait_armed(ch, 400);
    for (int ch = 0; ch < NumCh; ch++) order[ch] = ch;
    for (int ch = NumCh - 1; ch > 0; ch--) begin
      swap_with = int'($urandom % (ch + 1));
      tmp = order[ch];
      order[ch] = order[swap_with];
      order[swap_with] = tmp;
    end
    for (int ch = 0; ch < NumCh; ch++) begin
      case (round % 4)
        // lap codes rise with the channel, so fractions fall and the lanes reverse
        0: phase[ch] = TRefFs - 1 - longint'(ch + 1) * (TRefFs / (NumCh + 1));
        1: phase[ch] = longint'(ch + 1) * (TRefFs / (NumCh + 1));
        2: phase[ch] = 777_777;
        default: phase[ch] = longint'(order[ch] + 1) * (TRefFs / (NumCh + 1)) + 1234;
      endcase
    end
    events_before = longint'(u_sb.events);
    edge_cycle = cyc + 2;
    for (int ch = 0; ch < NumCh; ch++) u_macro.trig(ch, edge_cycle, phase[ch]);
    wait_until_cycle(edge_cycle + 2 + Latency);
    for (int l = 0; l < NumCh; l++) begin
      lane = tp[l];
      if (lane.valid !== 1'b1) begin
        tb_error($sformatf("round %0d: lane %0d empty", round, l));
        continue;
      end
      case (round % 4)
        0: want_ch = NumCh - 1 - l;
        1, 2: want_ch = l;
        default: begin
          want_ch = 0;
          for (int ch = 0; ch < NumCh; ch++) if (order[ch] == l) want_ch = ch;
        end
      endcase
      if (int'(lane.ch) != want_ch) begin
        tb_error($sformatf(
                 "round %0d: lane %0d holds ch %0d, expected %0d", round, l, lane.ch, want_ch));
      end
    end
    wait_cycles(2);
    if (longint'(u_sb.events) - events_before != NumCh) begin
      tb_error($sformatf("round %0d: %0d events", round, longint'(u_sb.events) - events_before));
    end
  end
  drain();
endtask

// REFERENCE EDGES, OVERFLOW AND COUNTER WRAP
task automatic check_single(int ch, longint phase, logic [FracW-1:0] want_frac, string what);
  longint   edge_cycle;
  cyc_t     cnt_edge;
  tp_lane_t lane;
  wait_armed(ch, 400);
  edge_cycle = cyc + 2;
  u_macro.trig(ch, edge_cycle, phase);
  wait_until_cycle(edge_cycle);
  cnt_edge = cycle_cnt;
  wait_until_cycle(edge_cycle + 2 + Latency);
  lane = tp[0];
  if (lane.valid !== 1'b1 || int'(lane.ch) != ch || lane.ts !== {cnt_edge, want_frac}) begin
    tb_error($sformatf("%s: lane 0 %h, expected ts %h", what, lane, {cnt_edge, want_frac}));
  end
endtask

task automatic test_edge_interval();
  logic [31:0] low_word;
  bit          seen_high;
  bit          seen_low;
  tb_start('1);
  u_macro.set_nominal(1'b1);

  // 2 T_ref gives code 1,111 and clamps to 0; T_ref + 1 fs gives 555 and clamps high
  check_single(0, 0, '0, "edge on a rising edge");
  check_single(NumCh - 1, TRefFs - 1, '1, "interval just above T_ref");
  check_single(0, 2 * TRefFs - 800 * 4000, frac_t'(FracOne - ref_nominal_word(800)),
               "interval on bin edge 800");
  check_single(0, 2 * TRefFs - 801 * 4000 + 1, frac_t'(FracOne - ref_nominal_word(800)),
               "interval 1 fs below bin edge 801");

  // overflow
  traffic_start(50, '1, 30);
  wait_cycles(3000);
  traffic_stop();
  drain();

  // counter wrap
  u_sb.log_en = 1'b1;
  u_apb.write(RegCntLoadLo, 32'hFFFF_F000);
  u_apb.write(RegCntLoadHi, 32'h0000_FFFF);
  u_apb.write(RegRebase, 32'(1 << RebaseLoadCnt));
  traffic_start(50, '1, 5);
  wait_cycles(12_000);
  traffic_stop();
  drain();
  seen_high = 1'b0;
  seen_low  = 1'b0;
  foreach (u_sb.ev_log[i]) begin
    if (u_sb.ev_log[i].ts[TsW-1-:8] == 8'hFF) seen_high = 1'b1;
    if (u_sb.ev_log[i].ts[TsW-1-:8] == 8'h00) seen_low = 1'b1;
  end
  if (!seen_high || !seen_low) tb_error("no traffic on both sides of the counter wrap");
  u_apb.read(RegCntLo, low_word);
  if (low_word > 32'h0001_0000)
    tb_error($sformatf("counter did not wrap, CNT_LO 0x%08h", low_word));
endtask

// EXTRAPOLATION AND NOMINAL-TABLE ACCURACY
task automatic test_extrapolate();
  lut_words_t nominal;
  real        est_interval;
  real        low;
  real        high;
  real        bound;
  real        rms_bound;
  real        peak_bound;
  real        sigma;
  int         k;
  int         below;
  int         above;
  frac_t      frac;
  ref_nominal_table(nominal);
  tb_start('1);
  u_sb.log_en = 1'b1;
  u_sb.stats_reset();

  // accuracy on the nominal table with seeded bin widths
  traffic_start(40, '1, 0);
  while (u_sb.ev_log.size() < 3000) @(posedge clk);
  traffic_stop();
  drain();
  bound = 0.0;
  foreach (u_sb.ev_log[i]) begin
    if (!u_sb.ev_log[i].has_truth) continue;
    k = u_sb.ev_log[i].code;
    frac = ref_event_frac(nominal, ref_nominal_edges(), GainOne, k, 1'b0);
    est_interval = 2.0 * real'(TRefFs) - real'(frac) * real'(TRefFs) / real'(FracOne);
    low = real'(u_macro.edge_fs(u_sb.ev_log[i].ch, k)) - est_interval;
    high = real'(u_macro.edge_fs(u_sb.ev_log[i].ch, k + 1)) - est_interval;
    if (u_sb.ev_log[i].err_fs < low - 0.01 || u_sb.ev_log[i].err_fs > high + 0.01) begin
      tb_error($sformatf(
               "ch %0d code %0d: error %.1f fs outside its bin [%.1f, %.1f]",
               u_sb.ev_log[i].ch,
               k,
               u_sb.ev_log[i].err_fs,
               low,
               high
               ));
    end
    if (-low > bound) bound = -low;
    if (high > bound) bound = high;
  end
  // Edge k sits at the sum of k widths of 4 ps x U(0.6, 1.4), so its offset from 4 ps x k has
  // a standard deviation of 924 fs x sqrt(k). The widest code in range is 1,112.
  sigma = 4000.0 * 0.8 / $sqrt(12.0) * $sqrt(1112.0);
  rms_bound = 3.0 * sigma;
  peak_bound = 6.0 * sigma + 0.7 * 4000.0;
  tb_info($sformatf(
          "nominal table: %0d events, rms %.0f fs, peak %.0f fs, bin bound %.0f fs",
          u_sb.err_count,
          u_sb.err_rms_fs(),
          u_sb.err_peak_fs,
          bound
          ));
  if (u_sb.err_peak_fs > bound + 0.01) tb_error("peak error above the bin bound");
  if (u_sb.err_rms_fs() > rms_bound || u_sb.err_peak_fs > peak_bound) begin
    tb_error($sformatf(
             "error above the bin-spread bound (rms %.0f, peak %.0f fs)", rms_bound, peak_bound));
  end

  // Vernier steps of 3.2 ps and 5.5 ps push the codes past both table edges.
  for (int ch = 0; ch < NumCh; ch++) begin
    u_macro.set_periods(ch, 50_000, (ch % 2 == 0) ? 46_800 : 44_500);
  end
  u_sb.ev_log.delete();
  traffic_start(40, '1, 0);
  while (u_sb.ev_log.size() < 1500) @(posedge clk);
  traffic_stop();

  // codes no interval gives
  for (int i = 0; i < 6; i++) begin
    wait_armed(i % NumCh, 400);
    u_macro.trig(i % NumCh, cyc + 1, longint'($urandom % TRefFs), -1, 1'b0,
                 (i % 3 == 0) ? 0 : (i % 3 == 1) ? 1 : 2047);
    wait_cycles(2);
  end
  drain();
  below = 0;
  above = 0;
  foreach (u_sb.ev_log[i]) begin
    if (u_sb.ev_log[i].code < NomKLo) below++;
    if (u_sb.ev_log[i].code > NomKHi) above++;
  end
  tb_info($sformatf("extrapolated: %0d below k_lo, %0d above k_hi", below, above));
  if (below < 100 || above < 100) tb_error("too few codes beyond the table edges");
endtask

// ARMING
task automatic trig_and_wait(int ch, int age, string what);
  longint unsigned taken_before;
  taken_before = u_macro.accepted[ch];
  wait_armed(ch, 600);
  u_macro.trig(ch, cyc + 1, longint'($urandom % TRefFs), age);
  wait_cycles(2);
  if (u_macro.accepted[ch] != taken_before + 1) tb_error($sformatf("%s: trigger not taken", what));
endtask

task automatic test_arming();
  logic       [31:0] value;
  longint            edge_cycle;
  macro_res_t        res;
  tb_start('1);

  for (int ch = 0; ch < NumCh; ch++) begin
    // TRIG_EN toggled while the trigger converts
    trig_and_wait(ch, 40, "toggle");
    u_apb.write(RegTrigEn, 32'(~(1 << ch)) & 32'((1 << NumCh) - 1));
    wait_cycles(5 + int'($urandom % 20));
    u_apb.write(RegTrigEn, 32'((1 << NumCh) - 1));
    trig_and_wait(ch, -1, "after toggle");

    // TRIG_EN cleared in the cycles around the result
    trig_and_wait(ch, 50, "late toggle");
    wait_cycles(47);
    u_apb.write(RegTrigEn, '0);
    u_apb.write(RegTrigEn, 32'((1 << NumCh) - 1));
    trig_and_wait(ch, -1, "after late toggle");

    // results out of the age window, and one that aliases to age 2
    trig_and_wait(ch, 57, "age 57");
    trig_and_wait(ch, 0, "age 0");
    trig_and_wait(ch, 100, "age 100");
    trig_and_wait(ch, 130, "age 130");
    trig_and_wait(ch, -1, "after bad ages");

    // a second result while the first waits
    trig_and_wait(ch, 5, "pending");
    edge_cycle = cyc - 1;
    res = '0;
    res.valid = 1'b1;
    res.code = 11'd800;
    res.tag = tag_t'(edge_cycle + 2 + 8);
    u_macro.inject(ch, edge_cycle + 2 + 10, res);
    trig_and_wait(ch, -1, "after pending drop");
  end

  // long holdoff under traffic
  u_apb.write(RegHoldoff, 32'd300);
  traffic_start(60, '1, 0);
  wait_cycles(4000);
  u_apb.write(RegHoldoff, 32'd10);
  wait_cycles(2000);
  traffic_stop();
  drain();

  u_apb.read(RegErrAge, value);
  if (value != 32'(u_sb.drop_age)) begin
    tb_error($sformatf("ERR_AGE %0d, expected %0d", value, u_sb.drop_age));
  end
  u_apb.read(RegErrPend, value);
  if (value != 32'(u_sb.drop_pend)) begin
    tb_error($sformatf("ERR_PEND %0d, expected %0d", value, u_sb.drop_pend));
  end
  if (u_sb.drop_age != 3 * NumCh || u_sb.drop_pend != NumCh) begin
    tb_error($sformatf("model saw %0d age and %0d pending drops", u_sb.drop_age, u_sb.drop_pend));
  end
endtask

// REBASE UNDER TRAFFIC
task automatic test_rebase();
  logic            [31:0] value;
  longint unsigned        taken_before;
  int                     kind;
  int                     waited;
  tb_start('1);
  traffic_start(60, '1, 5);
  for (int i = 0; i < 15; i++) begin
    wait_cycles(50 + int'($urandom % 300));
    kind = i % 3;
    u_apb.write(RegOffsetFrac, $urandom);
    u_apb.write(RegOffsetLo, $urandom);
    u_apb.write(RegOffsetHi, $urandom, 4'b0011);
    u_apb.write(RegCntLoadLo, $urandom);
    u_apb.write(RegCntLoadHi, (i == 4) ? 32'hFFFF : $urandom);
    taken_before = u_sb.rebases;
    u_apb.write(RegRebase, (kind == 0) ? 32'h1 : (kind == 1) ? 32'h2 : 32'h3);
    // the marker of this rebase is not yet in the FIFO
    u_apb.write(RegRebase, 32'h3, 4'hF, 1'b1);
    waited = 0;
    while (u_sb.rebases == taken_before && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if (u_sb.rebases == taken_before) tb_error($sformatf("rebase %0d never applied", i));
    waited = 0;
    do begin
      u_apb.read(RegStatus, value);
      waited++;
    end while (value[StatusRebaseBusy] && waited < 200);
    if (value[StatusRebaseBusy]) tb_error("REBASE_BUSY stuck");
    u_apb.read_check(RegActOffsetFrac, 32'(u_sb.model_offset[23:0]));
    u_apb.read_check(RegActOffsetLo, u_sb.model_offset[55:24]);
    u_apb.read_check(RegActOffsetHi, 32'(u_sb.model_offset[71:56]));
  end
  traffic_stop();
  drain();
  if (u_sb.rebases != 15) tb_error($sformatf("%0d rebases applied", u_sb.rebases));
endtask

// RESET UNDER TRAFFIC
task automatic test_reset();
  logic            [31:0] value;
  longint unsigned        taken_before;
  tb_start('1);
  for (int r = 0; r < 4; r++) begin
    traffic_start(60, '1, 5);
    u_axis.ready_hold = (r % 2 == 0);
    u_axis.ready_pct  = 30;
    wait_cycles(300 + int'($urandom % 2000));
    traffic_on = 1'b0;

    // reset at a random point inside a cycle
    #(1 + longint'($urandom % (TRefFs - 2)));
    rst_ni = 1'b0;
    repeat (1 + $urandom % 8) @(negedge clk);
    #(1 + longint'($urandom % (TRefFs / 2 - 2)));
    rst_ni = 1'b1;
    do @(posedge clk); while (high_edges != 1);

    // setup phase in cycle 0, answered after the one wait state of every transfer
    u_apb.read(RegId, value);
    if (value != SpecId || u_apb.last_setup_cycle != 0 || u_apb.last_waits != 1) begin
      tb_error($sformatf(
               "ID 0x%08h in setup cycle %0d with %0d waits",
               value,
               u_apb.last_setup_cycle,
               u_apb.last_waits
               ));
    end
    u_apb.write(RegTrigEn, '1);
    u_apb.read_check(RegTrigEn, 32'((1 << NumCh) - 1));
    u_apb.read_check(RegConfig, {8'(FifoDepth), 8'(Latency), 8'(NumEng), 8'(NumCh)});
    u_axis.ready_hold = 1'b1;
    wait_init();

    taken_before = u_sb.events;
    traffic_start(60, '1, 5);
    wait_cycles(1500);
    traffic_stop();
    drain();
    if (u_sb.events - taken_before < 20 * NumCh) begin
      tb_error($sformatf("only %0d events after reset %0d", u_sb.events - taken_before, r));
    end
  end
endtask

// DISPATCH
task automatic run_trigger_test(input string name, inout bit found);
  found = 1'b1;
  case (name)
    "latency": test_latency();
    "all_channels": test_all_channels();
    "edge_interval": test_edge_interval();
    "extrapolate": test_extrapolate();
    "arming": test_arming();
    "rebase": test_rebase();
    "reset": test_reset();
    default: found = 1'b0;
  endcase
endtask
