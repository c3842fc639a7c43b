// Reference model of the acquisition-memory controller, stepped once per core cycle.
package ctdc_acq_ref_pkg;

  import ctdc_pkg::tp_lane_t;
  import ctdc_trig_pkg::trig_rec_t;

  // BUILD AND TIME BASE
  localparam int unsigned MaxCh = 4;
  localparam int unsigned MaxTdc = 8;
  localparam int unsigned Lanes = 32;
  localparam int unsigned LaneW = 5;
  localparam int unsigned CycW = 48;
  localparam int unsigned IndexW = CycW + LaneW;
  localparam int unsigned MemLog2 = 9;  // words per channel, log2
  localparam int unsigned MaxSeg = 64;
  localparam longint unsigned CycMask = (64'd1 << CycW) - 1;
  localparam longint unsigned IndexMask = (64'd1 << IndexW) - 1;
  localparam longint TRefFs = 2_222_222;
  localparam int unsigned TdataW = 256;
  localparam int unsigned TuserW = 3;
  localparam int History = 256;  // cycles kept in the per-cycle rings

  // TIMING
  localparam int DelayBase = 2;  // word of cycle q at the writer in q + 2 + DELAY
  localparam int JudgeLag = 7;  // trigger presented in p is judged in p + 7
  localparam int RunFrom = 4;  // first writer cycle of the run check, p + 4
  localparam int EnableLag = 2;  // ENABLE looked at in p + 2
  localparam int HeaderLag = 3;  // close in x, header in x + 3 at the earliest
  localparam int EngineLag = 15;  // engine record after the word's presentation

  // REGISTER MAP
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrConfig = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrCmd = 12'h00C;
  localparam logic [11:0] AddrStatus = 12'h010;
  localparam logic [11:0] AddrIrqStatus = 12'h014;
  localparam logic [11:0] AddrIrqEnable = 12'h018;
  localparam logic [11:0] AddrSegLog2 = 12'h020;
  localparam logic [11:0] AddrPre = 12'h024;
  localparam logic [11:0] AddrRec = 12'h028;
  localparam logic [11:0] AddrRecCount = 12'h02C;
  localparam logic [11:0] AddrDelay = 12'h030;
  localparam logic [11:0] AddrTrigSrc = 12'h034;
  localparam logic [11:0] AddrRdMask = 12'h038;
  localparam logic [11:0] AddrDec = 12'h03C;
  localparam logic [11:0] AddrCounters = 12'h040;  // TAKEN_COUNT, then one word per counter

  localparam logic [31:0] AcqId = 32'h4151_0101;

  // CTRL, CMD, STATUS AND IRQ BITS
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlRdEnable = 1;
  localparam int unsigned StEnabled = 0;
  localparam int unsigned StFilling = 1;
  localparam int unsigned StPreFull = 2;
  localparam int unsigned StRecSet = 3;
  localparam int unsigned StFull = 4;
  localparam int unsigned StDone = 5;
  localparam int unsigned StReading = 6;
  localparam int unsigned StCfgErr = 8;
  localparam int unsigned StQueued = 16;
  localparam int unsigned IrqRecord = 0;
  localparam int unsigned IrqDone = 1;
  localparam int unsigned IrqFull = 2;
  localparam int unsigned IrqError = 3;

  // DEC
  localparam int unsigned DecModeLsb = 0;
  localparam int unsigned DecKLsb = 8;
  localparam logic [1:0] DecSample = 2'd0;
  localparam logic [1:0] DecPeak = 2'd1;
  localparam logic [1:0] DecReserved = 2'd3;
  localparam int unsigned DecKMax = 16;

  // COUNTERS
  typedef enum int {
    CntTaken    = 0,
    CntRead     = 1,
    CntBusy     = 2,
    CntEarly    = 3,
    CntLate     = 4,
    CntRange    = 5,
    CntFull     = 6,
    CntOverflow = 7,
    CntBroken   = 8,
    CntAborted  = 9
  } counter_e;
  localparam int unsigned NumCnt = 10;
  localparam longint unsigned CountMax = 64'hFFFF_FFFF;

  // OUTCOMES
  typedef enum int {
    OutOverflow = 0,
    OutFull     = 1,
    OutBusy     = 2,
    OutBroken   = 3,
    OutRange    = 4,
    OutLate     = 5,
    OutEarly    = 6,
    OutAccepted = 7
  } outcome_e;
  localparam int unsigned NumOut = 8;

  function automatic string outcome_name(outcome_e o);
    case (o)
      OutOverflow: return "overflow";
      OutFull:     return "full";
      OutBusy:     return "busy";
      OutBroken:   return "broken";
      OutRange:    return "range";
      OutLate:     return "late";
      OutEarly:    return "early";
      default:     return "accepted";
    endcase
  endfunction

  // TYPES
  typedef struct {
    bit               tdc;
    bit               ovf;
    logic [2:0]       ch;
    logic [7:0]       ver;
    logic [71:0]      ts;
    logic [1:0]       mode;
    bit               negative;
    bit               forced;
  } trig_t;

  typedef struct {
    trig_t  trig;
    longint p;  // presentation cycle
    bit     enable_ok;  // ENABLE set in p + 2
  } pend_t;

  typedef struct {
    trig_t           trig;
    longint          p;
    longint          judged;
    longint          closed;
    longint unsigned s0;
    longint unsigned r0;
    longint unsigned r1;
    int unsigned     off;
    int unsigned     words;  // N
    int unsigned     beats;  // REC / 32
    int unsigned     seg;
    int unsigned     seg_words;
    logic [15:0]     seq;
    logic [1:0]      dec_mode;  // DEC the record was taken under
    logic [4:0]      dec_k;
  } rec_t;

  typedef struct {
    longint          p;
    longint          j;
    outcome_e        outcome;
    longint          d;
    int unsigned     f;
    longint unsigned w;
    longint unsigned r0;
    trig_t           trig;
  } judge_t;

  typedef struct {
    logic [TdataW-1:0] data;
    logic [TuserW-1:0] user;
    bit                last;
  } beat_t;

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
    bit          err_either;  // CLEAR in the window in which a packet may have been taken
    logic [31:0] rdata;
    logic [31:0] rmask;  // read bits compared
  } xfer_t;

  // SAMPLE PATTERN
  // The same hash as the ADC model's pattern mode, written here on its own.
  function automatic logic [7:0] sample_value(longint unsigned index, int unsigned ch);
    longint unsigned z;
    z = ((index & IndexMask) << 3) + longint'(ch & 7) + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 33)) * 64'hFF51_AFD7_ED55_8CCD;
    z = (z ^ (z >> 33)) * 64'hC4CE_B9FE_1A85_EC53;
    z = z ^ (z >> 33);
    return z[7:0];
  endfunction

  function automatic longint signed_cyc(longint unsigned value);
    return longint'((value & CycMask) << (64 - CycW)) >>> (64 - CycW);
  endfunction

  function automatic longint unsigned trigger_sample(logic [71:0] ts);
    return ({16'd0, ts[71:24]} << LaneW) | longint'(ts[23:19]);
  endfunction

  function automatic string trig_text(trig_t t);
    if (t.tdc) return $sformatf("tdc ch %0d ver %0d ovf %0d ts %018h", t.ch, t.ver, t.ovf, t.ts);
    return $sformatf("engine ts %018h mode %0d neg %0d forced %0d", t.ts, t.mode, t.negative,
                     t.forced);
  endfunction

  function automatic string rec_text(rec_t r);
    return $sformatf("seq %0d seg %0d R0 %012h off %0d N %0d DEC %0d/%0d closed %0d (%s)", r.seq,
                     r.seg, r.r0, r.off, r.words, r.dec_mode, r.dec_k, r.closed,
                     trig_text(r.trig));
  endfunction

  // PACKET
  function automatic logic [TdataW-1:0] header_data(rec_t r, logic [MaxCh-1:0] mask);
    logic [TdataW-1:0] h;
    h = '0;
    h[71:0] = r.trig.ts;
    h[87:72] = r.seq;
    h[96:88] = 9'(r.r0 % r.seg_words);
    h[102:97] = 6'(r.seg);
    h[107:103] = 5'(r.off);
    h[108] = r.trig.tdc;
    if (r.trig.tdc) begin
      h[111:109] = r.trig.ch;
      h[119:112] = r.trig.ver;
    end else begin
      h[120] = r.trig.forced;
      h[122:121] = r.trig.mode;
      h[123] = r.trig.negative;
    end
    h[131:128] = 4'(mask);
    h[145:136] = 10'(r.beats);
    h[161:160] = r.dec_mode;
    h[172:168] = r.dec_k;
    return h;
  endfunction

  // Samples as presented, kept by the scoreboard when the words do not follow the pattern
  bit use_presented = 1'b0;
  logic [7:0] presented[int unsigned][longint unsigned];

  function automatic logic [7:0] expected_sample(longint unsigned index, int unsigned ch);
    if (use_presented) begin
      if (presented.exists(ch) && presented[ch].exists(index)) return presented[ch][index];
      return 8'hxx;
    end
    return sample_value(index, ch);
  endfunction

  function automatic logic [TdataW-1:0] data_beat(rec_t r, int unsigned ch, int unsigned k);
    logic [TdataW-1:0] d;
    longint unsigned   first;
    first = r.s0 + longint'(k) * Lanes;
    for (int i = 0; i < Lanes; i++) d[8*i+:8] = expected_sample((first + i) & IndexMask, ch);
    return d;
  endfunction

  function automatic void packet_beats(rec_t r, logic [MaxCh-1:0] mask, int unsigned num_ch,
                                       ref beat_t beats[$]);
    beat_t b;
    beats.delete();
    b.data = header_data(r, mask & MaxCh'((1 << num_ch) - 1));
    b.user = 3'b001;
    b.last = 1'b0;
    beats.push_back(b);
    for (int c = 0; c < int'(num_ch); c++) begin
      if (!mask[c]) continue;
      for (int k = 0; k < int'(r.beats); k++) begin
        b.data = data_beat(r, c, k);
        b.user = {2'(c), 1'b0};
        b.last = 1'b0;
        beats.push_back(b);
      end
    end
    beats[beats.size()-1].last = 1'b1;
  endfunction

  // MODEL
  class acq_model;
    int unsigned     num_ch;
    int unsigned     num_tdc;
    int unsigned     errors = 0;
    longint          cycle = -1;  // last cycle stepped

    // Registers, as in the current cycle
    bit              enable;
    bit              rd_enable;
    logic [3:0]      seg_log2;
    logic [13:0]     pre;
    logic [13:0]     rec;
    logic [31:0]     rec_count;
    logic [6:0]      delay;
    bit              trig_tdc;
    logic [2:0]      trig_ch;
    logic [MaxCh-1:0] rd_mask;
    logic [1:0]      dec_mode;
    logic [4:0]      dec_k;
    logic [3:0]      irq_enable;
    logic [3:0]      irq_status;
    bit              cfg_err;
    longint unsigned counter[NumCnt];

    // Events of the current and the previous cycle, applied one cycle later
    int unsigned     inc_now[NumCnt];
    int unsigned     inc_prev[NumCnt];
    logic [3:0]      irq_now;
    logic [3:0]      irq_prev;
    bit              abort_next;
    bit              irq_expect;  // irq_o in the next cycle

    // Per-cycle rings
    bit              rd_enable_ring[History];
    logic [MaxCh-1:0] rd_mask_ring[History];
    bit              break_ring[History];  // writer cycle without a contiguous word

    // Delay line: writer cycle to the word's cycle, gaps absent
    longint unsigned line[longint];

    // Writer
    bit              filling;
    int unsigned     fill_seg;
    int unsigned     f;
    longint unsigned w;
    bit              prev_valid;
    longint unsigned prev_cycle;
    bit              have_newest;  // a valid word since reset or the last DELAY write
    bit              written;  // a word has been written since reset
    bit              written_phase;  // parity of writer cycle minus word cycle of the last one
    bit              rec_set;
    rec_t            cur;
    bit              done;
    longint unsigned taken_since;
    logic [15:0]     seq;
    longint unsigned mem_cycle[MaxSeg][];  // cycle of the word at each address, for the model's own check
    bit              mem_ok[MaxSeg][];
    longint          phase_log[$];  // writer cycles of a break in the bank alternation
    longint          write_first[$];  // stretches of writer cycles with a word written
    longint          write_last[$];
    longint          write_log[$];  // writer cycles with a word written

    // Segments
    int unsigned     head;
    int unsigned     queued;  // complete and reading
    bit              reading;
    rec_t            seg_rec[MaxSeg];

    // Readout seen at the port
    longint          last_free = -1000;  // cycle of the last freed segment
    longint          rd_on = -1000;  // first cycle of the present stretch of RD_ENABLE

    // Triggers
    pend_t           pend[$];

    // APB
    xfer_t           xfer;
    xfer_t           done_xfer;  // decoded in this cycle, effects at the edge that ends it
    longint          answered = -1;  // ready cycle of the last transfer answered

    // Logs for tests
    judge_t          judge_log[$];
    rec_t            rec_log[$];
    longint unsigned outcome_count[NumOut];
    longint unsigned closes = 0;
    longint unsigned abandons = 0;
    longint unsigned aborts = 0;
    longint unsigned clears = 0;
    longint unsigned refused_enables = 0;
    longint unsigned clear_either = 0;

    function new(int unsigned channels, int unsigned tdc_lanes);
      num_ch  = channels;
      num_tdc = tdc_lanes;
      for (int s = 0; s < MaxSeg; s++) begin
        mem_cycle[s] = new[1 << MemLog2];
        mem_ok[s] = new[1 << MemLog2];
      end
      reset();
      foreach (outcome_count[i]) outcome_count[i] = 0;
    endfunction

    function automatic void fail(string msg);
      errors++;
      if (errors <= 30) $display("ERROR acq model cycle %0d: %s", cycle, msg);
    endfunction

    // RESET
    function automatic void reset();
      enable = 1'b0;
      rd_enable = 1'b0;
      seg_log2 = 4'd6;
      pre = '0;
      rec = 14'd32;
      rec_count = '0;
      delay = '0;
      trig_tdc = 1'b0;
      trig_ch = '0;
      rd_mask = MaxCh'((1 << num_ch) - 1);
      dec_mode = DecSample;
      dec_k = '0;
      irq_enable = '0;
      irq_status = '0;
      cfg_err = 1'b0;
      foreach (counter[i]) begin
        counter[i]  = 0;
        inc_now[i]  = 0;
        inc_prev[i] = 0;
      end
      irq_now = '0;
      irq_prev = '0;
      abort_next = 1'b0;
      irq_expect = 1'b0;
      foreach (rd_enable_ring[i]) begin
        rd_enable_ring[i] = 1'b0;
        rd_mask_ring[i] = rd_mask;
        break_ring[i] = 1'b1;
      end
      line.delete();
      filling = 1'b0;
      fill_seg = 0;
      f = 0;
      w = 0;
      prev_valid = 1'b0;
      prev_cycle = 0;
      have_newest = 1'b0;
      written = 1'b0;
      written_phase = 1'b0;
      rec_set = 1'b0;
      done = 1'b0;
      taken_since = 0;
      seq = '0;
      for (int s = 0; s < MaxSeg; s++) foreach (mem_ok[s][a]) mem_ok[s][a] = 1'b0;
      phase_log.delete();
      write_first.delete();
      write_last.delete();
      write_log.delete();
      head = 0;
      queued = 0;
      reading = 1'b0;
      last_free = -1000;
      rd_on = -1000;
      pend.delete();
      done_xfer.active = 1'b0;
      // A transfer that meets the reset is answered as if set up in cycle 0.
      if (xfer.active) begin
        xfer.decoded = 1'b0;
        xfer.setup = 0;
      end
      cycle = -1;
    endfunction

    // DERIVED STATE
    function automatic int unsigned seg_words();
      return (seg_log2 <= MemLog2) ? (1 << seg_log2) : 1;
    endfunction

    function automatic int unsigned num_seg();
      return (seg_log2 <= MemLog2) ? (1 << (MemLog2 - seg_log2)) : 1;
    endfunction

    function automatic int unsigned complete();
      return queued - (reading ? 1 : 0);
    endfunction

    function automatic bit full();
      return queued == num_seg();
    endfunction

    function automatic bit layout_ok();
      int unsigned sw;
      if (seg_log2 < 3 || seg_log2 > MemLog2) return 1'b0;
      sw = 1 << seg_log2;
      if (rec % Lanes != 0 || rec < Lanes || rec > (sw - 1) * Lanes) return 1'b0;
      if (pre > rec) return 1'b0;
      if (trig_tdc && trig_ch >= num_tdc) return 1'b0;
      if (dec_mode == DecReserved || dec_k > DecKMax) return 1'b0;
      if (dec_mode == DecPeak && (dec_k == 0 || pre[0])) return 1'b0;
      return 1'b1;
    endfunction

    function automatic logic [31:0] status_value();
      logic [31:0] v;
      v = '0;
      v[StEnabled] = enable;
      v[StFilling] = filling;
      v[StPreFull] = filling && (f > (int'(pre) + Lanes - 1) / Lanes);
      v[StRecSet] = filling && rec_set;
      v[StFull] = full();
      v[StDone] = done;
      v[StReading] = reading;
      v[StCfgErr] = cfg_err;
      v[StQueued+:7] = 7'(queued);
      return v;
    endfunction

    function automatic bit rd_enable_within(longint from, longint to);
      for (longint c = from; c <= to; c++) begin
        if (c >= 0 && c > cycle - History && rd_enable_ring[c % History]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // REGISTER READS, in the access cycle
    function automatic void read_value(logic [11:0] addr, output logic [31:0] value,
                                       output logic [31:0] rmask, output bit err);
      logic [11:0] word;
      word = {addr[11:2], 2'b00};
      value = '0;
      rmask = '1;
      err = 1'b0;
      case (word)
        AddrId:        value = AcqId;
        AddrConfig:    value = {12'd0, 4'(MemLog2), 8'(num_tdc), 8'(num_ch)};
        AddrCtrl:      value = {30'd0, rd_enable, enable};
        AddrCmd:       value = '0;
        AddrStatus: begin
          value = status_value();
          // A complete segment may have been taken by the readout before its header shows.
          if (!reading && complete() != 0 && rd_enable_within(cycle - 4, cycle)) begin
            rmask[StReading] = 1'b0;
          end
        end
        AddrIrqStatus: value = {28'd0, irq_status};
        AddrIrqEnable: value = {28'd0, irq_enable};
        AddrSegLog2:   value = {28'd0, seg_log2};
        AddrPre:       value = {18'd0, pre};
        AddrRec:       value = {18'd0, rec};
        AddrRecCount:  value = rec_count;
        AddrDelay:     value = {25'd0, delay};
        AddrTrigSrc:   value = {21'd0, trig_ch, 7'd0, trig_tdc};
        AddrRdMask:    value = 32'(rd_mask);
        AddrDec:       value = {19'd0, dec_k, 6'd0, dec_mode};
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

    // Merges the strobed bytes of a write.
    function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
      logic [31:0] v;
      v = old;
      for (int b = 0; b < 4; b++) if (strb[b]) v[8*b+:8] = data[8*b+:8];
      return v;
    endfunction

    // Decides the answer of a write in its access cycle. The effects are applied by
    // write_effect() at the end of the same step.
    function automatic bit write_refused(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                                         output bit either);
      logic [11:0] word;
      bit          new_enable;
      word = {addr[11:2], 2'b00};
      either = 1'b0;
      case (word)
        AddrId, AddrConfig: return 1'b1;
        AddrCtrl: begin
          new_enable = strb[0] ? data[CtrlEnable] : enable;
          return new_enable && !enable && !layout_ok();
        end
        AddrCmd: begin
          if (!(strb[0] && data[0])) return 1'b0;
          if (enable || reading || (rd_enable && complete() != 0)) return 1'b1;
          if (complete() != 0 && rd_enable_within(cycle - 4, cycle - 1)) either = 1'b1;
          return 1'b0;
        end
        AddrStatus, AddrIrqStatus, AddrIrqEnable, AddrRdMask: return 1'b0;
        AddrSegLog2, AddrPre, AddrRec, AddrRecCount, AddrDelay, AddrTrigSrc, AddrDec:
        return enable || queued != 0;
        default: begin
          if (word >= AddrCounters && word < AddrCounters + 4 * NumCnt) return 1'b0;
          return 1'b1;
        end
      endcase
    endfunction

    function automatic void do_clear();
      queued = 0;
      head = 0;
      reading = 1'b0;
      done = 1'b0;
      taken_since = 0;
      seq = '0;
      clears++;
    endfunction

    // Register effects of a write decoded in this cycle; they hold from the next cycle on.
    function automatic void write_effect(xfer_t x);
      logic [11:0] word;
      logic [31:0] v;
      bit          new_enable;
      word = {x.addr[11:2], 2'b00};
      if (x.err) begin
        if (word == AddrCtrl) begin
          cfg_err = 1'b1;
          irq_status[IrqError] = 1'b1;
          refused_enables++;
        end
        return;
      end
      case (word)
        AddrCtrl: begin
          if (x.strb[0]) begin
            new_enable = x.wdata[CtrlEnable];
            if (new_enable && !enable) begin
              done = 1'b0;
              taken_since = 0;
            end
            enable = new_enable;
            rd_enable = x.wdata[CtrlRdEnable];
          end
        end
        AddrCmd: if (x.strb[0] && x.wdata[0]) do_clear();
        AddrStatus: if (x.strb[1] && x.wdata[StCfgErr]) cfg_err = 1'b0;
        AddrIrqEnable: if (x.strb[0]) irq_enable = x.wdata[3:0];
        AddrSegLog2: begin
          v = merge({28'd0, seg_log2}, x.wdata, x.strb);
          // The ring goes on at its present index modulo the new number of segments.
          seg_log2 = v[3:0];
          head = head % num_seg();
        end
        AddrPre: pre = merge({18'd0, pre}, x.wdata, x.strb) & 32'h3FFF;
        AddrRec: rec = merge({18'd0, rec}, x.wdata, x.strb) & 32'h3FFF;
        AddrRecCount: rec_count = merge(rec_count, x.wdata, x.strb);
        AddrDelay: begin
          // Words presented up to the access cycle never reach the writer.
          if (x.strb[0]) begin
            longint stale[$];
            delay = x.wdata[6:0];
            foreach (line[key]) if (key > cycle) stale.push_back(key);
            foreach (stale[i]) line.delete(stale[i]);
            have_newest = 1'b0;
          end
        end
        AddrTrigSrc: begin
          v = merge({21'd0, trig_ch, 7'd0, trig_tdc}, x.wdata, x.strb);
          trig_tdc = v[0];
          trig_ch = v[10:8];
        end
        AddrRdMask: if (x.strb[0]) rd_mask = x.wdata[MaxCh-1:0] & MaxCh'((1 << num_ch) - 1);
        AddrDec: begin
          v = merge({19'd0, dec_k, 6'd0, dec_mode}, x.wdata, x.strb);
          dec_mode = v[DecModeLsb+:2];
          dec_k = v[DecKLsb+:5];
        end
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
        if (xfer.err_either) begin
          // The CLEAR answer is taken from the port, and its effect is applied now.
          clear_either++;
          if (pslverr === 1'b0) begin
            do_clear();
            $display("acq model cycle %0d: CLEAR accepted inside the readout start window", e);
          end else if (pslverr !== 1'b1) begin
            fail("PSLVERR unknown");
          end else begin
            $display("acq model cycle %0d: CLEAR refused inside the readout start window", e);
          end
          if (pslverr === 1'b1 && prdata !== '0) fail("prdata_o not 0 with PSLVERR");
        end else begin
          if (pslverr !== xfer.err) begin
            fail($sformatf("%s 0x%03h: PSLVERR %b, expected %0d", xfer.write ? "write" : "read",
                           xfer.addr, pslverr, xfer.err));
          end
          if ((!xfer.write || xfer.err) && (prdata & xfer.rmask) !== (xfer.rdata & xfer.rmask))
          begin
            fail($sformatf("%s 0x%03h = 0x%08h, expected 0x%08h under mask 0x%08h",
                           xfer.write ? "write" : "read", xfer.addr, prdata, xfer.rdata,
                           xfer.rmask));
          end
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
      bit either;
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
      xfer.err_either = 1'b0;
      if (xfer.write) begin
        xfer.err = write_refused(xfer.addr, xfer.wdata, xfer.strb, either);
        xfer.err_either = either;
        xfer.rdata = '0;
        xfer.rmask = '1;
      end else begin
        read_value(xfer.addr, xfer.rdata, xfer.rmask, xfer.err);
      end
      if (xfer.write && !xfer.err_either) done_xfer = xfer;
    endfunction

    // TRIGGER OF THE CYCLE
    function automatic bit pick(tp_lane_t tp[MaxTdc], trig_rec_t eng, output trig_t t);
      t = '{default: '0};
      if (trig_tdc) begin
        for (int lane = 0; lane < int'(num_tdc); lane++) begin
          if (tp[lane].valid === 1'b1 && tp[lane].ch === trig_ch) begin
            t.tdc = 1'b1;
            t.ovf = tp[lane].ovf;
            t.ch = tp[lane].ch;
            t.ver = tp[lane].ver;
            t.ts = tp[lane].ts;
            return 1'b1;
          end
        end
        return 1'b0;
      end
      if (eng.valid !== 1'b1) return 1'b0;
      t.ts = eng.ts;
      t.mode = eng.mode;
      t.negative = eng.negative;
      t.forced = eng.forced;
      return 1'b1;
    endfunction

    // RECORD
    function automatic rec_t window(trig_t t, longint p, longint j);
      rec_t r;
      r.trig = t;
      r.p = p;
      r.judged = j;
      r.closed = -1;
      r.s0 = (trigger_sample(t.ts) - longint'(pre)) & IndexMask;
      r.r0 = r.s0 >> LaneW;
      r.off = r.s0 & (Lanes - 1);
      r.beats = rec / Lanes;
      r.words = r.beats + (r.off != 0 ? 1 : 0);
      r.r1 = (r.r0 + r.words - 1) & CycMask;
      r.seg = fill_seg;
      r.seg_words = seg_words();
      r.seq = '0;
      r.dec_mode = dec_mode;
      r.dec_k = dec_k;
      return r;
    endfunction

    function automatic void close_record(longint e);
      int unsigned sw;
      longint unsigned c;
      sw = seg_words();
      for (int i = 0; i < int'(cur.words); i++) begin
        c = (cur.r0 + i) & CycMask;
        if (!mem_ok[fill_seg][c%sw] || mem_cycle[fill_seg][c%sw] != c) begin
          fail($sformatf("model: word %012h of the closing record is not in segment %0d", c,
                         fill_seg));
          break;
        end
      end
      cur.closed = e;
      cur.seq = seq;
      cur.seg = fill_seg;
      seq++;
      seg_rec[fill_seg] = cur;
      rec_log.push_back(cur);
      queued++;
      closes++;
      rec_set = 1'b0;
      inc_now[CntTaken]++;
      irq_now[IrqRecord] = 1'b1;
      taken_since++;
      if (rec_count != 0 && taken_since == rec_count && !done) begin
        done = 1'b1;
        irq_now[IrqDone] = 1'b1;
      end
    endfunction

    function automatic void judge(pend_t t, longint e, bit closed_now, output bit closed_here);
      judge_t  entry;
      rec_t    r;
      longint  d;
      bit      broken;
      int unsigned sw;
      closed_here = 1'b0;
      sw = seg_words();
      r = window(t.trig, t.p, e);
      d = signed_cyc(w - r.r0);
      broken = 1'b0;
      for (longint c = t.p + RunFrom; c <= e; c++) if (break_ring[c%History]) broken = 1'b1;
      entry.p = t.p;
      entry.j = e;
      entry.d = d;
      entry.f = f;
      entry.w = w;
      entry.r0 = r.r0;
      entry.trig = t.trig;
      if (t.trig.tdc && t.trig.ovf) entry.outcome = OutOverflow;
      else if (!t.enable_ok || !filling) entry.outcome = OutFull;
      else if (rec_set || closed_now) entry.outcome = OutBusy;
      else if (broken) entry.outcome = OutBroken;
      else if (d < -longint'(sw)) entry.outcome = OutRange;
      else if (d >= longint'(f) && f == sw) entry.outcome = OutLate;
      else if (d >= longint'(f)) entry.outcome = OutEarly;
      else entry.outcome = OutAccepted;
      case (entry.outcome)
        OutOverflow: inc_now[CntOverflow]++;
        OutFull: inc_now[CntFull]++;
        OutBusy: inc_now[CntBusy]++;
        OutBroken: begin
          inc_now[CntBroken]++;
          irq_now[IrqError] = 1'b1;
        end
        OutRange: inc_now[CntRange]++;
        OutLate: inc_now[CntLate]++;
        OutEarly: inc_now[CntEarly]++;
        default: ;
      endcase
      outcome_count[entry.outcome]++;
      judge_log.push_back(entry);
      if (entry.outcome == OutAccepted) begin
        rec_set = 1'b1;
        cur = r;
        if (d >= longint'(r.words) - 1) begin
          close_record(e);
          closed_here = 1'b1;
        end
      end
    endfunction

    // READOUT EVENTS SEEN AT THE PORT
    function automatic bit start_packet(longint e, output rec_t r);
      if (reading) begin
        fail("header while a packet is in flight");
        return 1'b0;
      end
      if (complete() == 0) begin
        fail("header with no complete record queued");
        return 1'b0;
      end
      reading = 1'b1;
      r = seg_rec[head];
      return 1'b1;
    endfunction

    function automatic void end_packet(longint e);
      if (!reading) begin
        fail("last beat with no packet in flight");
        return;
      end
      reading = 1'b0;
      queued--;
      head = (head + 1) % num_seg();
      last_free = e;
      inc_now[CntRead]++;
    endfunction

    // WRITER
    // With DEC.K above 0 a cycle without a word is a pause, which keeps W, F, the run and a set
    // record. A word then continues the run when its cycle follows W.
    function automatic bit paused_input();
      return dec_k != 0;
    endfunction

    function automatic void writer(longint e, output bit closed_now);
      bit              valid;
      longint unsigned wc;
      bit              contiguous;
      bit              pause;
      int unsigned     sw;
      closed_now = 1'b0;
      sw = seg_words();
      valid = line.exists(e);
      wc = valid ? line[e] : 0;
      if (valid) line.delete(e);
      pause = !valid && paused_input();
      if (paused_input()) contiguous = valid && have_newest && wc == ((prev_cycle + 1) & CycMask);
      else contiguous = valid && prev_valid && wc == ((prev_cycle + 1) & CycMask);
      break_ring[e%History] = !contiguous && !pause;

      if (valid) w = wc;

      if (filling) begin
        if (rec_set && !contiguous && !pause) begin
          rec_set = 1'b0;
          abandons++;
          inc_now[CntBroken]++;
          irq_now[IrqError] = 1'b1;
        end
        if (valid) begin
          mem_cycle[fill_seg][wc%sw] = wc;
          mem_ok[fill_seg][wc%sw] = 1'b1;
          // A written word whose bank no longer alternates with the clock may cost a read a cycle.
          if (written && written_phase != 1'((e - wc) & 1)) phase_log.push_back(e);
          written = 1'b1;
          written_phase = 1'((e - wc) & 1);
          write_log.push_back(e);
          if (write_log.size() > 16384) void'(write_log.pop_front());
          if (write_last.size() != 0 && write_last[$] == e - 1) begin
            write_last[$] = e;
          end else begin
            write_first.push_back(e);
            write_last.push_back(e);
          end
        end
        if (contiguous) f = (f + 1 < sw) ? f + 1 : sw;
        else if (valid) f = 1;
        else if (!pause) f = 0;
        if (rec_set && contiguous && wc == cur.r1) begin
          close_record(e);
          closed_now = 1'b1;
        end
      end else begin
        f = 0;
      end
      prev_valid = valid;
      if (valid) begin
        prev_cycle = wc;
        have_newest = 1'b1;
      end
    endfunction

    // STEP OF CYCLE e
    // Takes the inputs presented in cycle e and the last beat of a packet accepted in it, and
    // leaves the state of cycle e + 1. A header first on the port in cycle e is given to
    // start_packet() before the step, since the packet is in flight in that cycle.
    function automatic void step(longint e, logic psel, logic penable, logic pwrite,
                                 logic [11:0] paddr, logic [31:0] pwdata, logic [3:0] pstrb,
                                 logic adc_valid, logic [47:0] adc_cycle, tp_lane_t tp[MaxTdc],
                                 trig_rec_t eng, bit last_now);
      bit          closed_now;
      bit          closed_here;
      bit          was_full;
      trig_t       t;
      pend_t       entry;
      cycle = e;

      rd_enable_ring[e%History] = rd_enable;
      rd_mask_ring[e%History] = rd_mask;
      if (rd_enable && (e == 0 || !rd_enable_ring[(e-1)%History])) rd_on = e;
      irq_expect = |(irq_status & irq_enable);
      was_full = full();

      // APB access cycle, on the state of this cycle
      apb_phase(e, psel, penable, pwrite, paddr, pwdata, pstrb);

      // Abort decided at the previous edge
      if (abort_next) begin
        abort_next = 1'b0;
        aborts++;
        inc_now[CntAborted]++;
        irq_now[IrqError] = 1'b1;
      end

      // Trigger presented in this cycle, and the ENABLE look of those from p + 2
      if (pick(tp, eng, t)) begin
        entry.trig = t;
        entry.p = e;
        entry.enable_ok = 1'b0;
        pend.push_back(entry);
      end
      foreach (pend[i]) if (pend[i].p + EnableLag == e) pend[i].enable_ok = enable;

      // Writer and judgement
      writer(e, closed_now);
      while (pend.size() != 0 && pend[0].p + JudgeLag <= e) begin
        entry = pend.pop_front();
        if (entry.p + JudgeLag == e) begin
          judge(entry, e, closed_now, closed_here);
          if (closed_here) closed_now = 1'b1;
        end
      end

      // Readout
      if (last_now) end_packet(e);
      if (full() && !was_full) irq_now[IrqFull] = 1'b1;

      // Counters and interrupts, with the events of the previous cycle
      for (int i = 0; i < NumCnt; i++) begin
        if (done_xfer.active && done_xfer.addr[11:2] == (AddrCounters[11:2] + i)) begin
          counter[i] = inc_prev[i];
        end else begin
          counter[i] += inc_prev[i];
        end
        if (counter[i] > CountMax) counter[i] = CountMax;
        inc_prev[i] = inc_now[i];
        inc_now[i]  = 0;
      end
      if (done_xfer.active && done_xfer.addr[11:2] == AddrIrqStatus[11:2] && done_xfer.strb[0])
      begin
        irq_status = irq_status & ~done_xfer.wdata[3:0];
      end
      irq_status = irq_status | irq_prev;
      irq_prev = irq_now;
      irq_now = '0;

      // Register writes decoded in this cycle
      if (done_xfer.active) write_effect(done_xfer);

      // Writer state of the next cycle
      if (filling && !closed_now) begin
        if (!enable) begin
          if (rec_set) abort_next = 1'b1;
          rec_set = 1'b0;
          filling = 1'b0;
          f = 0;
        end
      end else begin
        filling = 1'b0;
        f = 0;
        rec_set = 1'b0;
      end
      if (!filling && enable && !done && queued < num_seg()) begin
        filling = 1'b1;
        fill_seg = (head + queued) % num_seg();
        f = 0;
        rec_set = 1'b0;
        for (int a = 0; a < int'(seg_words()); a++) mem_ok[fill_seg][a] = 1'b0;
      end

      // Delay line entry of the word presented in this cycle
      if (adc_valid === 1'b1) line[e+DelayBase+delay] = adc_cycle;
    endfunction

    // Writer discontinuities that may add an idle cycle to a packet sent from first to last.
    function automatic int unsigned phase_moves(longint first, longint last);
      int unsigned count;
      count = 0;
      while (phase_log.size() != 0 && phase_log[0] < first - 10000) void'(phase_log.pop_front());
      foreach (phase_log[i]) if (phase_log[i] >= first && phase_log[i] <= last) count++;
      return count;
    endfunction

    function automatic bit writes_within(longint first, longint last);
      while (write_last.size() != 0 && write_last[0] < first - 10000) begin
        void'(write_first.pop_front());
        void'(write_last.pop_front());
      end
      foreach (write_first[i]) if (write_first[i] <= last && write_last[i] >= first) return 1'b1;
      return 1'b0;
    endfunction

    // Fewest cycles between two writes from first to last, 0 with fewer than two writes
    function automatic longint write_spacing(longint first, longint last);
      longint spacing;
      longint prev;
      while (write_log.size() != 0 && write_log[0] < first - 10000) void'(write_log.pop_front());
      spacing = 0;
      prev = -1;
      foreach (write_log[i]) begin
        if (write_log[i] < first || write_log[i] > last) continue;
        if (prev >= 0 && (spacing == 0 || write_log[i] - prev < spacing)) begin
          spacing = write_log[i] - prev;
        end
        prev = write_log[i];
      end
      return spacing;
    endfunction

    function automatic string phase_text(longint first, longint last);
      string text;
      text = "";
      foreach (phase_log[i]) begin
        if (phase_log[i] >= first && phase_log[i] <= last) text = {text, $sformatf(" %0d", phase_log[i])};
      end
      return text;
    endfunction

    function automatic logic [MaxCh-1:0] rd_mask_at(longint c);
      return rd_mask_ring[c%History];
    endfunction

    function automatic bit rd_enable_at(longint c);
      return rd_enable_ring[c%History];
    endfunction

  endclass

endpackage
