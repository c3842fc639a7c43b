// Reference model of the acquisition decimator, stepped once per core cycle.
package ctdc_dec_ref_pkg;

  import ctdc_pkg::ts_t;
  import ctdc_pkg::tp_lane_t;
  import ctdc_trig_pkg::trig_rec_t;
  import ctdc_dec_pkg::dec_t;
  import ctdc_dec_pkg::dec_mode_e;
  import ctdc_dec_pkg::ext_t;

  // TIME BASE
  localparam int unsigned Lanes = 32;
  localparam int unsigned CycW = 48;
  localparam int unsigned PhaseW = 19;
  localparam longint unsigned CycMask = (64'd1 << CycW) - 1;
  localparam int unsigned MaxChAll = ctdc_dec_pkg::MaxCh;
  localparam int unsigned MaxTdc = ctdc_dec_pkg::MaxTdc;

  // CONVERSION
  // Extended cycle of a timestamp cycle x, the candidate epoch nearest E
  function automatic logic [63:0] dec_ref_extend(logic [47:0] x, ext_t ext);
    logic [47:0] delta;
    logic [15:0] epoch;
    if (!ext.seen) return {16'd0, x};
    delta = x - ext.cycle;
    epoch = ext.epoch;
    if (!delta[47] && x < ext.cycle) epoch = epoch + 16'd1;
    else if (delta[47] && x > ext.cycle) epoch = epoch - 16'd1;
    return {epoch, x};
  endfunction

  function automatic ctdc_pkg::ts_t dec_ref_convert(ctdc_dec_pkg::dec_t dec, ctdc_pkg::ts_t ts,
                                                     ctdc_dec_pkg::ext_t ext);
    logic [71:0] offset;
    logic [71:0] a;
    logic [87:0] t;
    logic [87:0] u;
    int unsigned k;
    k = int'(dec.k);
    offset = '0;
    if (dec.mode == ctdc_dec_pkg::DecBoxcar && k != 0) offset = ((72'd1 << k) - 72'd1) << 18;
    a = ts - offset;
    t = {dec_ref_extend(a[71:24], ext), a[23:0]};
    if (dec.mode != ctdc_dec_pkg::DecPeak) return 72'(t >> k);
    u = t >> (k + 1);
    return 72'(((u >> PhaseW) << (PhaseW + 1)) | 88'(u[PhaseW-1:0]));
  endfunction

  // REDUCTION
  // Sample and boxcar take the D samples of one decimated sample, peak detect the 2D of a pair.
  function automatic byte unsigned dec_ref_reduce(ctdc_dec_pkg::dec_mode_e mode, int unsigned k,
                                                  bit upper, byte unsigned samples[]);
    longint unsigned sum;
    byte unsigned    low;
    byte unsigned    high;
    int unsigned     want;
    want = (mode == ctdc_dec_pkg::DecPeak) ? (2 << k) : (1 << k);
    if (samples.size() != want) begin
      $error("dec_ref_reduce: %0d samples for mode %0d and k %0d, expected %0d", samples.size(),
             mode, k, want);
      if (samples.size() == 0) return 8'd0;
    end
    case (mode)
      ctdc_dec_pkg::DecPeak: begin
        low  = samples[0];
        high = samples[0];
        foreach (samples[i]) begin
          if (samples[i] < low) low = samples[i];
          if (samples[i] > high) high = samples[i];
        end
        return upper ? high : low;
      end
      ctdc_dec_pkg::DecBoxcar: begin
        sum = (k == 0) ? 0 : (64'd1 << (k - 1));
        foreach (samples[i]) sum += samples[i];
        return byte'(sum >> k);
      end
      default: return samples[0];
    endcase
  endfunction

  // REGISTER MAP
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrConfig = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrStatus = 12'h010;
  localparam logic [11:0] AddrIrqStatus = 12'h014;
  localparam logic [11:0] AddrIrqEnable = 12'h018;
  localparam logic [11:0] AddrMode = 12'h020;
  localparam logic [11:0] AddrK = 12'h024;
  localparam logic [11:0] AddrCounters = 12'h040;  // WORD_COUNT, then one word per counter
  localparam logic [31:0] DecIdValue = 32'h4443_0100;
  localparam int unsigned StEnabled = 0;
  localparam int unsigned StBuilding = 1;
  localparam int unsigned StCfgErr = 8;
  localparam int unsigned IrqDiscard = 0;
  localparam int unsigned IrqError = 1;

  // COUNTERS
  typedef enum int {
    CntWord    = 0,
    CntDiscard = 1,
    CntDrop    = 2,
    CntTrig    = 3
  } counter_e;
  localparam int unsigned NumCnt = 4;
  localparam longint unsigned CountMax = 64'hFFFF_FFFF;

  // TIMING
  localparam int WordLag = 8;  // L_DW
  localparam int TrigLag = 8;  // L_DT
  localparam int BuildingLag = 4;  // STATUS.BUILDING after the words up to setup - 4
  localparam int History = 64;  // cycles kept in the per-cycle rings

  // TYPES
  typedef logic [7:0] lanes_t[Lanes];

  typedef struct {
    logic [47:0] w;
    lanes_t      data[];  // one per channel
  } out_word_t;

  typedef struct {
    bit          active;
    bit          decoded;
    longint      setup;
    longint      ready;
    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
    bit          err;
    logic [31:0] rdata;
    logic [31:0] rmask;  // read bits compared
  } xfer_t;

  // Interval as the model saw it leave, for tests
  typedef struct {
    longint      q;  // presentation cycle of the last word
    logic [47:0] w;
    bit          dropped;
    dec_t        dec;
  } sent_t;

  // Converted trigger, for tests
  typedef struct {
    longint      p;
    int          lane;  // -1 for the engine record
    logic [71:0] ts;
    logic [71:0] ts_out;
    dec_t        dec;
    ext_t        ext;
  } conv_t;

  // MODEL
  class dec_model;
    int unsigned     num_ch;
    int unsigned     num_tdc;
    int unsigned     errors = 0;
    longint          cycle = -1;  // last cycle stepped

    // Registers, as in the current cycle
    bit              enable;
    logic [1:0]      mode;
    logic [4:0]      k;
    logic [1:0]      irq_enable;
    logic [1:0]      irq_status;
    bit              cfg_err;
    longint unsigned counter[NumCnt];

    // Events counted in the current and the previous cycle
    int unsigned     inc_now[NumCnt];
    int unsigned     inc_prev[NumCnt];
    logic [1:0]      irq_now;
    logic [1:0]      irq_prev;
    bit              irq_ring[History];  // enabled status bit set, per cycle

    // Extended time
    ext_t            ext;
    bit              prev_valid;
    logic [47:0]     prev_cycle;

    // Partial word and send state
    bit              partial;
    dec_t            part_dec;
    byte unsigned    part_samples[][];  // per channel, 32 D samples (input order)
    bit              sent_any;
    logic [47:0]     w_last;
    bit              unsent;
    bit              building_ring[History];

    // Outputs and events by output cycle
    out_word_t       out_word[longint];
    tp_lane_t        out_tp[longint][];
    trig_rec_t       out_trig[longint];
    int unsigned     ev_word[longint];
    int unsigned     ev_discard[longint];
    int unsigned     ev_drop[longint];
    int unsigned     ev_trig[longint];
    out_word_t       held;

    // APB
    xfer_t           xfer;
    xfer_t           done_xfer;  // decoded in this cycle, effects at the edge that ends it
    longint          answered = -1;

    // Logs for tests
    sent_t           sent_log[$];
    conv_t           conv_log[$];
    longint unsigned discards = 0;
    longint unsigned drops = 0;
    longint unsigned orphans = 0;
    longint unsigned abandons = 0;
    longint unsigned words_sent = 0;
    longint unsigned trigs = 0;
    longint unsigned refused_enables = 0;
    longint unsigned refused_settings = 0;

    function new(int unsigned channels, int unsigned tdc_lanes);
      num_ch = channels;
      num_tdc = tdc_lanes;
      part_samples = new[channels];
      held.data = new[channels];
      reset();
    endfunction

    function automatic void fail(string msg);
      errors++;
      if (errors <= 30) $display("ERROR dec model cycle %0d: %s", cycle, msg);
    endfunction

    // RESET
    function automatic void reset();
      enable = 1'b0;
      mode = '0;
      k = '0;
      irq_enable = '0;
      irq_status = '0;
      cfg_err = 1'b0;
      foreach (counter[i]) begin
        counter[i] = 0;
        inc_now[i] = 0;
        inc_prev[i] = 0;
      end
      irq_now = '0;
      irq_prev = '0;
      foreach (irq_ring[i]) irq_ring[i] = 1'b0;
      ext = '0;
      prev_valid = 1'b0;
      prev_cycle = '0;
      partial = 1'b0;
      sent_any = 1'b0;
      w_last = '0;
      unsent = 1'b0;
      foreach (building_ring[i]) building_ring[i] = 1'b0;
      out_word.delete();
      out_tp.delete();
      out_trig.delete();
      ev_word.delete();
      ev_discard.delete();
      ev_drop.delete();
      ev_trig.delete();
      held.w = '0;
      foreach (held.data[ch]) foreach (held.data[ch][j]) held.data[ch][j] = '0;
      done_xfer.active = 1'b0;
      // A transfer that meets the reset is answered as if set up in cycle 0.
      if (xfer.active) begin
        xfer.decoded = 1'b0;
        xfer.setup = 0;
      end
      cycle = -1;
    endfunction

    // SETTINGS
    function automatic dec_t setting();
      dec_t d;
      d.mode = dec_mode_e'(mode);
      d.k = k;
      return d;
    endfunction

    function automatic bit setting_ok();
      return ctdc_dec_pkg::dec_valid(setting());
    endfunction

    // REGISTER READS, in the access cycle
    function automatic void read_value(logic [11:0] addr, output logic [31:0] value,
                                       output logic [31:0] rmask, output bit err);
      logic [11:0] word;
      bit          steady;
      word = {addr[11:2], 2'b00};
      value = '0;
      rmask = '1;
      err = 1'b0;
      case (word)
        AddrId:        value = DecIdValue;
        AddrConfig:    value = {16'd0, 8'(num_tdc), 8'(num_ch)};
        AddrCtrl:      value = {31'd0, enable};
        AddrStatus: begin
          // BUILDING is compared only when the partial word stood still around its sample point.
          steady = 1'b1;
          for (longint c = cycle - 2 * BuildingLag - 1; c <= cycle; c++) begin
            if (c < 0 || building_ring[c%History] != building_ring[cycle%History]) steady = 1'b0;
          end
          value[StEnabled] = enable;
          value[StBuilding] = building_ring[cycle%History];
          value[StCfgErr] = cfg_err;
          if (!steady) rmask[StBuilding] = 1'b0;
        end
        AddrIrqStatus: value = {30'd0, irq_status};
        AddrIrqEnable: value = {30'd0, irq_enable};
        AddrMode:      value = {30'd0, mode};
        AddrK:         value = {27'd0, k};
        default: begin
          if (word >= AddrCounters && word < AddrCounters + 4 * NumCnt) begin
            value = 32'(counter[(word-AddrCounters)/4]);
          end else begin
            err = 1'b1;
          end
        end
      endcase
      if (err) value = '0;
    endfunction

    // Decides the answer of a write in its access cycle.
    function automatic bit write_refused(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
      logic [11:0] word;
      word = {addr[11:2], 2'b00};
      case (word)
        AddrId, AddrConfig: return 1'b1;
        AddrCtrl: return strb[0] && data[0] && !enable && !setting_ok();
        AddrStatus, AddrIrqStatus, AddrIrqEnable: return 1'b0;
        AddrMode, AddrK: return enable;
        default: return !(word >= AddrCounters && word < AddrCounters + 4 * NumCnt);
      endcase
    endfunction

    // Register effects of a write decoded in this cycle; they hold from the next cycle on.
    function automatic void write_effect(xfer_t x);
      logic [11:0] word;
      word = {x.addr[11:2], 2'b00};
      if (x.err) begin
        if (word == AddrCtrl) begin
          cfg_err = 1'b1;
          irq_status[IrqError] = 1'b1;
          refused_enables++;
        end else if (word == AddrMode || word == AddrK) begin
          refused_settings++;
        end
        return;
      end
      case (word)
        AddrCtrl: if (x.strb[0]) enable = x.wdata[0];
        AddrStatus: if (x.strb[1] && x.wdata[StCfgErr]) cfg_err = 1'b0;
        AddrIrqEnable: if (x.strb[0]) irq_enable = x.wdata[1:0];
        AddrMode: if (x.strb[0]) mode = x.wdata[1:0];
        AddrK: if (x.strb[0]) k = x.wdata[4:0];
        default: ;
      endcase
    endfunction

    // APB ANSWER, checked at the edge that ends the answer cycle
    function automatic void answer(longint e, logic pready, logic pslverr, logic [31:0] prdata,
                                   output bit checked);
      bit due;
      checked = 1'b0;
      due = xfer.active && xfer.decoded && xfer.ready == e;
      if ($isunknown(pready)) begin
        fail("pready_o unknown");
        return;
      end
      if (pready) begin
        if (!due) begin
          if (xfer.active) begin
            fail($sformatf("PREADY for 0x%03h set up in cycle %0d, expected in cycle %0d",
                           xfer.addr, xfer.setup, xfer.setup + 2));
          end else begin
            fail("PREADY with no transfer");
          end
          xfer.active = 1'b0;
          return;
        end
        checked = 1'b1;
        if (pslverr !== xfer.err) begin
          fail($sformatf("%s 0x%03h: PSLVERR %b, expected %0d", xfer.write ? "write" : "read",
                         xfer.addr, pslverr, xfer.err));
        end
        if ((!xfer.write || xfer.err) && (prdata & xfer.rmask) !== (xfer.rdata & xfer.rmask)) begin
          fail($sformatf("%s 0x%03h = 0x%08h, expected 0x%08h under mask 0x%08h",
                         xfer.write ? "write" : "read", xfer.addr, prdata, xfer.rdata,
                         xfer.rmask));
        end
        xfer.active = 1'b0;
        answered = e;
      end else if (due) begin
        fail($sformatf("no PREADY for 0x%03h set up in cycle %0d", xfer.addr, xfer.setup));
        xfer.active = 1'b0;
      end
    endfunction

    function automatic void apb_phase(longint e, logic psel, logic penable, logic pwrite,
                                      logic [11:0] paddr, logic [31:0] pwdata, logic [3:0] pstrb);
      done_xfer.active = 1'b0;
      if (psel !== 1'b1) return;
      if (penable !== 1'b1) begin
        if (xfer.active) fail($sformatf("setup phase while 0x%03h is in progress", xfer.addr));
        xfer.active = 1'b1;
        xfer.decoded = 1'b0;
        xfer.setup = e;
        xfer.write = pwrite;
        xfer.addr = paddr;
        xfer.wdata = pwdata;
        xfer.strb = pstrb;
        return;
      end
      if (!xfer.active) begin
        if (e == answered) return;
        if (e == 0) begin
          // access phase held through a reset
          xfer.active = 1'b1;
          xfer.decoded = 1'b0;
          xfer.setup = 0;
          xfer.write = pwrite;
          xfer.addr = paddr;
          xfer.wdata = pwdata;
          xfer.strb = pstrb;
        end else begin
          fail("access phase without a setup phase");
        end
        return;
      end
      if (xfer.decoded || e != xfer.setup + 1) return;
      xfer.decoded = 1'b1;
      xfer.ready = e + 1;
      if (xfer.write) begin
        xfer.err = write_refused(xfer.addr, xfer.wdata, xfer.strb);
        xfer.rdata = '0;
        xfer.rmask = '1;
        done_xfer = xfer;
      end else begin
        read_value(xfer.addr, xfer.rdata, xfer.rmask, xfer.err);
      end
    endfunction

    // EXTENDED TIME
    function automatic void extend(logic [47:0] c);
      logic [47:0] delta;
      if (!ext.seen) begin
        ext.seen = 1'b1;
        ext.epoch = '0;
        ext.cycle = c;
        return;
      end
      delta = c - ext.cycle;
      if (!delta[47] && c < ext.cycle) ext.epoch = ext.epoch + 16'd1;
      else if (delta[47] && c > ext.cycle) ext.epoch = ext.epoch - 16'd1;
      ext.cycle = c;
    endfunction

    // WORDS
    function automatic void add_event(ref int unsigned events[longint], input longint at);
      if (events.exists(at)) events[at]++;
      else events[at] = 1;
    endfunction

    function automatic void discard(longint e);
      partial = 1'b0;
      unsent = 1'b1;
      discards++;
      add_event(ev_discard, e + WordLag);
    endfunction

    function automatic void start_partial(dec_t dec);
      partial = 1'b1;
      part_dec = dec;
      for (int ch = 0; ch < int'(num_ch); ch++) part_samples[ch] = new[Lanes << dec.k];
    endfunction

    function automatic void complete(longint e);
      out_word_t   out;
      logic [63:0] extended;
      int unsigned kk;
      int unsigned span;
      int unsigned first;
      byte unsigned group[];
      sent_t       entry;
      kk = int'(part_dec.k);
      extended = {ext.epoch, ext.cycle};
      out.w = 48'(extended >> kk);
      partial = 1'b0;
      entry.q = e;
      entry.w = out.w;
      entry.dec = part_dec;
      entry.dropped = kk != 0 && sent_any && unsent && out.w == w_last + 48'd1;
      sent_log.push_back(entry);
      if (entry.dropped) begin
        drops++;
        add_event(ev_drop, e + WordLag);
        return;
      end
      out.data = new[num_ch];
      span = (part_dec.mode == ctdc_dec_pkg::DecPeak) ? (2 << kk) : (1 << kk);
      group = new[span];
      for (int ch = 0; ch < int'(num_ch); ch++) begin
        for (int j = 0; j < Lanes; j++) begin
          first = (part_dec.mode == ctdc_dec_pkg::DecPeak) ? (j / 2) * span : j * span;
          for (int i = 0; i < int'(span); i++) group[i] = part_samples[ch][first+i];
          out.data[ch][j] = dec_ref_reduce(part_dec.mode, kk, j % 2 == 1, group);
        end
        part_samples[ch].delete();
      end
      out_word[e+WordLag] = out;
      add_event(ev_word, e + WordLag);
      sent_any = 1'b1;
      w_last = out.w;
      unsent = 1'b0;
      words_sent++;
    endfunction

    // Word path of cycle e, with the ENABLE that applies to its inputs
    function automatic void word_step(longint e, bit take, logic valid, logic [47:0] c,
                                      ctdc_trig_pkg::word_t words[MaxChAll]);
      dec_t        dec;
      int unsigned pos;
      int unsigned offset;
      bit          contiguous;
      dec = setting();
      contiguous = valid && prev_valid && c == prev_cycle + 48'd1;
      if (!take) begin
        if (partial) abandons++;
        partial = 1'b0;
        unsent = 1'b1;
        return;
      end
      if (!valid) begin
        if (partial) discard(e);
        return;
      end
      if (partial && !contiguous) discard(e);
      pos = int'(c & ((48'd1 << dec.k) - 48'd1));
      if (pos == 0) start_partial(dec);
      if (!partial) begin
        orphans++;
        unsent = 1'b1;
        return;
      end
      offset = pos * Lanes;
      for (int ch = 0; ch < int'(num_ch); ch++) begin
        for (int lane = 0; lane < Lanes; lane++) part_samples[ch][offset+lane] = words[ch][lane];
      end
      if (pos == (1 << dec.k) - 1) complete(e);
    endfunction

    // TRIGGERS
    function automatic void trig_step(longint e, bit take, tp_lane_t tp[MaxTdc], trig_rec_t eng);
      tp_lane_t  lanes[];
      trig_rec_t rec;
      conv_t     entry;
      int unsigned count;
      count = 0;
      lanes = new[num_tdc];
      for (int lane = 0; lane < int'(num_tdc); lane++) begin
        lanes[lane] = '0;
        if (take && tp[lane].valid === 1'b1) begin
          lanes[lane] = tp[lane];
          lanes[lane].ts = dec_ref_convert(setting(), tp[lane].ts, ext);
          entry.p = e;
          entry.lane = lane;
          entry.ts = tp[lane].ts;
          entry.ts_out = lanes[lane].ts;
          entry.dec = setting();
          entry.ext = ext;
          conv_log.push_back(entry);
          count++;
        end
      end
      rec = '0;
      if (take && eng.valid === 1'b1) begin
        rec = eng;
        rec.ts = dec_ref_convert(setting(), eng.ts, ext);
        entry.p = e;
        entry.lane = -1;
        entry.ts = eng.ts;
        entry.ts_out = rec.ts;
        entry.dec = setting();
        entry.ext = ext;
        conv_log.push_back(entry);
        count++;
      end
      out_tp[e+TrigLag] = lanes;
      out_trig[e+TrigLag] = rec;
      trigs += count;
      if (count != 0) ev_trig[e+TrigLag] = count;
    endfunction

    // EXPECTED OUTPUTS OF CYCLE e
    // Returns 1 when a word leaves in cycle e; the held word is updated.
    function automatic bit word_out(longint e);
      if (!out_word.exists(e)) return 1'b0;
      held = out_word[e];
      out_word.delete(e);
      return 1'b1;
    endfunction

    function automatic tp_lane_t tp_out(longint e, int lane);
      if (!out_tp.exists(e) || lane >= out_tp[e].size()) return '0;
      return out_tp[e][lane];
    endfunction

    function automatic trig_rec_t trig_out(longint e);
      if (!out_trig.exists(e)) return '0;
      return out_trig[e];
    endfunction

    function automatic void outputs_done(longint e);
      out_tp.delete(e);
      out_trig.delete(e);
    endfunction

    // irq_o is judged on the status of its own cycle and the two before it.
    function automatic void irq_sample(longint e);
      irq_ring[e%History] = |(irq_status & irq_enable);
    endfunction

    function automatic bit irq_expect_high(longint e);
      return e >= 1 && irq_ring[e%History] && irq_ring[(e-1)%History];
    endfunction

    function automatic bit irq_expect_low(longint e);
      return e >= 2 && !irq_ring[e%History] && !irq_ring[(e-1)%History] &&
          !irq_ring[(e-2)%History];
    endfunction

    // STEP OF CYCLE e
    // Takes the inputs presented in cycle e and leaves the state of cycle e + 1.
    function automatic void step(longint e, logic psel, logic penable, logic pwrite,
                                 logic [11:0] paddr, logic [31:0] pwdata, logic [3:0] pstrb,
                                 logic adc_valid, logic [47:0] adc_cycle,
                                 ctdc_trig_pkg::word_t words[MaxChAll], tp_lane_t tp[MaxTdc],
                                 trig_rec_t eng);
      bit take;
      cycle = e;

      // APB access cycle, on the state of this cycle
      apb_phase(e, psel, penable, pwrite, paddr, pwdata, pstrb);

      // A CTRL write decoded in this cycle already applies to the inputs of this cycle.
      take = enable;
      if (done_xfer.active && !done_xfer.err && done_xfer.addr[11:2] == AddrCtrl[11:2] &&
          done_xfer.strb[0]) begin
        take = done_xfer.wdata[0];
      end

      // Inputs: E first, since a trigger sees the word of its own cycle
      if (adc_valid === 1'b1) extend(adc_cycle);
      trig_step(e, take, tp, eng);
      word_step(e, take, adc_valid === 1'b1, adc_cycle, words);
      prev_valid = adc_valid === 1'b1;
      prev_cycle = adc_cycle;
      building_ring[e%History] = partial;

      // Events whose event cycle is this one
      if (ev_word.exists(e)) begin
        inc_now[CntWord] += ev_word[e];
        ev_word.delete(e);
      end
      if (ev_discard.exists(e)) begin
        inc_now[CntDiscard] += ev_discard[e];
        irq_now[IrqDiscard] = 1'b1;
        ev_discard.delete(e);
      end
      if (ev_drop.exists(e)) begin
        inc_now[CntDrop] += ev_drop[e];
        irq_now[IrqDiscard] = 1'b1;
        ev_drop.delete(e);
      end
      if (ev_trig.exists(e)) begin
        inc_now[CntTrig] += ev_trig[e];
        ev_trig.delete(e);
      end

      // Counters and interrupts, with the events of the previous cycle
      for (int i = 0; i < NumCnt; i++) begin
        if (done_xfer.active && !done_xfer.err &&
            done_xfer.addr[11:2] == (AddrCounters[11:2] + 10'(i))) begin
          counter[i] = inc_prev[i];
        end else begin
          counter[i] += inc_prev[i];
        end
        if (counter[i] > CountMax) counter[i] = CountMax;
        inc_prev[i] = inc_now[i];
        inc_now[i] = 0;
      end
      if (done_xfer.active && !done_xfer.err && done_xfer.addr[11:2] == AddrIrqStatus[11:2] &&
          done_xfer.strb[0]) begin
        irq_status = irq_status & ~done_xfer.wdata[1:0];
      end
      irq_status = irq_status | irq_prev;
      irq_prev = 2'(irq_now);
      irq_now = '0;

      // Register writes decoded in this cycle
      if (done_xfer.active) write_effect(done_xfer);
    endfunction

  endclass

endpackage
