// Table words of one scan never decrease, for any histogram the engine can present.
module ctdc_cdf_formal
  import ctdc_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic       [   MW-1:0] m_i,
    input ch_t                    ch_i,
    input logic                   sat_i,
    input logic       [SpanW-1:0] span_min_i,
    input logic       [SpanW-1:0] span_max_i,
    input hist_bin_t              bin_i
);
  localparam int unsigned SumW = HistW + 1;

  lut_write_t  lut_wr;
  cal_result_t result;

  ctdc_cdf u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .m_i       (m_i),
      .ch_i      (ch_i),
      .sat_i     (sat_i),
      .span_min_i(span_min_i),
      .span_max_i(span_max_i),
      .bin_i     (bin_i),
      .lut_wr_o  (lut_wr),
      .result_o  (result)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // HISTOGRAM SCAN
  // Bins arrive in order, one every other cycle at most, and hold at most 2^MMax hits in all.
  code_t              next_bin_q;
  logic               bin_valid_q;
  logic [SumW-1:0]    total_q;
  logic [SumW-1:0]    total_base;

  assign total_base = (bin_i.bin == '0) ? '0 : total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_bin_q  <= '0;
      bin_valid_q <= 1'b0;
      total_q     <= '0;
    end else begin
      bin_valid_q <= bin_i.valid;
      if (bin_i.valid) begin
        next_bin_q <= bin_i.bin + 1'b1;
        total_q    <= total_base + SumW'(bin_i.count);
      end
    end
  end

  always_comb begin
    if (rst_ni && bin_i.valid) begin
      assume (bin_i.bin == next_bin_q);
      assume (bin_i.last == (bin_i.bin == '1));
      assume (!bin_valid_q);
      assume (total_base + SumW'(bin_i.count) <= SumW'(1 << MMax));
      if (bin_i.bin == '0) begin
        assume (m_i >= MW'(MMin) && m_i <= MW'(MMax));
      end
    end
  end

  // TABLE ORDER
  lut_word_t prev_word_q;
  code_t     prev_addr_q;
  lut_word_t latest_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_word_q <= '0;
      prev_addr_q <= '1;
    end else if (lut_wr.valid) begin
      prev_word_q <= lut_wr.data;
      prev_addr_q <= lut_wr.addr;
    end
  end

  assign latest_word = lut_wr.valid ? lut_wr.data : prev_word_q;

  always_comb begin
    if (rst_ni && lut_wr.valid && lut_wr.addr != '0) begin
      TableInOrder_A: assert (lut_wr.addr == prev_addr_q + 1'b1);
      TableMonotone_A: assert (lut_wr.data >= prev_word_q);
    end
  end

  // INDUCTION SUPPORT
  // Outside the cycles where bin 0 is still on its way to the pair stage, the sums and the
  // pair belong to one scan.
  logic in_scan;

  assign in_scan = !(u_dut.sum_q.valid && u_dut.sum_q.bin == '0)
      && !(u_dut.pair_bin_q.valid && u_dut.pair_bin_q.bin == '0);

  always_comb begin
    if (rst_ni) begin
      assert (u_dut.cum_q >= u_dut.prev_q);
      assert (SumW'(u_dut.cum_q) == total_q);
      assert (total_q <= SumW'(1 << MMax));
      assert (u_dut.sum_q.valid == bin_valid_q);
      assert (!u_dut.sum_q.valid || u_dut.sum_q.bin + 1'b1 == next_bin_q);
      assert (!(u_dut.sum_q.valid && u_dut.pair_bin_q.valid));
      assert (!(u_dut.pair_bin_q.valid && u_dut.lut_wr_q.valid));
      if (u_dut.sum_q.valid && u_dut.sum_q.bin != '0) begin
        assert (u_dut.sum_q.bin == (lut_wr.valid ? lut_wr.addr : prev_addr_q) + 1'b1);
      end
      if (u_dut.pair_bin_q.valid && u_dut.pair_bin_q.bin != '0) begin
        assert (u_dut.pair_bin_q.bin == prev_addr_q + 1'b1);
      end
      if (!u_dut.sum_q.valid && !u_dut.pair_bin_q.valid && next_bin_q != '0) begin
        assert (next_bin_q == (lut_wr.valid ? lut_wr.addr : prev_addr_q) + 1'b1);
      end
      assert (u_dut.shift_q <= 3'd7);
      if (in_scan) begin
        assert (u_dut.pair_q <= SumW'(u_dut.prev_q) + SumW'(u_dut.cum_q));
        assert (latest_word <= u_dut.word);
      end
    end
  end

endmodule
