// Test arithmetic mixes 32- and 64-bit counts, which widen with zero extension on purpose.
// Tests read whole registers and check the fields they need.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

// HELPERS
// A result leaves the macro model one edge before the scoreboard sees it, so the quiet state
// must hold for two edges in a row.
task automatic wait_presented(longint budget, string what);
  longint stop;
  int     quiet_edges;
  stop = cyc + budget;
  quiet_edges = 0;
  while (quiet_edges < 2 && cyc < stop) begin
    @(posedge clk);
    quiet_edges = (u_macro.idle() && u_sb.in_flight() == 0) ? quiet_edges + 1 : 0;
  end
  if (quiet_edges < 2) tb_error($sformatf("%s: events not presented", what));
endtask

// Polls CH_STATUS until the shadow bank is valid and its gain ready.
task automatic wait_shadow_ready(int c, longint budget, string what);
  logic   [31:0] status;
  longint        stop;
  stop = cyc + budget;
  do begin
    ch_status(c, status);
    if (status[StShadowValid] && status[StGainReady]) return;
    wait_cycles(64);
  end while (cyc < stop);
  tb_error($sformatf("%s: channel %0d shadow not ready, status 0x%08h", what, c, status));
endtask

function automatic logic [31:0] strobe_merge(logic [31:0] old_value, logic [31:0] data,
                                             logic [3:0] strb);
  logic [31:0] value;
  value = old_value;
  for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
  return value;
endfunction

function automatic macro_res_t trigger_result(int code, longint present, int age);
  macro_res_t res;
  res = '0;
  res.valid = 1'b1;
  res.code = code_t'(code);
  res.tag = tag_t'(present - longint'(age));
  return res;
endfunction

// RELEASE_LOAD AND RELEASE_EARLY
// A second trigger result arrives in the cycle the first one's lookup starts (S + 57) and is
// accepted, or one cycle earlier and is dropped as a pending collision.
task automatic release_rounds(bit early);
  longint          edge_cycle;
  longint          stop;
  longint          arrive;
  longint unsigned accepted_before;
  longint unsigned pend_before;
  longint unsigned want_pend;
  int              first_age;
  int              second_age;
  logic     [31:0] data;
  int              ages           [4];
  string           name;
  name = early ? "release_early" : "release_load";
  tb_start('1);
  ages = '{1, 17, 40, 56};
  want_pend = 0;
  for (int c = 0; c < NumCh; c++) begin
    for (int round = 0; round < 8; round++) begin
      first_age = early ? 4 + round : ages[round%4];
      second_age = ages[(round + c) % 4];
      accepted_before = u_sb.accepted;
      pend_before = u_sb.drop_pend;
      wait_armed(c, 600);
      edge_cycle = cyc + 2;
      u_macro.trig(c, edge_cycle, longint'($urandom % 32'(TRefFs)), first_age);
      stop = edge_cycle + 2;
      arrive = stop + longint'(ReleaseAge) - (early ? 1 : 0);
      u_macro.inject(c, arrive, trigger_result(556 + int'($urandom % 555), arrive, second_age));
      wait_presented(400, name);
      want_pend += early ? 1 : 0;
      if (u_sb.accepted - accepted_before != (early ? 1 : 2)
          || u_sb.drop_pend - pend_before != (early ? 1 : 0)) begin
        tb_error($sformatf(
                 "%s ch %0d round %0d: second result %0d cycles after S, model accepted %0d",
                 name,
                 c,
                 round,
                 arrive - stop,
                 u_sb.accepted - accepted_before
                 ));
      end
    end
  end

  // An event wrongly taken in the last round leaves up to 127 cycles after its S.
  wait_cycles(2 * Latency);
  drain();
  u_apb.read(RegErrPend, data);
  if (longint'(data) != longint'(want_pend)) begin
    tb_error($sformatf("%s: ERR_PEND %0d, expected %0d", name, data, want_pend));
  end
endtask

// LUT_CLAMP
// A narrow table with the largest step puts both extrapolation clamps inside the code range.
// Channel 0 gets the largest reference, so its gain is below 0.5 and the clamp at 2^26 - 1 shows
// in the fraction. The last channel has no reference and runs at gain 1.0.
function automatic cal_table clamp_table();
  cal_table narrow;
  narrow = new();
  narrow.set_nominal();
  narrow.k_lo = 1000;
  narrow.k_hi = 1100;
  narrow.l_lo = narrow.word[narrow.k_lo];
  narrow.l_hi = narrow.word[narrow.k_hi];
  narrow.step = CalStepMax;
  narrow.span = narrow.k_hi - narrow.k_lo + 1;
  return narrow;
endfunction

// X before its clamp.
function automatic longint clamp_raw_x(cal_table source, int code);
  if (code < source.k_lo) begin
    return longint'(CalFracOne) + source.l_lo - longint'(source.k_lo - code) * source.step;
  end
  if (code > source.k_hi) begin
    return longint'(CalFracOne) + source.l_hi + longint'(code - source.k_hi) * source.step;
  end
  return longint'(CalFracOne) + source.word[code];
endfunction

task automatic lut_clamp();
  cal_table        narrow       [2];
  int              chans        [2];
  longint          gain         [2];
  int              codes        [$];
  int              below;
  int              above;
  longint          raw;
  longint unsigned events_before;
  logic     [31:0] status;
  tb_start('1);
  watch_reset();
  drift_reset();
  u_apb.write(RegCtrl, 32'h1);
  wait_gain_settled();
  chans = '{0, NumCh - 1};
  for (int i = 0; i < 2; i++) begin
    narrow[i] = clamp_table();
    narrow[i].vref = (i == 0) ? 32'(DriftVMax - 1) : 0;
    lut_write_bank(chans[i], 1'b1, narrow[i]);
    sb_load(chans[i], 1, narrow[i]);
  end
  u_apb.write(RegShadowLoaded, (32'h1 << chans[0]) | (32'h1 << chans[1]));
  for (int i = 0; i < 2; i++) wait_shadow_ready(chans[i], 3 * WindowLen, "lut_clamp");

  // Swap just after a gain update, so the pending gains are those of the last window.
  wait_gain_settled();
  for (int i = 0; i < 2; i++) begin
    gain[i] = window_gain(chans[i], 64'(narrow[i].vref));
    u_sb.gain_allow(chans[i], 32'(gain[i]));
  end
  if (gain[0] >= longint'(CalGainOne) / 2) begin
    tb_error($sformatf("lut_clamp: gain 0x%06h is not below 0.5", gain[0]));
  end
  u_apb.write(RegSwap, (32'h1 << chans[0]) | (32'h1 << chans[1]));
  wait_cycles(4);
  for (int i = 0; i < 2; i++) begin
    check_gain(chans[i], gain[i], "lut_clamp swap");
    u_sb.gain_set(chans[i], 32'(gain[i]));
    drift_model[chans[i]].swap(64'(narrow[i].vref), 64'(gain[i]));
    ch_status(chans[i], status);
    if (st_version(status) != 1) tb_error($sformatf("lut_clamp: swap status 0x%08h", status));
  end
  drift_follow_en = 1'b1;
  fork
    drift_follow();
  join_none

  // Codes on both sides of each clamp
  codes = '{0, 1, 300, 537, 538, 539, 540, 999, 1000, 1050, 1100, 1101, 1616, 1617, 1618, 2047};
  below = 0;
  above = 0;
  foreach (codes[j]) begin
    raw = clamp_raw_x(narrow[0], codes[j]);
    if (raw < 0) below++;
    if (raw > longint'(CalXMax)) above++;
  end
  if (below < 3 || above < 3) tb_error("lut_clamp: codes do not reach both clamps");
  events_before = u_sb.events;
  for (int round = 0; round < 2; round++) begin
    foreach (codes[j]) begin
      for (int i = 0; i < 2; i++) begin
        wait_armed(chans[i], 600);
        u_macro.trig(chans[i], cyc + 1, longint'($urandom % 32'(TRefFs)), -1, 1'b0, codes[j]);
      end
      wait_cycles(2);
    end
  end
  drain();
  if (u_sb.events - events_before != 4 * codes.size()) begin
    tb_error($sformatf(
             "lut_clamp: %0d events checked, expected %0d",
             u_sb.events - events_before,
             4 * codes.size()
             ));
  end
  drift_follow_en = 1'b0;
  disable fork;
endtask

// REBASE_DEFER
// Events fill consecutive cycles around the earliest rebase cycle, so the rebase waits for the
// first cycle after them. Rounds without events take the earliest cycle itself.
task automatic rebase_defer();
  longint          edge_first;
  longint          out_first;
  longint          setup;
  longint          want_cycle;
  longint unsigned rebases_before;
  int              busy;
  int              kind;
  int              waited;
  ts_t             offset;
  cyc_t            count;
  tb_start('1);
  for (int round = 0; round < 4 * (NumCh + 1); round++) begin
    busy = round % (NumCh + 1);
    kind = 1 + round % 3;
    offset = {16'($urandom), $urandom, 24'($urandom)};
    count = {16'($urandom), $urandom};
    stage_offset(offset);
    stage_count(count);
    for (int c = 0; c < NumCh; c++) wait_armed(c, 600);

    // One event per cycle from out_first on, the earliest rebase cycle among them.
    edge_first = cyc + 3;
    for (int c = 0; c < busy; c++) begin
      u_macro.trig(c, edge_first + c, longint'($urandom % 32'(TRefFs)));
    end
    out_first = edge_first + 2 + longint'(Latency);
    setup = out_first - 6;
    if (busy > 0) setup += longint'((round / (NumCh + 1)) % busy);
    want_cycle = out_first + busy;
    rebases_before = u_sb.rebases;
    apb_setup_in(setup);
    u_apb.write(RegRebase, 32'(kind));
    if (u_apb.last_setup_cycle != setup) begin
      tb_error($sformatf(
               "rebase_defer: REBASE setup in cycle %0d, wanted %0d", u_apb.last_setup_cycle, setup
               ));
    end
    waited = 0;
    while (u_sb.rebases == rebases_before && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (u_sb.rebases == rebases_before) begin
      tb_error($sformatf("rebase_defer: round %0d never applied", round));
    end else if (u_sb.last_rebase_cycle != want_cycle) begin
      tb_error($sformatf(
               "rebase_defer: model applied round %0d in cycle %0d, events end in %0d",
               round,
               u_sb.last_rebase_cycle,
               want_cycle
               ));
    end
    wait_rebase_done(400);
    if (kind != 2) check_offset(offset);
  end
  stream_settle("rebase_defer");
  if (u_sb.stream.rebase_markers != 4 * (NumCh + 1)) begin
    tb_error($sformatf("rebase_defer: %0d rebase markers", u_sb.stream.rebase_markers));
  end
endtask

// REBASE_FULL
// Single-event groups fill the stream FIFO, output register included, exactly with the sink
// stalled. A rebase then finds no free entry and its marker waits, one more event is dropped
// behind it, and both markers follow the held events once the sink drains.
task automatic single_events(int count, longint budget);
  longint stop;
  int     placed;
  int     next;
  placed = 0;
  next = 0;
  stop = cyc + budget;
  while (placed < count && cyc < stop) begin
    @(posedge clk);
    for (int i = 0; i < NumCh; i++) begin
      next = (next + 1) % NumCh;
      if (trig_arm[next] && !u_macro.consumed[next] && u_macro.trig_q[next].size() == 0) begin
        u_macro.trig(next, cyc + 2, longint'($urandom % 32'(TRefFs)));
        placed++;
        break;
      end
    end
  end
  if (placed < count) tb_error($sformatf("only %0d of %0d single events placed", placed, count));
endtask

task automatic rebase_full();
  logic            [31:0] data;
  logic            [31:0] status;
  ts_t                    offset;
  cyc_t                   count;
  longint unsigned        seen_before;
  string                  tail;
  tb_start('1);
  u_apb.read(RegConfig, data);
  if (32'(data[31:24]) != SpecFifoRecords / 8) begin
    tb_error($sformatf("CONFIG 0x%08h, FIFO depth field expected %0d", data, SpecFifoRecords / 8));
  end
  sink_ready(0);
  wait_cycles(4);

  // Fill to exactly full
  single_events(SpecFifoRecords, 200 * SpecFifoRecords);
  wait_presented(400, "rebase_full fill");
  if (u_sb.stream.groups_seen != SpecFifoRecords
      || u_sb.stream.events_seen != SpecFifoRecords) begin
    tb_error($sformatf(
             "rebase_full: %0d groups with %0d events presented, expected %0d single events",
             u_sb.stream.groups_seen,
             u_sb.stream.events_seen,
             SpecFifoRecords
             ));
  end
  u_apb.read(RegDropEvents, data);
  if (data != 0) begin
    tb_error($sformatf("rebase_full: %0d events dropped before the FIFO is full", data));
  end
  if (u_sb.stream.records != 0) tb_error("rebase_full: records left a stalled sink");

  // Rebase with no free entry
  offset = {16'($urandom), $urandom, 24'($urandom)};
  count  = {16'($urandom), $urandom};
  stage_offset(offset);
  stage_count(count);
  u_apb.write(RegRebase, 32'h3);
  wait_cycles(100);
  u_apb.read(RegStatus, status);
  if (!status[StatusRebaseBusy]) tb_error("rebase_full: REBASE_BUSY clear while the marker waits");
  u_apb.write(RegRebase, 32'h3, 4'hF, 1'b1);
  check_offset(offset);
  if (u_sb.rebases != 1) tb_error("rebase_full: rebase not applied while the FIFO is full");

  // One more event is dropped
  seen_before = u_sb.stream.events_seen;
  single_events(1, 400);
  wait_presented(400, "rebase_full drop");
  u_apb.read(RegDropEvents, data);
  if (data != 1) begin
    tb_error($sformatf("rebase_full: DROP_EVENTS %0d after one event past full", data));
  end
  if (u_sb.stream.events_seen != seen_before + 1) begin
    tb_error("rebase_full: extra event not presented");
  end

  // Drain
  stream_settle("rebase_full");
  wait_rebase_done(100);
  tail = kinds_after(u_sb.stream.kind_log.size() - 3, 3);
  if (u_sb.stream.records != SpecFifoRecords + 2 || tail != "erg") begin
    tb_error($sformatf(
             "rebase_full: %0d records ending \"%s\", expected %0d ending \"erg\"",
             u_sb.stream.records,
             tail,
             SpecFifoRecords + 2
             ));
  end
endtask

// WINDOW_RMW
// Partly strobed LUT_DATA and EDGE writes merge into the stored word. Words of the span take
// low-byte changes only, which keeps the table monotone, and the table is then swapped in and
// triggered at every changed code.
typedef struct {
  logic [11:0] addr;
  logic [31:0] data;
  logic [3:0]  strb;
} rmw_write_t;

function automatic logic [31:0] edge_value(cal_table source, logic [11:0] addr);
  case (addr)
    RegEdgeKLo: return source.k_lo;
    RegEdgeKHi: return source.k_hi;
    RegEdgeLLo: return source.l_lo;
    RegEdgeLHi: return source.l_hi;
    RegEdgeStep: return source.step;
    default: return source.vref;
  endcase
endfunction

function automatic void edge_store(cal_table source, logic [11:0] addr, logic [31:0] value);
  case (addr)
    RegEdgeKLo: source.k_lo = value & 32'h7FF;
    RegEdgeKHi: source.k_hi = value & 32'h7FF;
    RegEdgeLLo: source.l_lo = value & 32'hFF_FFFF;
    RegEdgeLHi: source.l_hi = value & 32'hFF_FFFF;
    RegEdgeStep: source.step = value & 32'hFFFF;
    default: source.vref = value & 32'hFF_FFFF;
  endcase
endfunction

task automatic window_rmw();
  cal_table           model;
  cal_table           seen;
  logic        [31:0] data;
  logic        [31:0] status;
  logic        [31:0] want;
  logic        [ 3:0] strb;
  int                 c;
  int                 index;
  int                 codes      [$];
  rmw_write_t         edge_w     [$];
  string              diff;
  longint unsigned    events_before;
  tb_start('1);
  watch_reset();
  u_apb.write(RegCtrl, 32'h0);
  c = NumCh - 1;
  model = new();
  model.set_nominal();
  lut_write_bank(c, 1'b1, model);

  // Words outside the span, every strobe pattern but the full and the empty one
  u_apb.write(RegLutSel, 32'h100 | 32'(c));
  for (int s = 1; s < 15; s++) begin
    index = 40 + s;
    if (s % 2 == 1) index = 1900 + s;
    strb = 4'(s);
    data = $urandom;
    u_apb.write(RegLutIndex, index);
    u_apb.write(RegLutData, data, strb);
    u_apb.read_check(RegLutIndex, index + 1);
    model.word[index] = strobe_merge(model.word[index], data, strb) & 32'hFF_FFFF;
    u_apb.write(RegLutIndex, index);
    u_apb.read_check(RegLutData, model.word[index]);
  end

  // Low bytes of words in the span
  codes = '{556, 700, 701, 888, 1024, 1110};
  foreach (codes[i]) begin
    data = $urandom;
    u_apb.write(RegLutIndex, codes[i]);
    u_apb.write(RegLutData, data, 4'b0001);
    model.word[codes[i]] = strobe_merge(model.word[codes[i]], data, 4'b0001);
  end

  // Edge registers, each left at its model value
  edge_w = '{
      '{RegEdgeKLo, 32'h0000_0100, 4'b0010},
      '{RegEdgeKLo, 32'hFFFF_FFFF, 4'b0010},
      '{RegEdgeKLo, 32'h0000_0200, 4'b0010},
      '{RegEdgeKHi, 32'h0000_0356, 4'b0010},
      '{RegEdgeKHi, 32'hFFFF_0456, 4'b0011},
      '{RegEdgeLLo, 32'h00AB_0000, 4'b0100},
      '{RegEdgeLLo, 32'h0000_0000, 4'b0100},
      '{RegEdgeLHi, 32'h0000_3300, 4'b1010},
      '{RegEdgeStep, 32'h0000_1200, 4'b0010},
      '{RegEdgeStep, 32'hFF00_75F7, 4'b1010},
      '{RegEdgeVref, 32'h0012_3456, 4'b0110},
      '{RegEdgeVref, 32'h0000_0000, 4'b0111}
  };
  foreach (edge_w[i]) begin
    u_apb.write(edge_w[i].addr, edge_w[i].data, edge_w[i].strb);
    want = strobe_merge(edge_value(model, edge_w[i].addr), edge_w[i].data, edge_w[i].strb);
    edge_store(model, edge_w[i].addr, want);
    u_apb.read_check(edge_w[i].addr, edge_value(model, edge_w[i].addr));
  end
  model.l_lo = model.word[model.k_lo];
  model.l_hi = model.word[model.k_hi];
  u_apb.write(RegEdgeLLo, model.l_lo);
  u_apb.write(RegEdgeLHi, model.l_hi);
  if (model.k_lo != NomKLo || model.k_hi != NomKHi || model.step != NomStep
      || model.vref != 0) begin
    tb_error($sformatf(
             "window_rmw: model edges %0d %0d %0d, V_ref %0d",
             model.k_lo,
             model.k_hi,
             model.step,
             model.vref
             ));
  end

  // The active bank refuses a partly strobed write too.
  u_apb.write(RegLutSel, 32'(c));
  u_apb.write(RegLutIndex, 800);
  u_apb.write(RegLutData, 32'h0, 4'b0001, 1'b1);
  u_apb.read_check(RegLutIndex, 800);
  u_apb.read_check(RegLutData, ref_nominal_word(800));

  // Read back, load and swap
  lut_read_bank(c, 1'b1, seen);
  diff = seen.compare(model, 1'b1);
  if (diff != "") tb_error({"window_rmw: shadow bank ", diff});
  sb_load(c, 1, model);
  u_apb.write(RegShadowLoaded, 32'h1 << c);
  wait_shadow_ready(c, 3 * WindowLen, "window_rmw");
  u_apb.write(RegSwap, 32'h1 << c);
  wait_cycles(4);
  ch_status(c, status);
  if (st_version(status) != 1 || !status[StActiveBank]) begin
    tb_error($sformatf("window_rmw: swap status 0x%08h", status));
  end

  // Each changed code through the lookup
  events_before = u_sb.events;
  foreach (codes[i]) begin
    wait_armed(c, 600);
    u_macro.trig(c, cyc + 1, longint'($urandom % 32'(TRefFs)), -1, 1'b0, codes[i]);
    wait_cycles(2);
  end
  drain();
  if (u_sb.events - events_before != codes.size()) begin
    tb_error($sformatf("window_rmw: %0d events checked", u_sb.events - events_before));
  end
endtask

// WINDOW_LOOKUP
// Reads of channel 0's active bank are placed so that a lookup starts a few cycles before or
// after the window request, or in its cycle. Only a lookup on channel 0 in the request cycle
// may delay the read. The request goes out two cycles after the setup phase.
localparam longint WindowRequestLag = 2;

// One active-bank read with the lookups of each channel starting at the given offsets from
// the request cycle. An offset of WindowNoLookup places no trigger on the channel.
localparam int WindowNoLookup = 1000;

task automatic window_lookup_read(int offsets[NumCh], int index, bit active, string what,
                                  output int unsigned waits);
  longint      setup;
  longint      request;
  logic [31:0] data;
  for (int c = 0; c < NumCh; c++) if (offsets[c] != WindowNoLookup) wait_armed(c, 600);
  u_apb.write(RegLutSel, {23'h0, active, 8'h0});
  u_apb.write(RegLutIndex, index);
  setup = cyc + 80;
  request = setup + WindowRequestLag;

  // The lookup starts 57 cycles after S, and S is two cycles after the edge.
  for (int c = 0; c < NumCh; c++) begin
    if (offsets[c] == WindowNoLookup) continue;
    u_macro.trig(c, request + offsets[c] - longint'(ReleaseAge) - 2,
                 longint'($urandom % 32'(TRefFs)));
  end
  apb_setup_in(setup);
  u_apb.read(RegLutData, data);
  waits = u_apb.last_waits;
  if (u_apb.last_setup_cycle != setup) begin
    tb_error($sformatf("%s: setup in cycle %0d, wanted %0d", what, u_apb.last_setup_cycle, setup));
  end
  if (data != ref_nominal_word(index)) begin
    tb_error($sformatf(
             "%s: word %0d reads 0x%08h, expected 0x%08h",
             what,
             index,
             data,
             ref_nominal_word(index)
             ));
  end
  u_apb.read(RegLutIndex, data);
  if (data[10:0] != 11'(index + 1)) begin
    tb_error($sformatf("%s: LUT_INDEX %0d after reading word %0d", what, data[10:0], index));
  end
  wait_presented(400, what);
endtask

task automatic window_lookup();
  int              offsets       [NumCh];
  int unsigned     base;
  int unsigned     waits;
  int              index;
  int              met;
  longint unsigned events_before;
  longint unsigned events_want;
  logic     [31:0] status;
  string           what;
  tb_start('1);
  u_apb.write(RegCalEn, 0);
  ch_status(0, status);
  events_before = u_sb.events;
  events_want = 0;

  // Reads with no lookup
  foreach (offsets[c]) offsets[c] = WindowNoLookup;
  base = 0;
  for (int round = 0; round < 3; round++) begin
    index = 556 + int'($urandom % 555);
    window_lookup_read(offsets, index, status[StActiveBank], "window_lookup alone", waits);
    if (round > 0 && waits != base) begin
      tb_error($sformatf("window_lookup: quiet reads took %0d and %0d wait states", base, waits));
    end
    base = waits;
  end

  // Channel 0 lookup swept around the request cycle
  met = 0;
  for (int offset = -3; offset <= 3; offset++) begin
    foreach (offsets[c]) offsets[c] = WindowNoLookup;
    offsets[0] = offset;
    index = int'($urandom % NumBins);
    what = $sformatf("window_lookup offset %0d", offset);
    window_lookup_read(offsets, index, status[StActiveBank], what, waits);
    events_want++;
    if (offset == 0 && waits < base + 1) begin
      tb_error($sformatf("%s: %0d wait states, a quiet read takes %0d", what, waits, base));
    end
    if (offset != 0 && waits != base) begin
      tb_error($sformatf("%s: %0d wait states, a quiet read takes %0d", what, waits, base));
    end
    if (waits > base) met++;
  end
  if (met == 0) tb_error("window_lookup: no read met a lookup");

  // Other channels in consecutive cycles around the request, with and without channel 0
  for (int round = 0; round < 6; round++) begin
    foreach (offsets[c]) offsets[c] = (c + round) % 3 - 1;
    if (round % 2 == 0) offsets[0] = WindowNoLookup;
    else offsets[0] = 0;
    index = int'($urandom % NumBins);
    what = $sformatf("window_lookup others round %0d", round);
    window_lookup_read(offsets, index, status[StActiveBank], what, waits);
    foreach (offsets[c]) if (offsets[c] != WindowNoLookup) events_want++;
    if (round % 2 == 0 && waits != base) begin
      tb_error($sformatf(
               "%s: %0d wait states without a channel 0 lookup, a quiet read takes %0d",
               what,
               waits,
               base
               ));
    end
    if (round % 2 == 1 && waits < base + 1) begin
      tb_error($sformatf("%s: %0d wait states, a quiet read takes %0d", what, waits, base));
    end
  end

  drain();
  if (u_sb.events - events_before != events_want) begin
    tb_error($sformatf(
             "window_lookup: %0d events checked, expected %0d",
             u_sb.events - events_before,
             events_want
             ));
  end
endtask

// DISPATCH
task automatic run_cover_test(input string name, inout bit found);
  case (name)
    "release_load": release_rounds(1'b0);
    "release_early": release_rounds(1'b1);
    "lut_clamp": lut_clamp();
    "rebase_defer": rebase_defer();
    "rebase_full": rebase_full();
    "window_rmw": window_rmw();
    "window_lookup": window_lookup();
    default: return;
  endcase
  found = 1'b1;
endtask

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHEXPAND */
