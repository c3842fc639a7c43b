// Transaction-level reference model of Crescent-TDC.
package ctdc_ref_pkg;
  import ctdc_pkg::*;

  // TIME BASE
  localparam longint TRefFs = 64'd2_222_222;
  localparam int unsigned InitCycles = NumBins;  // nominal fill after reset
  localparam int unsigned MonFirstStrobe = WindowLen - 1;
  localparam longint FracOne = 64'd1 << FracW;
  localparam longint XMax = (64'd1 << XW) - 1;

  // STREAM FIFO
  // NumCh + 1 banks of 64 records, reported in CONFIG in units of 8 records.
  localparam int unsigned FifoBankRecords = 64;
  localparam int unsigned FifoConfigUnit = 8;

  function automatic int unsigned ref_fifo_depth(int unsigned num_ch);
    return (num_ch + 1) * FifoBankRecords;
  endfunction

  function automatic logic [31:0] ref_config(int unsigned num_ch, int unsigned num_eng);
    return {8'(ref_fifo_depth(num_ch) / FifoConfigUnit), 8'(Latency), 8'(num_eng), 8'(num_ch)};
  endfunction

  // REGISTER MAP
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegConfig = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] RegTrigEn = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegCalEn = 12'h010;
  localparam logic [ApbAddrW-1:0] RegHoldoff = 12'h014;
  localparam logic [ApbAddrW-1:0] RegCalM = 12'h018;
  localparam logic [ApbAddrW-1:0] RegCalTimeout = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegBinShift = 12'h020;
  localparam logic [ApbAddrW-1:0] RegSpanMin = 12'h024;
  localparam logic [ApbAddrW-1:0] RegSpanMax = 12'h028;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h030;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h034;
  localparam logic [ApbAddrW-1:0] RegErrAge = 12'h038;
  localparam logic [ApbAddrW-1:0] RegErrPend = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegCalStray = 12'h040;
  localparam logic [ApbAddrW-1:0] RegCalExcess = 12'h044;
  localparam logic [ApbAddrW-1:0] RegDropEvents = 12'h048;
  localparam logic [ApbAddrW-1:0] RegOffsetFrac = 12'h050;
  localparam logic [ApbAddrW-1:0] RegOffsetLo = 12'h054;
  localparam logic [ApbAddrW-1:0] RegOffsetHi = 12'h058;
  localparam logic [ApbAddrW-1:0] RegCntLoadLo = 12'h05C;
  localparam logic [ApbAddrW-1:0] RegCntLoadHi = 12'h060;
  localparam logic [ApbAddrW-1:0] RegRebase = 12'h064;
  localparam logic [ApbAddrW-1:0] RegCntLo = 12'h068;
  localparam logic [ApbAddrW-1:0] RegCntHi = 12'h06C;
  localparam logic [ApbAddrW-1:0] RegActOffsetFrac = 12'h070;
  localparam logic [ApbAddrW-1:0] RegActOffsetLo = 12'h074;
  localparam logic [ApbAddrW-1:0] RegActOffsetHi = 12'h078;
  localparam logic [ApbAddrW-1:0] RegSwap = 12'h080;
  localparam logic [ApbAddrW-1:0] RegShadowLoaded = 12'h084;
  localparam logic [ApbAddrW-1:0] RegLutSel = 12'h0C0;
  localparam logic [ApbAddrW-1:0] RegLutIndex = 12'h0C4;
  localparam logic [ApbAddrW-1:0] RegLutData = 12'h0C8;
  localparam logic [ApbAddrW-1:0] RegEdgeKLo = 12'h0D0;
  localparam logic [ApbAddrW-1:0] RegEdgeKHi = 12'h0D4;
  localparam logic [ApbAddrW-1:0] RegEdgeLLo = 12'h0D8;
  localparam logic [ApbAddrW-1:0] RegEdgeLHi = 12'h0DC;
  localparam logic [ApbAddrW-1:0] RegEdgeStep = 12'h0E0;
  localparam logic [ApbAddrW-1:0] RegEdgeVref = 12'h0E4;

  localparam int unsigned StatusInitDone = 0;
  localparam int unsigned StatusRebaseBusy = 1;
  localparam int unsigned RebaseSetOffset = 0;
  localparam int unsigned RebaseLoadCnt = 1;
  localparam int unsigned ChStatusCheckBusy = 20;
  localparam int unsigned ChStatusLoadFail = 21;
  localparam int unsigned IrqStatusLoadFail = 9;

  // A SHADOW_LOADED command accepted in cycle T starts the check in T + 1 and ends it by this
  // many cycles after T.
  localparam int unsigned LoadCheckLimit = 2060;

  function automatic logic [ApbAddrW-1:0] reg_ch_status(int unsigned ch);
    return ApbAddrW'(12'h100 + 12'h10 * ch);
  endfunction

  function automatic logic [ApbAddrW-1:0] reg_ch_gain(int unsigned ch);
    return ApbAddrW'(12'h104 + 12'h10 * ch);
  endfunction

  // TYPES
  typedef int unsigned lut_words_t[NumBins];

  // Side information from the macro model, presented with each trigger result.
  typedef struct packed {
    logic               valid;
    logic signed [63:0] stop_cycle;  // true S
    logic signed [63:0] phase_fs;    // true time minus the start of cycle S - 2
  } truth_t;

  // TRUE TIME AND STOP CYCLE
  // Times are femtoseconds from the start of cycle 0.
  function automatic longint ref_edge_cycle(longint edge_fs);
    return edge_fs / TRefFs;
  endfunction

  function automatic longint ref_stop_cycle(longint edge_fs);
    return ref_edge_cycle(edge_fs) + 2;
  endfunction

  function automatic longint ref_interval_fs(longint edge_fs);
    return ref_stop_cycle(edge_fs) * TRefFs - edge_fs;
  endfunction

  function automatic longint ref_true_fs(longint edge_fs, longint insertion_fs);
    return edge_fs - insertion_fs;
  endfunction

  // NOMINAL TABLE
  function automatic int unsigned ref_nominal_word(int unsigned k);
    longint value;
    value = longint'(NomStep) * k + longint'(NomBias);
    if (value < 0) value = 0;
    if (value > FracOne - 1) value = FracOne - 1;
    return int'(value);
  endfunction

  function automatic void ref_nominal_table(output lut_words_t words);
    for (int k = 0; k < NumBins; k++) words[k] = ref_nominal_word(k);
  endfunction

  function automatic lut_edge_t ref_nominal_edges();
    lut_edge_t edges;
    edges.k_lo = code_t'(NomKLo);
    edges.k_hi = code_t'(NomKHi);
    edges.l_lo = lut_word_t'(ref_nominal_word(NomKLo));
    edges.l_hi = lut_word_t'(ref_nominal_word(NomKHi));
    edges.step = step_t'(NomStep);
    return edges;
  endfunction

  // LOOKUP AND FRACTION
  function automatic longint ref_lookup_x(const ref lut_words_t words, input lut_edge_t edges,
                                          input int unsigned code);
    longint x;
    if (code < edges.k_lo) begin
      x = FracOne + longint'(edges.l_lo) - longint'(edges.k_lo - code) * longint'(edges.step);
      if (x < 0) x = 0;
    end else if (code > edges.k_hi) begin
      x = FracOne + longint'(edges.l_hi) + longint'(code - edges.k_hi) * longint'(edges.step);
      if (x > XMax) x = XMax;
    end else begin
      x = FracOne + longint'(words[code]);
    end
    return x;
  endfunction

  function automatic frac_t ref_frac(longint x, int unsigned gain);
    longint y;
    longint f;
    y = (longint'(gain) * x) >>> GainFracW;
    f = 2 * FracOne - y;
    if (f < 0) f = 0;
    if (f > FracOne - 1) f = FracOne - 1;
    return frac_t'(f);
  endfunction

  function automatic frac_t ref_event_frac(const ref lut_words_t words, input lut_edge_t edges,
                                           input int unsigned gain, input int unsigned code,
                                           input bit ovf);
    if (ovf) return '0;
    return ref_frac(ref_lookup_x(words, edges, code), gain);
  endfunction

  // TIMESTAMP
  function automatic ts_t ref_ts(cyc_t cnt_at_output, frac_t frac, ts_t offset);
    ts_t base;
    base = {cyc_t'(cnt_at_output - cyc_t'(Latency + 2)), frac_t'(0)};
    return base + ts_t'(frac) - offset;
  endfunction

  // Lanes of a group leave ordered by fraction and then by channel.
  function automatic bit ref_lane_before(frac_t frac_a, int unsigned ch_a, frac_t frac_b,
                                         int unsigned ch_b);
    return (frac_a < frac_b) || (frac_a == frac_b && ch_a < ch_b);
  endfunction

  // TIMING ERROR
  // Error of a timestamp against the true time, with the true time given as the counter value
  // of its cycle under the base in effect at output and the phase inside that cycle.
  function automatic real ref_error_fs(ts_t ts, cyc_t cnt_base, longint phase_true_fs);
    ts_t                   diff;
    logic signed [TsW-1:0] sdiff;
    diff  = ts - {cnt_base, frac_t'(0)};
    sdiff = diff;
    return real'(sdiff) * real'(TRefFs) / real'(FracOne) - real'(phase_true_fs);
  endfunction

  // CALIBRATION, DRIFT AND STREAM PARTS
  `include "ctdc_ref_cal.svh"

endpackage
