// Vernier TDC macro model: trigger edges, calibration source and ring monitor.
module ctdc_macro_bfm
  import ctdc_pkg::*;
  import ctdc_ref_pkg::*;
#(
    parameter int unsigned NumCh = 8
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  longint                 cycle_i,       // cycle ending at this edge
    input  logic       [NumCh-1:0] trig_arm_i,
    input  logic       [NumCh-1:0] cal_arm_i,
    input  tag_t                   tag_i,
    input  logic                   mon_strobe_i,
    output macro_res_t [NumCh-1:0] macro_res_o,
    output truth_t     [NumCh-1:0] truth_o,
    output logic                   mon_valid_o,
    output mon_count_t [NumCh-1:0] mon_count_o
);

  timeunit 1fs; timeprecision 1fs;

  localparam longint StartPeriodFs = 50_000;
  localparam longint StopPeriodFs = 46_000;
  localparam int unsigned FactorOne = 1 << 16;
  localparam int unsigned MaxForcedAge = 200;

  typedef struct {
    longint edge_fs;
    int     age;
    bit     ovf;
    int     code;     // below 0 takes the code of the interval
  } trig_req_t;

  typedef struct {
    longint stop;
    longint present;
    int     tag;       // -1 until cycle S has been seen
    int     code;
    bit     ovf;
    longint phase_fs;
  } conversion_t;

  typedef struct {
    longint     present;
    macro_res_t res;
  } raw_res_t;

  typedef struct {
    longint cycle;
    int     code;
    bit     ovf;
  } cal_entry_t;

  // SETTINGS
  longint insertion_fs = 0;
  bit nominal_bins = 1'b0;
  int age_min = 1;
  int age_max = MaxAge;
  int unsigned cal_rate[NumCh];  // per 65536 cycles
  int cal_delay = 8;
  int unsigned cal_ovf_rate = 0;
  bit cal_log_en = 1'b0;
  int mon_delay = 0;  // 0 picks 1 to 63 at random

  // RINGS AND BINS
  longint start_period[NumCh];
  longint stop_period[NumCh];
  int unsigned factor[NumCh][NumBins];
  longint bin_edge[NumCh][NumBins];
  longint start_phase[NumCh];
  longint stop_phase[NumCh];

  // STATE
  trig_req_t trig_q[NumCh][$];
  conversion_t conv_q[NumCh][$];
  raw_res_t raw_q[NumCh][$];
  cal_entry_t cal_q[NumCh][$];
  bit consumed[NumCh];
  longint last_strobe;
  longint mon_due;
  int mon_kind[NumCh];
  mon_count_t mon_pending[NumCh];

  // STATISTICS
  longint unsigned accepted[NumCh];
  longint unsigned ignored[NumCh];
  longint unsigned cal_presented[NumCh];
  int unsigned cal_hist[NumCh][NumBins];
  cal_entry_t cal_log[NumCh][$];
  mon_count_t mon_last[NumCh];
  longint mon_last_cycle;

  // BIN WIDTHS
  function automatic void seed_bins(int unsigned base_seed);
    int unsigned state;
    for (int ch = 0; ch < NumCh; ch++) begin
      state = base_seed * 32'h9E37_79B9 + ch * 32'h85EB_CA6B + 1;
      for (int k = 0; k < NumBins; k++) begin
        state = state * 32'd1_664_525 + 32'd1_013_904_223;
        // 0.6 to 1.4 of the Vernier step, in units of 2^-16
        factor[ch][k] = 39_322 + (state >> 8) % 52_429;
      end
      start_period[ch] = StartPeriodFs;
      stop_period[ch] = StopPeriodFs;
      cal_rate[ch] = 0;
      build_edges(ch);
    end
  endfunction

  function automatic void build_edges(int ch);
    longint step;
    longint sum;
    step = start_period[ch] - stop_period[ch];
    sum  = 0;
    for (int k = 0; k < NumBins; k++) begin
      bin_edge[ch][k] = (step * sum) >>> 16;
      sum += nominal_bins ? longint'(FactorOne) : longint'(factor[ch][k]);
    end
  endfunction

  function automatic void set_nominal(bit nominal);
    nominal_bins = nominal;
    for (int ch = 0; ch < NumCh; ch++) build_edges(ch);
  endfunction

  function automatic void set_periods(int ch, longint start_fs, longint stop_fs);
    start_period[ch] = start_fs;
    stop_period[ch]  = stop_fs;
    build_edges(ch);
  endfunction

  // Scales both rings of a channel, so every bin width scales alike.
  function automatic void scale_periods(int ch, int ppm);
    start_period[ch] = StartPeriodFs + (StartPeriodFs * ppm) / 1_000_000;
    stop_period[ch]  = StopPeriodFs + (StopPeriodFs * ppm) / 1_000_000;
    build_edges(ch);
  endfunction

  function automatic longint edge_fs(int ch, int k);
    return bin_edge[ch][k];
  endfunction

  function automatic int code_of(int ch, longint interval_fs);
    int low;
    int high;
    int mid;
    if (interval_fs < bin_edge[ch][0]) return 0;
    low  = 0;
    high = NumBins - 1;
    while (low < high) begin
      mid = (low + high + 1) / 2;
      if (bin_edge[ch][mid] <= interval_fs) low = mid;
      else high = mid - 1;
    end
    return low;
  endfunction

  // TEST INTERFACE
  // An age below 0 is drawn from age_min to age_max. A code of 0 or more replaces the code of
  // the interval, to reach codes that no interval gives.
  function automatic void trig(int ch, longint cycle, longint phase_fs, int age = -1,
                               bit ovf = 1'b0, int code = -1);
    trig_req_t req;
    req.edge_fs = cycle * TRefFs + phase_fs + insertion_fs;
    req.age = age;
    req.ovf = ovf;
    req.code = code;
    trig_q[ch].push_back(req);
  endfunction

  function automatic void trig_now(int ch);
    trig(ch, cycle_i + 1, longint'($urandom % TRefFs));
  endfunction

  function automatic void inject(int ch, longint cycle, macro_res_t res);
    raw_res_t raw;
    raw.present = cycle;
    raw.res = res;
    raw_q[ch].push_back(raw);
  endfunction

  function automatic void mon_inject(int ch, int kind);
    mon_kind[ch] = kind;
  endfunction

  function automatic bit idle();
    for (int ch = 0; ch < NumCh; ch++) begin
      if (trig_q[ch].size() != 0 || conv_q[ch].size() != 0 || raw_q[ch].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void clear_state();
    for (int ch = 0; ch < NumCh; ch++) begin
      trig_q[ch].delete();
      conv_q[ch].delete();
      raw_q[ch].delete();
      cal_q[ch].delete();
      consumed[ch] = 1'b0;
      mon_kind[ch] = 0;
      start_phase[ch] = longint'($urandom % 32'(start_period[ch]));
      stop_phase[ch] = longint'($urandom % 32'(stop_period[ch]));
    end
    last_strobe = -1;
    mon_due = -1;
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    for (int ch = 0; ch < NumCh; ch++) begin
      accepted[ch] = 0;
      ignored[ch] = 0;
      cal_presented[ch] = 0;
      for (int k = 0; k < NumBins; k++) cal_hist[ch][k] = 0;
    end
    mon_last_cycle = -1;
    seed_bins(seed);
    clear_state();
  end

  // TRIGGER EDGES
  // An edge is taken in the cycle that holds it, against the arm in that cycle.
  function automatic void take_edges(int ch, longint cycle);
    trig_req_t   req;
    conversion_t conv;
    int          age;
    trig_req_t   keep_q[$];
    if (!trig_arm_i[ch]) consumed[ch] = 1'b0;
    while (trig_q[ch].size() != 0) begin
      req = trig_q[ch].pop_front();
      if (ref_edge_cycle(req.edge_fs) > cycle) begin
        keep_q.push_back(req);
      end else if (ref_edge_cycle(req.edge_fs) < cycle || !trig_arm_i[ch] || consumed[ch]) begin
        ignored[ch]++;
      end else begin
        consumed[ch] = 1'b1;
        accepted[ch]++;
        age = req.age;
        if (age < 0) age = age_min + int'($urandom % (age_max - age_min + 1));
        if (age > MaxForcedAge) age = MaxForcedAge;
        conv.stop = ref_stop_cycle(req.edge_fs);
        conv.present = conv.stop + age;
        conv.tag = -1;
        conv.ovf = req.ovf;
        conv.code = (req.code >= 0) ? req.code : code_of(ch, ref_interval_fs(req.edge_fs));
        conv.phase_fs = ref_true_fs(req.edge_fs, insertion_fs) - cycle * TRefFs;
        conv_q[ch].push_back(conv);
      end
    end
    trig_q[ch] = keep_q;
  endfunction

  // The tag is that of the stop cycle. A forced age of 0 presents in cycle S itself.
  function automatic void take_tags(int ch, longint cycle);
    for (int i = 0; i < conv_q[ch].size(); i++) begin
      if (conv_q[ch][i].tag < 0 && conv_q[ch][i].stop == cycle) conv_q[ch][i].tag = int'(tag_i);
      if (conv_q[ch][i].tag < 0 && conv_q[ch][i].stop == cycle + 1
          && conv_q[ch][i].present == cycle + 1) begin
        conv_q[ch][i].tag = int'(tag_t'(tag_i + 1'b1));
      end
    end
  endfunction

  // CALIBRATION SOURCE
  function automatic void take_cal(int ch, longint cycle);
    cal_entry_t entry;
    longint     interval;
    if (!cal_arm_i[ch] || cal_rate[ch] == 0) return;
    if (($urandom & 32'hFFFF) >= cal_rate[ch]) return;
    interval = TRefFs + 1 + longint'($urandom % TRefFs);
    entry.cycle = cycle + cal_delay;
    entry.code = code_of(ch, interval);
    entry.ovf = (($urandom & 32'hFFFF) < cal_ovf_rate);
    cal_q[ch].push_back(entry);
  endfunction

  // RESULT DRIVE
  function automatic void drive_channel(int ch, longint cycle, tag_t tag_now,
                                        output macro_res_t res_out, output truth_t truth_out);
    bit busy;
    res_out = '0;
    truth_out = '0;
    busy = 1'b0;

    for (int i = 0; i < raw_q[ch].size(); i++) begin
      if (!busy && raw_q[ch][i].present <= cycle) begin
        res_out = raw_q[ch][i].res;
        raw_q[ch].delete(i);
        busy = 1'b1;
      end
    end

    for (int i = 0; i < conv_q[ch].size(); i++) begin
      if (conv_q[ch][i].present <= cycle) begin
        if (busy) begin
          $display("%m: channel %0d result collision in cycle %0d, trigger result delayed", ch,
                   cycle);
        end else begin
          res_out.valid = 1'b1;
          res_out.cal = 1'b0;
          res_out.ovf = conv_q[ch][i].ovf;
          res_out.code = conv_q[ch][i].ovf ? code_t'($urandom) : code_t'(conv_q[ch][i].code);
          res_out.tag = tag_t'(conv_q[ch][i].tag);
          truth_out.valid = 1'b1;
          truth_out.stop_cycle = conv_q[ch][i].stop;
          truth_out.phase_fs = conv_q[ch][i].phase_fs;
          conv_q[ch].delete(i);
          busy = 1'b1;
        end
      end
    end

    if (!busy && cal_q[ch].size() != 0 && cal_q[ch][0].cycle <= cycle) begin
      res_out.valid = 1'b1;
      res_out.cal   = 1'b1;
      res_out.ovf   = cal_q[ch][0].ovf;
      res_out.code  = code_t'(cal_q[ch][0].code);
      res_out.tag   = tag_t'(tag_now - 7'd2);
      cal_presented[ch]++;
      if (!cal_q[ch][0].ovf) cal_hist[ch][cal_q[ch][0].code]++;
      if (cal_log_en) cal_log[ch].push_back(cal_q[ch][0]);
      void'(cal_q[ch].pop_front());
    end
  endfunction

  // MONITOR COUNTS
  function automatic longint ring_count(ref longint phase, input longint period,
                                        input longint window);
    longint total;
    total = phase + window;
    phase = total % period;
    return total / period;
  endfunction

  function automatic void take_strobe(longint cycle);
    longint window;
    longint start_count;
    longint stop_count;
    int     delay;
    window = (cycle - last_strobe) * TRefFs;
    last_strobe = cycle;
    for (int ch = 0; ch < NumCh; ch++) begin
      start_count = ring_count(start_phase[ch], start_period[ch], window);
      stop_count = ring_count(stop_phase[ch], stop_period[ch], window);
      mon_pending[ch].start = mon_t'(start_count);
      mon_pending[ch].stop = mon_t'(stop_count);
      case (mon_kind[ch])
        1: mon_pending[ch].start = '0;
        2: mon_pending[ch].stop = '0;
        3: begin
          mon_pending[ch].start = mon_t'(stop_count);
          mon_pending[ch].stop  = mon_t'(start_count);
        end
        4: mon_pending[ch] = '0;
        5: mon_pending[ch].stop = mon_t'(start_count);
        default: ;
      endcase
      mon_kind[ch] = 0;
    end
    delay   = (mon_delay > 0) ? mon_delay : 1 + int'($urandom % 63);
    mon_due = cycle + delay;
  endfunction

  // CLOCKED BEHAVIOUR
  always @(posedge clk_i or negedge rst_ni) begin
    macro_res_t res_next;
    truth_t     truth_next;
    if (!rst_ni) begin
      clear_state();
      macro_res_o <= '0;
      truth_o <= '0;
      mon_valid_o <= 1'b0;
      mon_count_o <= '0;
    end else if (cycle_i < 0) begin
      macro_res_o <= '0;
      truth_o <= '0;
      mon_valid_o <= 1'b0;
    end else begin
      for (int ch = 0; ch < NumCh; ch++) begin
        take_edges(ch, cycle_i);
        take_tags(ch, cycle_i);
        take_cal(ch, cycle_i);
        drive_channel(ch, cycle_i + 1, tag_t'(tag_i + 1'b1), res_next, truth_next);
        macro_res_o[ch] <= res_next;
        truth_o[ch] <= truth_next;
      end

      if (mon_strobe_i) take_strobe(cycle_i);
      if (mon_due == cycle_i + 1) begin
        mon_valid_o <= 1'b1;
        for (int ch = 0; ch < NumCh; ch++) begin
          mon_count_o[ch] <= mon_pending[ch];
          mon_last[ch] = mon_pending[ch];
        end
        mon_last_cycle = cycle_i + 1;
      end else begin
        mon_valid_o <= 1'b0;
      end
    end
  end

endmodule
