// Delay line of the ADC words in front of the writer, held in one-port SRAM banks.
module ctdc_acq_delay
  import ctdc_pkg::cyc_t;
  import ctdc_trig_pkg::word_t;
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumCh = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              adc_valid_i,
    input cyc_t              adc_cycle_i,
    input word_t [NumCh-1:0] adc_word_i,

    input delay_t delay_i,
    input logic   delay_load_i,
    input logic   paused_i,

    output stream_info_t             info_o,
    output word_t        [NumCh-1:0] word_o
);

  `include "ctdc_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned PrimeW = DelayW + 1;

  typedef logic [DelayW-1:0] entry_t;
  typedef logic [PrimeW-1:0] prime_t;
  typedef logic [DelayBankAddrW-1:0] row_t;

  // INPUT REGISTER
  logic              in_valid_q;
  cyc_t              in_cycle_q;
  word_t [NumCh-1:0] in_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= adc_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_cycle_q <= adc_cycle_i;
    in_word_q  <= adc_word_i;
  end

  // CONTIGUITY
  // The successor of the previous word is formed a cycle ahead, so the input stage only compares.
  // With paused input both are held through the cycles without a word.
  logic         prev_valid_q;
  cyc_t         next_cycle_q;
  logic         hold_prev;
  stream_info_t in_info;

  assign hold_prev = paused_i && !in_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
    end else if (delay_load_i) begin
      // The word in the input register at a load does not pass, so the next word starts a run.
      prev_valid_q <= 1'b0;
    end else if (!hold_prev) begin
      prev_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold_prev) begin
      next_cycle_q <= in_cycle_q + cyc_t'(1);
    end
  end

  always_comb begin
    in_info.valid = in_valid_q;
    in_info.cont  = in_valid_q && prev_valid_q && in_cycle_q == next_cycle_q;
    in_info.cycle = in_cycle_q;
  end

  // ENTRY POINTERS
  // Odd delays read the bank not written this cycle. Even delays read one entry earlier, which is
  // also in that bank, and take one more register.
  entry_t write_entry_q;
  entry_t read_entry;
  logic   bypass;
  logic   odd;
  logic   write_bank;
  logic   read_bank;
  logic   read_bank_q;

  assign bypass     = delay_i == '0;
  assign odd        = delay_i[0];
  assign read_entry = write_entry_q - delay_i + entry_t'(!odd);
  assign write_bank = write_entry_q[0];
  assign read_bank  = read_entry[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_entry_q <= '0;
      read_bank_q   <= 1'b0;
    end else begin
      write_entry_q <= write_entry_q + entry_t'(1);
      read_bank_q   <= read_bank;
    end
  end

  // WORD BANKS
  logic  [NumCh-1:0][NumBanks-1:0]            bank_req;
  logic  [NumCh-1:0][NumBanks-1:0]            bank_we;
  row_t  [NumCh-1:0][NumBanks-1:0]            bank_row;
  logic  [NumCh-1:0][NumBanks-1:0][WordW-1:0] bank_rdata;
  word_t [NumCh-1:0]                          ram_word;

  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
      logic write_here;
      logic read_here;

      // Gaps leave the words unwritten because they never leave the line as valid.
      assign write_here = in_valid_q && write_bank == b;
      assign read_here  = !bypass && read_bank == b;

      always_comb begin
        bank_req[c][b] = write_here || read_here;
        bank_we[c][b]  = write_here;
        bank_row[c][b] = (write_bank == b) ? write_entry_q[DelayW-1:1] : read_entry[DelayW-1:1];
      end

      ctdc_ram_sp #(
          .Depth(DelayBankWords),
          .Width(WordW)
      ) u_bank (
          .clk_i  (clk_i),
          .req_i  (bank_req[c][b]),
          .we_i   (bank_we[c][b]),
          .addr_i (bank_row[c][b]),
          .wdata_i(WordW'(in_word_q[c])),
          .rdata_o(bank_rdata[c][b])
      );
    end

    assign ram_word[c] = word_t'(bank_rdata[c][read_bank_q]);
  end

  // SIDE RAM
  // Valid, contiguity and cycle of every entry, read beside the words.
  logic         [DelaySideW-1:0] side_rdata;
  stream_info_t                  ram_info;

  ctdc_ram_2p #(
      .Depth(DelayEntries),
      .Width(DelaySideW)
  ) u_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .waddr_i(write_entry_q),
      .wdata_i(in_info),
      .re_i   (!bypass),
      .raddr_i(read_entry),
      .rdata_o(side_rdata)
  );

  assign ram_info = stream_info_t'(side_rdata);

  // EVEN AND BYPASS REGISTER
  stream_info_t             stage_info_q;
  word_t        [NumCh-1:0] stage_word_q;

  always_ff @(posedge clk_i) begin
    if (bypass) begin
      stage_info_q <= in_info;
      stage_word_q <= in_word_q;
    end else begin
      stage_info_q <= ram_info;
      stage_word_q <= ram_word;
    end
  end

  // PRIMING
  // The RAMs are not reset, so entries written before the reset or the load leave as gaps. An
  // entry read in cycle x was written DELAY + 1 cycles earlier.
  localparam prime_t PrimeMax = prime_t'(DelayEntries);

  prime_t age_q;
  logic   primed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q    <= '0;
      primed_q <= 1'b0;
    end else if (delay_load_i) begin
      age_q    <= '0;
      primed_q <= 1'b0;
    end else begin
      age_q    <= (age_q == PrimeMax) ? PrimeMax : age_q + prime_t'(1);
      primed_q <= age_q >= prime_t'(delay_i);
    end
  end

  // OUTPUT
  stream_info_t out_info;

  assign out_info = odd ? ram_info : stage_info_q;
  assign word_o   = odd ? ram_word : stage_word_q;

  always_comb begin
    info_o       = out_info;
    info_o.valid = out_info.valid && primed_q;
    info_o.cont  = out_info.cont && primed_q;
  end

  // ASSERTIONS
  `CTDC_ASSERT_KNOWN(ValidKnown_A, info_o.valid)
  `CTDC_ASSERT_KNOWN(ContKnown_A, info_o.cont)
  `CTDC_ASSERT(WordKnownWhenValid_A, info_o.valid |-> !$isunknown({info_o.cycle, word_o}))
  `CTDC_ASSERT(ContOnlyWhenValid_A, info_o.cont |-> info_o.valid)
  `CTDC_ASSERT(ReadOtherBank_A, !bypass |-> read_bank != write_bank)
  `CTDC_ASSERT(ReadNotWritten_A, !bypass |-> read_entry != write_entry_q)
  `CTDC_ASSERT(DelayStable_A, $changed(delay_i) |-> $past(delay_load_i))
  `CTDC_ASSERT(NotPrimedAfterLoad_A, $past(delay_load_i) |-> !info_o.valid)
`ifdef CTDC_ASSERTIONS_ON
  // Newest valid word at the output, and whether every entry in the line was given its
  // contiguity without pauses.
  localparam prime_t SteadyMax = prime_t'(DelayEntries + DelayBase + 1);

  logic   out_seen_q;
  cyc_t   out_cycle_q;
  prime_t steady_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_seen_q  <= 1'b0;
      out_cycle_q <= '0;
      steady_q    <= '0;
    end else begin
      if (info_o.valid) begin
        out_seen_q  <= 1'b1;
        out_cycle_q <= info_o.cycle;
      end
      if (paused_i) begin
        steady_q <= '0;
      end else if (steady_q != SteadyMax) begin
        steady_q <= steady_q + prime_t'(1);
      end
    end
  end

  `CTDC_ASSERT(ContFollowsNewest_A,
               info_o.cont |-> out_seen_q && info_o.cycle == out_cycle_q + cyc_t'(1))
  `CTDC_ASSERT(ContFollowsCycle_A, info_o.cont && steady_q == SteadyMax |-> $past(info_o.valid))
`endif

  `CTDC_COVER(Bypass_C, bypass && info_o.valid)
  `CTDC_COVER(OddDelay_C, odd && info_o.valid)
  `CTDC_COVER(EvenDelay_C, !odd && !bypass && info_o.valid)
  `CTDC_COVER(LongestDelay_C, delay_i == '1 && info_o.valid)
  `CTDC_COVER(LoadWhileRunning_C, delay_load_i && in_valid_q)
  `CTDC_COVER(CycleWrap_C, in_info.cont && in_cycle_q == '0)
  `CTDC_COVER(ContAfterPause_C, paused_i && in_info.cont && !$past(in_valid_q))

endmodule
