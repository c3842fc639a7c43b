// Calibration, drift and stream-log part of the reference model.

// The model computes in 64 bits, and narrower operands widen with zero extension on purpose.
// Record and lane arguments are whole structures of which each function reads some fields.
// The classes live in this include file rather than in files of their own.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */

// CONSTANTS
localparam int unsigned CalBins = ctdc_pkg::NumBins;
localparam longint unsigned CalFracOne = 64'd1 << ctdc_pkg::FracW;
localparam longint unsigned CalLutMax = CalFracOne - 1;
localparam longint unsigned CalXMax = (64'd1 << ctdc_pkg::XW) - 1;
localparam longint unsigned CalGainOne = 64'd1 << ctdc_pkg::GainFracW;
localparam longint unsigned DriftVMax = 64'd1 << ctdc_pkg::VrefW;
localparam int unsigned CalStepMax = (1 << ctdc_pkg::StepW) - 1;

// LUT TABLE
// One bank of a channel: table words, edge registers, reference and check results.
class cal_table;
  int unsigned word       [CalBins];
  int unsigned k_lo;
  int unsigned k_hi;
  int unsigned l_lo;
  int unsigned l_hi;
  int unsigned step;
  int unsigned vref;
  int unsigned span;
  int unsigned total;
  bit          pass;
  bit          fail_sat;
  bit          fail_span;
  bit          fail_total;

  function void set_nominal();
    longint value;
    for (int k = 0; k < CalBins; k++) begin
      value = longint'(ctdc_pkg::NomStep) * k + longint'(ctdc_pkg::NomBias);
      if (value < 0) value = 0;
      if (value > longint'(CalLutMax)) value = longint'(CalLutMax);
      word[k] = 32'(value);
    end
    k_lo = ctdc_pkg::NomKLo;
    k_hi = ctdc_pkg::NomKHi;
    l_lo = word[k_lo];
    l_hi = word[k_hi];
    step = ctdc_pkg::NomStep;
    vref = 0;
    span = k_hi - k_lo + 1;
    total = 0;
    pass = 1'b1;
    fail_sat = 1'b0;
    fail_span = 1'b0;
    fail_total = 1'b0;
  endfunction

  function cal_table copy();
    cal_table other;
    other = new();
    other.word = word;
    other.k_lo = k_lo;
    other.k_hi = k_hi;
    other.l_lo = l_lo;
    other.l_hi = l_hi;
    other.step = step;
    other.vref = vref;
    other.span = span;
    other.total = total;
    other.pass = pass;
    other.fail_sat = fail_sat;
    other.fail_span = fail_span;
    other.fail_total = fail_total;
    return other;
  endfunction

  function ctdc_pkg::lut_edge_t edges();
    ctdc_pkg::lut_edge_t value;
    value.k_lo = ctdc_pkg::code_t'(k_lo);
    value.k_hi = ctdc_pkg::code_t'(k_hi);
    value.l_lo = ctdc_pkg::lut_word_t'(l_lo);
    value.l_hi = ctdc_pkg::lut_word_t'(l_hi);
    value.step = ctdc_pkg::step_t'(step);
    return value;
  endfunction

  // First difference against another table, or an empty string.
  function string compare(cal_table other, bit with_vref);
    bit step_differs;
    step_differs = (step != other.step);
    for (int k = 0; k < CalBins; k++) begin
      if (word[k] != other.word[k]) begin
        return $sformatf("word %0d is %0d, expected %0d", k, word[k], other.word[k]);
      end
    end
    if (k_lo != other.k_lo || k_hi != other.k_hi || l_lo != other.l_lo || l_hi != other.l_hi
        || step_differs) begin
      return $sformatf(
          "edges %0d %0d %0d %0d %0d, expected %0d %0d %0d %0d %0d",
          k_lo,
          k_hi,
          l_lo,
          l_hi,
          step,
          other.k_lo,
          other.k_hi,
          other.l_lo,
          other.l_hi,
          other.step
      );
    end
    if (with_vref && vref != other.vref) begin
      return $sformatf("V_ref %0d, expected %0d", vref, other.vref);
    end
    return "";
  endfunction

  function bit nondecreasing();
    for (int k = 1; k < CalBins; k++) begin
      if (word[k] < word[k-1]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Check of a table loaded through the window, with sums taken without wrap. Returns an empty
  // string when the table passes, or the first rule it breaks.
  function string load_fault();
    if (k_lo > k_hi) return $sformatf("k_lo %0d above k_hi %0d", k_lo, k_hi);
    for (int k = k_lo + 1; k <= k_hi; k++) begin
      if (word[k] < word[k-1]) return $sformatf("word %0d below word %0d", k, k - 1);
    end
    if (longint'(l_lo) > longint'(word[k_lo]) + longint'(step)) return "L_lo above L[k_lo] + w";
    if (longint'(word[k_hi]) > longint'(l_hi) + longint'(step)) return "L[k_hi] above L_hi + w";
    return "";
  endfunction

  // Cycles from the command to the end of the check: one word a cycle and four more, or two
  // when the edges are out of order.
  function int unsigned load_end();
    return (k_lo > k_hi) ? 2 : k_hi - k_lo + 5;
  endfunction

  // Interval X in 2.24 fixed point, extrapolated with the mean step outside k_lo to k_hi.
  function longint unsigned interval(int unsigned code);
    longint value;
    if (code < k_lo) begin
      value = longint'(CalFracOne) + l_lo - longint'(k_lo - code) * step;
      if (value < 0) value = 0;
    end else if (code > k_hi) begin
      value = longint'(CalFracOne) + l_hi + longint'(code - k_hi) * step;
      if (value > longint'(CalXMax)) value = longint'(CalXMax);
    end else begin
      value = longint'(CalFracOne) + word[code];
    end
    return longint'(value);
  endfunction

  function int unsigned frac(int unsigned code, int unsigned gain, bit ovf);
    longint unsigned corrected;
    longint          value;
    if (ovf) return 0;
    corrected = (longint'(gain) * interval(code)) >> ctdc_pkg::GainFracW;
    value = longint'(2 * CalFracOne) - longint'(corrected);
    if (value < 0) value = 0;
    if (value > longint'(CalLutMax)) value = longint'(CalLutMax);
    return 32'(value);
  endfunction
endclass

// Table built from a finished histogram, per the bin-centre rule.
function automatic cal_table cal_build_table(const ref int unsigned hist[CalBins],
                                             input int unsigned m, input int unsigned span_min,
                                             input int unsigned span_max, input bit sat);
  cal_table        result;
  longint unsigned cum;
  longint unsigned cum_prev;
  longint unsigned centre;
  bit              seen;
  int unsigned     span_low;
  result = new();
  cum = 0;
  seen = 1'b0;
  result.k_lo = 0;
  result.k_hi = 0;
  for (int k = 0; k < CalBins; k++) begin
    cum_prev = cum;
    cum += hist[k];
    centre = (cum_prev + cum) << (23 - m);
    result.word[k] = 32'((centre > CalLutMax) ? CalLutMax : centre);
    if (hist[k] != 0) begin
      if (!seen) result.k_lo = k;
      result.k_hi = k;
      seen = 1'b1;
    end
  end
  result.total = 32'(cum);
  result.span  = seen ? result.k_hi - result.k_lo + 1 : 0;
  result.l_lo  = result.word[result.k_lo];
  result.l_hi  = result.word[result.k_hi];
  // A span below SpanFloor gives a step past 16 bits, which saturates.
  result.step  = (result.span == 0) ? 0 : 32'(CalFracOne / result.span);
  if (result.step > CalStepMax) result.step = CalStepMax;
  result.vref = 0;
  span_low = (span_min > ctdc_pkg::SpanFloor) ? span_min : ctdc_pkg::SpanFloor;
  result.fail_sat = sat;
  result.fail_total = (cum != (64'd1 << m));
  result.fail_span = (result.span < span_low) || (result.span > span_max);
  result.pass = !result.fail_sat && !result.fail_total && !result.fail_span;
  return result;
endfunction

// Histogram that a source uniform over (T_ref, 2 T_ref] gives, to the nearest hit, on bins with
// the given lower edges in femtoseconds. The cumulative count is rounded, so the total is 2^M.
function automatic void cal_uniform_hist(const ref longint edge_fs[CalBins], input int unsigned m,
                                         ref int unsigned hist[CalBins]);
  longint unsigned full;
  longint unsigned cum;
  longint unsigned cum_prev;
  longint          above;
  full = 64'd1 << m;
  cum_prev = 0;
  for (int k = 0; k < CalBins; k++) begin
    if (k == CalBins - 1) begin
      cum = full;
    end else begin
      above = edge_fs[k+1] - TRefFs;
      if (above < 0) above = 0;
      if (above > TRefFs) above = TRefFs;
      cum = (64'(above) * full + 64'(TRefFs / 2)) / 64'(TRefFs);
    end
    hist[k]  = 32'(cum - cum_prev);
    cum_prev = cum;
  end
endfunction

// Histogram recovered from table words read back at a given M. Returns 0 when a word is not a
// bin centre of any histogram, for example an odd multiple or a step back.
function automatic bit cal_hist_from_table(const ref int unsigned word[CalBins],
                                           input int unsigned m, ref int unsigned hist[CalBins]);
  longint unsigned full;
  longint unsigned pair;
  longint unsigned cum;
  longint unsigned unit;
  full = 64'd1 << m;
  unit = 64'd1 << (23 - m);
  cum  = 0;
  for (int k = 0; k < CalBins; k++) begin
    // The clamp is reached only once the total is complete, and the bins after it are empty.
    if (word[k] == CalLutMax) begin
      if (cum != full) return 1'b0;
      hist[k] = 0;
      continue;
    end
    if (word[k] % unit != 0) return 1'b0;
    pair = word[k] / unit;
    if (pair < 2 * cum) return 1'b0;
    hist[k] = 32'(pair - 2 * cum);
    cum += hist[k];
  end
  return 1'b1;
endfunction

// COLLECTION
// Monitor windows close with the strobe in cycle WindowLen - 1 + j x WindowLen. A hit is counted
// a few cycles after it is presented, so each window also keeps the hits presented in its last
// CalNearMax cycles, which the reference may assign to the next window.
localparam int unsigned CalNearMax = 8;

function automatic longint unsigned cal_window_of(longint unsigned cycle);
  return cycle / ctdc_pkg::WindowLen;
endfunction

// Counts the selected channel's calibration hits the way the engine must.
class cal_collection;
  int unsigned m;
  int unsigned bin_shift;
  int unsigned span_min;
  int unsigned span_max;
  int unsigned hist[CalBins];
  int unsigned counted;
  bit sat;
  bit done;
  bit keep_codes;
  int unsigned code[$];  // every counted code, in order, when keep_codes is set
  longint unsigned first_window;
  int unsigned win_hits[$];  // hits per window from first_window on
  int unsigned win_near[$];  // CalNearMax entries per window, hits by distance to its close

  function new(int unsigned m_i, int unsigned bin_shift_i, int unsigned span_min_i,
               int unsigned span_max_i, bit keep_codes_i);
    m = m_i;
    bin_shift = bin_shift_i;
    span_min = span_min_i;
    span_max = span_max_i;
    keep_codes = keep_codes_i;
    counted = 0;
    sat = 1'b0;
    done = 1'b0;
    first_window = 0;
    foreach (hist[k]) hist[k] = 0;
  endfunction

  function longint unsigned bin_limit();
    return (bin_shift >= m) ? 64'd1 : (64'd1 << (m - bin_shift));
  endfunction

  // Adds one hit presented in a given cycle. Returns 1 when the hit is counted.
  function bit add_hit(int unsigned code_i, longint unsigned cycle);
    longint unsigned window;
    longint unsigned close;
    int unsigned     slot;
    if (done) return 1'b0;
    hist[code_i]++;
    counted++;
    if (keep_codes) code.push_back(code_i);

    window = cal_window_of(cycle);
    if (win_hits.size() == 0) first_window = window;
    while (first_window + win_hits.size() <= window) begin
      win_hits.push_back(0);
      for (int d = 0; d < CalNearMax; d++) win_near.push_back(0);
    end
    slot = 32'(window - first_window);
    win_hits[slot] = win_hits[slot] + 1;
    close = (window + 1) * ctdc_pkg::WindowLen - 1;
    if (close - cycle < CalNearMax) begin
      slot = slot * CalNearMax + 32'(close - cycle);
      win_near[slot] = win_near[slot] + 1;
    end

    if (hist[code_i] >= bin_limit()) begin
      sat  = 1'b1;
      done = 1'b1;
    end else if (counted == (32'd1 << m)) begin
      done = 1'b1;
    end
    return 1'b1;
  endfunction

  function cal_table build();
    return cal_build_table(hist, m, span_min, span_max, sat);
  endfunction

  // Last window a hit may be counted in, whose counts close the reference.
  function longint unsigned last_window();
    return first_window + win_hits.size();
  endfunction

  // Hit-weighted mean of V with every hit counted delay cycles after it was presented.
  // window_v holds V of window j at index j. Returns -1 if a needed window is missing.
  function longint vref_for_delay(const ref longint window_v[$], input int unsigned delay);
    longint unsigned sum;
    longint unsigned moved;
    longint unsigned stay;
    longint unsigned window;
    sum = 0;
    foreach (win_hits[i]) begin
      window = first_window + i;
      moved  = 0;
      for (int d = 0; d < delay && d < CalNearMax; d++) moved += win_near[i*CalNearMax+d];
      stay = win_hits[i] - moved;
      if (window + 1 >= window_v.size() || window_v[window] < 0 || window_v[window+1] < 0) begin
        return -1;
      end
      sum += stay * longint'(window_v[window]) + moved * longint'(window_v[window+1]);
    end
    return longint'(sum >> m);
  endfunction

  // Range of the reference over every counting delay up to CalNearMax cycles.
  function bit vref_range(const ref longint window_v[$], output longint low, output longint high);
    longint value;
    low  = -1;
    high = -1;
    for (int d = 0; d <= CalNearMax; d++) begin
      value = vref_for_delay(window_v, d);
      if (value < 0) return 1'b0;
      if (low < 0 || value < low) low = value;
      if (value > high) high = value;
    end
    return 1'b1;
  endfunction
endclass

// DRIFT
function automatic longint unsigned drift_recip(longint unsigned count);
  return (count == 0) ? 0 : ((64'd1 << ctdc_pkg::DriftK) / count);
endfunction

// V of one window, or -1 for counts that are a fault whatever the reference.
function automatic longint drift_v(longint unsigned start, longint unsigned stop);
  longint unsigned v;
  if (start == 0 || stop == 0 || stop <= start) return -1;
  v = drift_recip(start) - drift_recip(stop);
  if (v >= DriftVMax) return -1;
  return longint'(v);
endfunction

// Gain against a reference, or -1 on a fault. A zero reference gives 1.0.
function automatic longint drift_gain(longint v, longint unsigned vref);
  longint unsigned gain;
  if (v < 0) return -1;
  if (vref == 0) return longint'(CalGainOne);
  gain = (longint'(v) << ctdc_pkg::GainFracW) / vref;
  if (gain >= 4 * CalGainOne) return -1;
  return longint'(gain);
endfunction

// Active gain of one channel, updated window by window.
class drift_channel;
  longint unsigned vref;
  longint unsigned gain;
  bit              fault;

  function new();
    vref  = 0;
    gain  = CalGainOne;
    fault = 1'b0;
  endfunction

  function void window(longint unsigned start, longint unsigned stop);
    longint next;
    next = drift_gain(drift_v(start, stop), vref);
    if (next < 0) fault = 1'b1;
    else gain = longint'(next);
  endfunction

  function void swap(longint unsigned new_vref, longint unsigned pending_gain);
    vref = new_vref;
    gain = pending_gain;
  endfunction
endclass

// STREAM RECORDS
function automatic logic [127:0] stream_event_record(ctdc_pkg::tp_lane_t lane);
  logic [127:0] rec;
  rec = '0;
  rec[127:126] = ctdc_pkg::RecEvent;
  rec[125] = lane.ovf;
  rec[122:120] = lane.ch;
  rec[119:112] = lane.ver;
  rec[71:0] = lane.ts;
  return rec;
endfunction

function automatic logic [127:0] stream_gap_record(longint unsigned lost, ctdc_pkg::ts_t ts);
  logic [127:0] rec;
  rec = '0;
  rec[127:126] = ctdc_pkg::RecGap;
  rec[111:80] = (lost > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : lost[31:0];
  rec[71:0] = ts;
  return rec;
endfunction

function automatic logic [127:0] stream_rebase_record(bit load_cnt, bit set_offset,
                                                      ctdc_pkg::cyc_t cnt, ctdc_pkg::ts_t offset);
  logic [127:0] rec;
  rec = '0;
  rec[127:126] = ctdc_pkg::RecRebase;
  rec[125] = load_cnt;
  rec[124] = set_offset;
  rec[119:72] = cnt;
  rec[71:0] = offset;
  return rec;
endfunction

// STREAM CHECK
// Matches the records leaving on the stream against the groups presented on tp_o and the
// rebases applied, in order. Each group is either written whole or counted by the gap marker
// that precedes the next record after it. A run of dropped groups gets exactly one marker, so two
// gap markers in a row are an error unless a rebase marker stands between them. Errors are
// counted and the first few printed.
typedef struct {
  longint unsigned    cycle;
  bit                 is_rebase;
  bit                 load_cnt;
  bit                 set_offset;
  ctdc_pkg::cyc_t     cnt;
  ctdc_pkg::ts_t      offset;
  ctdc_pkg::tp_lane_t lane[$];
} stream_item_t;

class stream_check;
  string name;
  int unsigned fifo_depth;
  int unsigned marker_max;  // markers that can be pending together
  stream_item_t expect_q[$];
  int unsigned lane_pos;  // events of the front group already matched
  longint unsigned groups_seen;
  longint unsigned events_seen;
  longint unsigned events_kept;
  longint unsigned events_lost;
  longint unsigned gap_markers;
  longint unsigned rebase_markers;
  longint unsigned records;
  longint unsigned errors;
  longint unsigned drop_runs;  // runs of dropped groups between kept records
  longint unsigned gap_repeats;  // gap markers straight after another one
  bit last_was_drop;
  logic [71:0] last_ts;
  bit have_last_ts;
  byte kind_log[$];  // "e", "g" or "r" per record, in stream order
  // Occupancy bookkeeping: cycle each group was presented and kept/dropped, cycle of each pop.
  longint unsigned kept_group_cycle[$];
  int unsigned kept_group_size[$];
  longint unsigned kept_first_record[$];  // stream position of each kept group's records
  longint unsigned kept_last_record[$];
  longint unsigned drop_group_cycle[$];
  int unsigned drop_group_size[$];
  longint unsigned pop_cycle[$];

  function new(string name_i, int unsigned fifo_depth_i);
    name = name_i;
    fifo_depth = fifo_depth_i;
    marker_max = 3;
    lane_pos = 0;
    groups_seen = 0;
    events_seen = 0;
    events_kept = 0;
    events_lost = 0;
    gap_markers = 0;
    rebase_markers = 0;
    records = 0;
    errors = 0;
    drop_runs = 0;
    gap_repeats = 0;
    last_was_drop = 1'b0;
    have_last_ts = 1'b0;
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR %s: %s", name, msg);
  endfunction

  function void push_group(longint unsigned cycle, const ref ctdc_pkg::tp_lane_t lane[$]);
    stream_item_t item;
    if (lane.size() == 0) return;
    item.cycle = cycle;
    item.is_rebase = 1'b0;
    item.lane = lane;
    expect_q.push_back(item);
    groups_seen++;
    events_seen += lane.size();
  endfunction

  function void push_rebase(longint unsigned cycle, bit load_cnt, bit set_offset,
                            ctdc_pkg::cyc_t cnt, ctdc_pkg::ts_t offset);
    stream_item_t item;
    item.cycle = cycle;
    item.is_rebase = 1'b1;
    item.load_cnt = load_cnt;
    item.set_offset = set_offset;
    item.cnt = cnt;
    item.offset = offset;
    expect_q.push_back(item);
  endfunction

  // Time order modulo 2^72, so that a counter wrap is no step back.
  function void order_check(logic [71:0] ts, string what);
    logic [71:0] step;
    step = ts - last_ts;
    kind_log.push_back(what.getc(0));
    if (have_last_ts && step[71]) begin
      fail($sformatf("%s ts %0h before previous %0h", what, ts, last_ts));
    end
    last_ts = ts;
    have_last_ts = 1'b1;
  endfunction

  function void pop_record(longint unsigned cycle, logic [127:0] data);
    logic [127:0]    want;
    longint unsigned lost;
    longint unsigned sum;
    ctdc_pkg::ts_t   last_lost_ts;
    records++;
    pop_cycle.push_back(cycle);
    if ($isunknown(data)) begin
      fail($sformatf("record %0d has unknown bits %h", records, data));
      return;
    end
    case (data[127:126])
      ctdc_pkg::RecEvent: begin
        if (expect_q.size() == 0 || expect_q[0].is_rebase) begin
          fail($sformatf("event record %h with no group expected", data));
          return;
        end
        want = stream_event_record(expect_q[0].lane[lane_pos]);
        if (data !== want) begin
          fail($sformatf(
               "event record %h, expected %h (group of cycle %0d, lane %0d)",
               data,
               want,
               expect_q[0].cycle,
               lane_pos
               ));
        end
        if (lane_pos == 0) begin
          kept_group_cycle.push_back(expect_q[0].cycle);
          kept_group_size.push_back(expect_q[0].lane.size());
          kept_first_record.push_back(records);
          kept_last_record.push_back(records + expect_q[0].lane.size() - 1);
        end
        order_check(data[71:0], "event");
        events_kept++;
        last_was_drop = 1'b0;
        lane_pos++;
        if (lane_pos == expect_q[0].lane.size()) begin
          void'(expect_q.pop_front());
          lane_pos = 0;
        end
      end
      ctdc_pkg::RecGap: begin
        gap_markers++;
        lost = data[111:80];
        if (lane_pos != 0) begin
          fail($sformatf("gap marker inside a group at cycle %0d", cycle));
          lane_pos = 0;
          void'(expect_q.pop_front());
        end
        sum = 0;
        last_lost_ts = '0;
        while (sum < lost) begin
          if (expect_q.size() == 0 || expect_q[0].is_rebase) begin
            fail($sformatf(
                 "gap marker counts %0d lost, only %0d before the next rebase or end", lost, sum));
            break;
          end
          sum += expect_q[0].lane.size();
          last_lost_ts = expect_q[0].lane[$].ts;
          drop_group_cycle.push_back(expect_q[0].cycle);
          drop_group_size.push_back(expect_q[0].lane.size());
          void'(expect_q.pop_front());
        end
        if (sum != lost) fail($sformatf("gap marker counts %0d, whole groups give %0d", lost, sum));
        want = stream_gap_record(lost, last_lost_ts);
        if (data !== want) fail($sformatf("gap record %h, expected %h", data, want));
        if (last_was_drop) begin
          gap_repeats++;
          fail($sformatf(
               "gap marker of %0d lost in cycle %0d follows another gap marker", lost, cycle));
        end else begin
          drop_runs++;
        end
        last_was_drop = 1'b1;
        events_lost += lost;
        order_check(data[71:0], "gap");
      end
      ctdc_pkg::RecRebase: begin
        rebase_markers++;
        if (expect_q.size() == 0 || !expect_q[0].is_rebase || lane_pos != 0) begin
          fail($sformatf("rebase record %h out of place", data));
          while (expect_q.size() != 0 && !expect_q[0].is_rebase) void'(expect_q.pop_front());
          if (expect_q.size() == 0) return;
          lane_pos = 0;
        end
        want = stream_rebase_record(expect_q[0].load_cnt, expect_q[0].set_offset, expect_q[0].cnt,
                                    expect_q[0].offset);
        if (data !== want) fail($sformatf("rebase record %h, expected %h", data, want));
        void'(expect_q.pop_front());
        have_last_ts  = 1'b0;
        last_was_drop = 1'b0;
        kind_log.push_back(byte'("r"));
      end
      default: fail($sformatf("record kind 3 in %h", data));
    endcase
  endfunction

  // Entries of a nondecreasing queue below a cycle, by bisection.
  static function longint unsigned count_below(const ref longint unsigned cycles[$],
                                               input longint unsigned cycle);
    longint unsigned low;
    longint unsigned high;
    longint unsigned mid;
    low  = 0;
    high = cycles.size();
    while (low < high) begin
      mid = (low + high) / 2;
      if (cycles[mid] < cycle) low = mid + 1;
      else high = mid;
    end
    return low;
  endfunction

  // Bounds of the records held at the start of a cycle. Records enter in stream order. Every
  // record up to the last one of the last kept group presented before the cycle was written by
  // then, and no record from the first one of the next kept group on. Those not popped before
  // the cycle are held.
  function longint unsigned held_low(longint unsigned cycle);
    longint unsigned groups;
    longint unsigned written;
    longint unsigned popped;
    groups  = count_below(kept_group_cycle, cycle);
    written = (groups == 0) ? 0 : kept_last_record[groups-1];
    popped  = count_below(pop_cycle, cycle);
    return (written > popped) ? written - popped : 0;
  endfunction

  function longint unsigned held_high(longint unsigned cycle);
    longint unsigned groups;
    longint unsigned written;
    longint unsigned popped;
    groups  = count_below(kept_group_cycle, cycle);
    written = (groups == kept_group_cycle.size()) ? records : kept_first_record[groups] - 1;
    popped  = count_below(pop_cycle, cycle);
    return (written > popped) ? written - popped : 0;
  endfunction

  // Called once the stream has drained. Every group must be accounted for, and every drop must
  // have met a FIFO within a few records of full.
  function void finish();
    longint unsigned occupancy;
    if (lane_pos != 0) fail("stream ended inside a group");
    foreach (expect_q[i]) begin
      if (expect_q[i].is_rebase)
        fail($sformatf("rebase of cycle %0d never logged", expect_q[i].cycle));
      else
        fail($sformatf(
             "group of cycle %0d with %0d events never logged",
             expect_q[i].cycle,
             expect_q[i].lane.size()
             ));
      if (i >= 5) break;
    end
    foreach (drop_group_cycle[i]) begin
      occupancy = held_high(drop_group_cycle[i]);
      if (occupancy + drop_group_size[i] + marker_max <= fifo_depth) begin
        fail($sformatf(
             "group of %0d events in cycle %0d dropped with at most %0d records held",
             drop_group_size[i],
             drop_group_cycle[i],
             occupancy
             ));
      end
    end
    foreach (kept_group_cycle[i]) begin
      occupancy = held_low(kept_group_cycle[i]);
      if (occupancy + kept_group_size[i] > fifo_depth) begin
        fail($sformatf(
             "group of %0d events in cycle %0d kept with at least %0d records held",
             kept_group_size[i],
             kept_group_cycle[i],
             occupancy
             ));
      end
    end
  endfunction
endclass

/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHEXPAND */
