// ADC words on the TDC time base with the true trigger times of one TDC channel marked.
module ctdc_sys_adc #(
    parameter int unsigned NumCh        = 4,
    parameter int unsigned NumTdc       = 8,
    parameter int unsigned FrontLatency = 64  // La: word of counter value c presented La cycles later
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  longint                                cycle_i,  // cycle ending at this edge
    input  ctdc_pkg::cyc_t                        cnt_i,    // cycle_o of ctdc_top
    input  ctdc_pkg::macro_res_t   [NumTdc-1:0]   res_i,
    input  ctdc_ref_pkg::truth_t   [NumTdc-1:0]   truth_i,
    output logic                                  adc_valid_o,
    output ctdc_pkg::cyc_t                        adc_cycle_o,
    output ctdc_trig_pkg::word_t   [ NumCh-1:0]   adc_word_o
);

  timeunit 1fs; timeprecision 1fs;

  localparam longint TRefFs = ctdc_ref_pkg::TRefFs;
  localparam int unsigned Lanes = 32;
  localparam int History = 512;
  localparam longint unsigned IndexMask = ctdc_sys_pkg::IndexMask;

  // SETTINGS
  bit          running = 1'b0;
  longint      run_from = 0;  // first source cycle presented valid
  int          mark_ch = -1;  // TDC channel whose true times are marked
  int unsigned epoch = 0;

  // STATE
  ctdc_pkg::cyc_t           cnt_hist[History];
  bit                       marks[int unsigned][longint unsigned];  // by epoch and index
  ctdc_sys_pkg::truth_rec_t truths[$];
  int unsigned              errors = 0;
  longint unsigned          words = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR %m cycle %0d: %s", cycle_i, msg);
  endfunction

  // SAMPLES
  // A counter load makes the time base pass the same indices again, so marks belong to the epoch
  // in which they were placed.
  function automatic logic [7:0] sample_in(int unsigned in_epoch, longint unsigned index,
                                           int unsigned ch);
    if (marks.exists(in_epoch) && marks[in_epoch].exists(index & IndexMask)) begin
      return ctdc_sys_pkg::Mark;
    end
    return ctdc_sys_pkg::pattern(index, ch);
  endfunction

  function automatic void new_epoch();
    epoch++;
  endfunction

  // CONTROL
  // Words of source cycles from the next one on are presented valid.
  function automatic void start();
    running  = 1'b1;
    run_from = cycle_i + 2 - longint'(FrontLatency);
  endfunction

  function automatic void stop();
    running = 1'b0;
  endfunction

  function automatic ctdc_pkg::cyc_t cnt_at(longint cycle);
    return cnt_hist[cycle%History];
  endfunction

  // TRUE TIMES
  // The macro gives the stop cycle and the phase from the start of cycle S - 2, which is negative
  // when the insertion offset moves the true time into an earlier cycle.
  function automatic void take_truth(longint n);
    ctdc_sys_pkg::truth_rec_t entry;
    longint                   true_fs;
    if (mark_ch < 0 || mark_ch >= int'(NumTdc)) return;
    if (res_i[mark_ch].valid !== 1'b1 || res_i[mark_ch].cal !== 1'b0) return;
    if (truth_i[mark_ch].valid !== 1'b1) return;
    true_fs = (longint'(truth_i[mark_ch].stop_cycle) - 2) * TRefFs
        + longint'(truth_i[mark_ch].phase_fs);
    entry.seen = n;
    entry.epoch = epoch;
    entry.ch = mark_ch;
    entry.ovf = res_i[mark_ch].ovf;
    entry.cycle = true_fs / TRefFs;
    if (true_fs < 0 || entry.cycle < n - History + 4) begin
      fail($sformatf("true time %0d fs of a result in cycle %0d is out of the counter history",
                     true_fs, n));
      return;
    end
    entry.phase_fs = true_fs - entry.cycle * TRefFs;
    entry.cnt = cnt_at(entry.cycle);
    entry.index = (({16'd0, entry.cnt} << 5) + longint'((entry.phase_fs * Lanes) / TRefFs))
        & IndexMask;
    // The word of that cycle is built at the edge that ends cycle cycle + La - 1.
    if (running && entry.cycle + longint'(FrontLatency) <= n) begin
      fail($sformatf("result in cycle %0d arrives after the word of its true time", n));
    end
    marks[epoch][entry.index] = 1'b1;
    truths.push_back(entry);
  endfunction

  // WORDS
  always @(posedge clk_i or negedge rst_ni) begin
    longint         n;
    longint         source;
    ctdc_pkg::cyc_t cycle_value;
    if (!rst_ni) begin
      running = 1'b0;
      adc_valid_o <= 1'b0;
      adc_cycle_o <= '0;
      adc_word_o <= '0;
    end else if (cycle_i < 0) begin
      adc_valid_o <= 1'b0;
    end else begin
      n = cycle_i;
      cnt_hist[n%History] = cnt_i;
      take_truth(n);
      source = n + 1 - longint'(FrontLatency);
      if (running && source >= run_from && source >= 0) begin
        cycle_value = cnt_at(source);
        adc_valid_o <= 1'b1;
        adc_cycle_o <= cycle_value;
        for (int ch = 0; ch < int'(NumCh); ch++) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            adc_word_o[ch][lane] <= sample_in(epoch, ({16'd0, cycle_value} << 5) + lane, ch);
          end
        end
        words++;
      end else begin
        adc_valid_o <= 1'b0;
        adc_cycle_o <= '0;
        adc_word_o <= '0;
      end
    end
  end

endmodule
