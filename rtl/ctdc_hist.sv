// Banked code-density histogram of one calibration engine.
module ctdc_hist
  import ctdc_pkg::*;
  import ctdc_hist_pkg::*;
(
    input  logic                      clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic                      clear_done_o,
    output logic                      idle_o,
    input  logic                      start_i,
    input  logic      [       MW-1:0] m_i,
    input  logic      [BinShiftW-1:0] bin_shift_i,
    input  logic      [ TimeoutW-1:0] timeout_i,
    input  logic                      win_tick_i,
    input  cal_hit_t                  hit_i,
    output logic                      collect_o,
    output logic                      hit_o,
    output logic                      done_o,
    output logic                      sat_o,
    output logic                      abort_o,
    output logic                      excess_o,
    output logic      [       MW-1:0] m_o,
    output hist_bin_t                 bin_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned ScanW = CodeW + 1;  // bin and read/write phase
  localparam logic [CodeW-1:0] LastBin = CodeW'(NumBins - 1);

  typedef logic [HitCntW-1:0] hits_t;
  typedef logic [TimeoutW-1:0] ticks_t;
  typedef logic [ScanW-1:0] scan_t;

  hist_state_e                 state_q;
  hist_state_e                 state_d;

  logic                        parity_q;
  code_t                       clear_q;
  logic                        clear_done_q;
  scan_t                       scan_q;
  logic                        finish_q;

  logic         [      MW-1:0] m_q;
  hits_t                       last_hit_q;  // 2^M - 1
  hist_count_t                 sat_at_q;  // bank count one below the saturation level
  ticks_t                      tick_limit_q;
  hits_t                       hits_q;
  ticks_t                      ticks_q;

  logic                        accept;
  logic                        last_hit;
  logic                        expire;
  logic                        sat_hit;
  logic                        pipe_busy;
  logic                        done_d;
  logic                        abort_d;

  hist_read_t                  read_q;
  hist_update_t                count_q;
  hist_update_t                count_d;
  hist_update_t                write_q;
  hist_update_t                write_d;
  logic                        forward;

  logic                        scan_read_q;
  code_t                       scan_bin_q;
  scan_data_t                  scan_data_q;
  hist_bin_t                   bin_q;

  logic                        scan_rd;
  logic                        scan_wr;
  logic                        clearing;
  logic         [NumBanks-1:0] hit_rd;
  logic         [NumBanks-1:0] hit_wr;
  logic         [NumBanks-1:0] ram_req;
  logic         [NumBanks-1:0] ram_we;
  code_t        [NumBanks-1:0] ram_addr;
  hist_count_t  [NumBanks-1:0] ram_wdata;
  hist_count_t  [NumBanks-1:0] ram_rdata;

  logic                        sat_q;
  logic                        done_q;
  logic                        abort_q;
  logic                        hit_q;
  logic                        excess_q;

  // SAMPLED LIMITS
  logic         [      MW-1:0] sat_exp;
  hits_t                       last_hit_d;
  hist_count_t                 sat_at_d;

  // A bank holds only its own share of a bin and cannot see the other bank's share, so
  // each bank saturates at half the bin limit. A bin therefore saturates at a total
  // between half the limit and the limit, never above it.
  // The limits are kept as masks of ones, so no shift or subtract sits on the hit path.
  assign sat_exp = m_i - MW'(bin_shift_i) - MW'(1'b1);

  always_comb begin
    for (int unsigned i = 0; i < HitCntW; i++) begin
      last_hit_d[i] = i < 32'(m_i);
    end
    for (int unsigned i = 0; i < HistW; i++) begin
      sat_at_d[i] = i < 32'(sat_exp);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_q          <= MW'(MMax);
      last_hit_q   <= '0;
      sat_at_q     <= '0;
      tick_limit_q <= '0;
    end else if (start_i && state_q == HistIdle) begin
      m_q          <= m_i;
      last_hit_q   <= last_hit_d;
      sat_at_q     <= sat_at_d;
      tick_limit_q <= (timeout_i == '0) ? '0 : timeout_i - ticks_t'(1);
    end
  end

  // ACCEPT AND COUNT
  assign accept   = hit_i.valid && state_q == HistCollect;
  assign last_hit = accept && hits_q == last_hit_q;
  assign expire   = win_tick_i && !accept && ticks_q == tick_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hits_q  <= '0;
      ticks_q <= '0;
    end else if (state_q == HistIdle) begin
      hits_q  <= '0;
      ticks_q <= '0;
    end else if (accept) begin
      hits_q  <= hits_q + hits_t'(1);
      ticks_q <= '0;
    end else if (win_tick_i && state_q == HistCollect) begin
      ticks_q <= ticks_q + ticks_t'(1);
    end
  end

  // READ-MODIFY-WRITE PIPELINE
  // A hit is read on its arrival parity, takes its count in the next cycle and is
  // written three cycles after arrival, on the other parity. The hit two cycles
  // ahead in the same bank writes in the cycle this one takes its count, so a bin
  // match takes the write data in place of the stale RAM word.
  assign forward = read_q.valid && write_q.valid && read_q.bin == write_q.bin;

  always_comb begin
    count_d.valid = read_q.valid;
    count_d.bank  = read_q.bank;
    count_d.bin   = read_q.bin;
    count_d.count = forward ? write_q.count : ram_rdata[read_q.bank];

    write_d.valid = count_q.valid;
    write_d.bank  = count_q.bank;
    write_d.bin   = count_q.bin;
    write_d.count = (count_q.count == '1) ? count_q.count : count_q.count + hist_count_t'(1);
  end

  assign sat_hit   = count_q.valid && count_q.count == sat_at_q;
  assign pipe_busy = read_q.valid || count_q.valid || write_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      count_q <= '0;
      write_q <= '0;
    end else begin
      read_q.valid <= accept;
      read_q.bank  <= parity_q;
      read_q.bin   <= hit_i.code;
      count_q      <= count_d;
      write_q      <= write_d;
    end
  end

  // CONTROL
  always_comb begin
    state_d = state_q;
    done_d  = 1'b0;
    abort_d = 1'b0;
    case (state_q)
      HistClear: begin
        if (clear_q == LastBin) begin
          state_d = HistIdle;
        end
      end
      HistIdle: begin
        if (start_i) begin
          state_d = HistCollect;
        end
      end
      HistCollect: begin
        if (sat_hit) begin
          done_d  = 1'b1;
          state_d = HistDrain;
        end else if (last_hit) begin
          state_d = HistFinish;
        end else if (expire) begin
          abort_d = 1'b1;
          state_d = HistPurge;
        end
      end
      // Hold done until the last hits have passed the saturation compare.
      HistFinish: begin
        if (sat_hit || finish_q) begin
          done_d  = 1'b1;
          state_d = HistDrain;
        end
      end
      HistDrain: begin
        if (!pipe_busy) begin
          state_d = HistScan;
        end
      end
      HistScan: begin
        if (scan_q == '1) begin
          state_d = HistIdle;
        end
      end
      HistPurge: begin
        if (!pipe_busy) begin
          state_d = HistClear;
        end
      end
      default: begin
        state_d = HistClear;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= HistClear;
      parity_q     <= 1'b0;
      clear_q      <= '0;
      clear_done_q <= 1'b0;
      scan_q       <= '0;
      finish_q     <= 1'b0;
      sat_q        <= 1'b0;
      done_q       <= 1'b0;
      abort_q      <= 1'b0;
      hit_q        <= 1'b0;
      excess_q     <= 1'b0;
    end else begin
      state_q  <= state_d;
      parity_q <= !parity_q;
      done_q   <= done_d;
      abort_q  <= abort_d;
      hit_q    <= accept;
      excess_q <= hit_i.valid && !accept;
      finish_q <= state_q == HistFinish;

      if (state_q == HistClear) begin
        clear_q <= clear_q + code_t'(1);
      end
      if (state_q == HistClear && state_d == HistIdle) begin
        clear_done_q <= 1'b1;
      end
      if (state_q == HistScan) begin
        scan_q <= scan_q + scan_t'(1);
      end

      if (start_i && state_q == HistIdle) begin
        sat_q <= 1'b0;
      end else if (sat_hit && (state_q == HistCollect || state_q == HistFinish)) begin
        sat_q <= 1'b1;
      end
    end
  end

  // RAM PORTS
  assign scan_rd  = state_q == HistScan && !scan_q[0];
  assign scan_wr  = state_q == HistScan && scan_q[0];
  assign clearing = state_q == HistClear;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    localparam logic Bank = b[0];

    assign hit_rd[b] = accept && parity_q == Bank;
    assign hit_wr[b] = write_q.valid && write_q.bank == Bank;

    always_comb begin
      ram_req[b]   = hit_rd[b] || hit_wr[b] || scan_rd || scan_wr || clearing;
      ram_we[b]    = hit_wr[b] || scan_wr || clearing;
      ram_wdata[b] = hit_wr[b] ? write_q.count : '0;
      if (hit_wr[b]) begin
        ram_addr[b] = write_q.bin;
      end else if (hit_rd[b]) begin
        ram_addr[b] = hit_i.code;
      end else if (clearing) begin
        ram_addr[b] = clear_q;
      end else begin
        ram_addr[b] = scan_q[ScanW-1:1];
      end
    end

    ctdc_ram_sp #(
        .Depth(NumBins),
        .Width(HistW)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (ram_req[b]),
        .we_i   (ram_we[b]),
        .addr_i (ram_addr[b]),
        .wdata_i(ram_wdata[b]),
        .rdata_o(ram_rdata[b])
    );
  end

  // SCAN READOUT
  // The bank sum is taken a cycle after the read data is registered, to keep the
  // RAM output time off the adder.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_read_q <= 1'b0;
      scan_bin_q  <= '0;
      scan_data_q <= '0;
      bin_q       <= '0;
    end else begin
      scan_read_q        <= scan_rd;
      scan_bin_q         <= scan_q[ScanW-1:1];

      scan_data_q.valid  <= scan_read_q;
      scan_data_q.last   <= scan_bin_q == LastBin;
      scan_data_q.bin    <= scan_bin_q;
      scan_data_q.count0 <= ram_rdata[0];
      scan_data_q.count1 <= ram_rdata[1];

      bin_q.valid        <= scan_data_q.valid;
      bin_q.last         <= scan_data_q.valid && scan_data_q.last;
      bin_q.bin          <= scan_data_q.bin;
      bin_q.count        <= scan_data_q.count0 + scan_data_q.count1;
    end
  end

  // OUTPUTS
  assign clear_done_o = clear_done_q;
  assign idle_o       = state_q == HistIdle && !scan_read_q && !scan_data_q.valid;
  assign collect_o    = state_q == HistCollect;
  assign hit_o        = hit_q;
  assign done_o       = done_q;
  assign sat_o        = sat_q;
  assign abort_o      = abort_q;
  assign excess_o     = excess_q;
  assign m_o          = m_q;
  assign bin_o        = bin_q;

  // ASSERTIONS
  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank_check
    localparam logic Bank = b[0];

    `CTDC_ASSERT(BankOneAccess_A, $onehot0({hit_rd[b], hit_wr[b], scan_rd, scan_wr, clearing}))
    `CTDC_ASSERT(BankReadParity_A, hit_rd[b] |-> parity_q == Bank)
    `CTDC_ASSERT(BankWriteParity_A, hit_wr[b] |-> parity_q != Bank)
  end

  `CTDC_ASSERT(ForwardSameBank_A, read_q.valid && write_q.valid |-> read_q.bank == write_q.bank)
  `CTDC_ASSERT(CountNoWrap_A, count_q.valid |-> count_q.count != '1)
  `CTDC_ASSERT(HitsBounded_A, accept |-> hits_q <= last_hit_q)
  `CTDC_ASSERT(StartWhenIdle_A, start_i |-> idle_o)
  `CTDC_ASSERT(StartMInRange_A, start_i |-> m_i >= MW'(MMin) && m_i <= MW'(MMax))
  `CTDC_ASSERT(ScanGap_A, bin_o.valid |=> !bin_o.valid)
  `CTDC_ASSERT(ScanPace_A, bin_o.valid && !bin_o.last |-> ##2 bin_o.valid)
  `CTDC_ASSERT(ScanOrder_A, bin_o.valid && !bin_o.last |-> ##2 bin_o.bin == $past(bin_o.bin, 2) + 1)
  `CTDC_ASSERT(ScanFromPipeEmpty_A, state_q == HistScan |-> !pipe_busy)
  `CTDC_ASSERT(ClearFromPipeEmpty_A, state_q == HistClear |-> !pipe_busy)
  `CTDC_ASSERT(DoneOnce_A, done_o |=> !done_o)
  `CTDC_ASSERT_KNOWN(StateKnown_A, state_q)
  `CTDC_ASSERT_KNOWN(OutputsKnown_A, {clear_done_o, idle_o, collect_o, hit_o, done_o, sat_o,
                                      abort_o, excess_o})
  `CTDC_ASSERT_KNOWN(BinValidKnown_A, bin_o.valid)
  `CTDC_ASSERT_KNOWN(BinKnown_A, bin_o.valid ? bin_o : '0)

  `CTDC_COVER(ForwardUsed_C, forward)
  `CTDC_COVER(Saturated_C, done_o && sat_o)
  `CTDC_COVER(Aborted_C, abort_o)
  `CTDC_COVER(ExcessHit_C, excess_o && state_q != HistClear)

`ifdef CTDC_ASSERTIONS_ON
  // Hits written and the scan sum, kept to check the totals.
  hits_t written_q;
  hits_t scan_sum_q;
  hits_t scan_sum_d;

  assign scan_sum_d = (bin_o.bin == '0 ? '0 : scan_sum_q) + hits_t'(bin_o.count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q  <= '0;
      scan_sum_q <= '0;
    end else begin
      if (start_i) begin
        written_q <= '0;
      end else if (write_q.valid) begin
        written_q <= written_q + hits_t'(1);
      end
      if (bin_o.valid) begin
        scan_sum_q <= scan_sum_d;
      end
    end
  end

  `CTDC_ASSERT(TotalAtDone_A,
               done_o && !sat_o |-> written_q + hits_t'(write_q.valid) == last_hit_q + hits_t'(1))
  `CTDC_ASSERT(ScanTotal_A, bin_o.valid && bin_o.last |-> scan_sum_d == written_q)
  `CTDC_ASSERT(ScanTotalNormal_A,
               bin_o.valid && bin_o.last && !sat_o |-> scan_sum_d == last_hit_q + hits_t'(1))
`endif

endmodule
