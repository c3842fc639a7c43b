// A passing check of a loaded table implies the conditions the lookup order proof assumes.
module ctdc_lut_check_formal
  import ctdc_pkg::*;
  import ctdc_lut_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      start_i,
    input lut_edge_t edge_i,
    input lut_word_t rdata_i,
    input code_t     probe_i  // one code of the span, held for the whole trace
);
  localparam int unsigned WideW = LutW + 2;

  logic  read;
  code_t addr;
  logic  busy;
  logic  pass;
  logic  fail;

  ctdc_lut_check u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .edge_i (edge_i),
      .read_o (read),
      .addr_o (addr),
      .rdata_i(rdata_i),
      .busy_o (busy),
      .pass_o (pass),
      .fail_o (fail)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // CONTRACT
  // A check starts only when none runs, and the edges and the shadow bank stay put while it runs.
  code_t     probe_q;
  lut_edge_t edge_q;

  always_ff @(posedge clk_i) begin
    probe_q <= probe_i;
    edge_q  <= edge_i;
  end

  always_comb begin
    if (rst_ni) begin
      assume (!start_i || !busy);
      assume (!busy || start_i || edge_i == edge_q);
      assume (!started_q || probe_i == probe_q);
    end
  end

  // WORDS READ
  // The data of a read arrives in the next cycle. The shadow bank is not written during a
  // check, so the words read are the table.
  logic      read_q;
  code_t     read_addr_q;
  code_t     word_addr_q;
  logic      cmp_probe_q;  // compare of the probe word done
  logic      cmp_low_q;
  logic      cmp_high_q;
  logic      have_prev_q;
  logic      have_probe_q;
  logic      have_low_q;
  logic      have_high_q;
  lut_word_t prev_word_q;
  lut_word_t probe_word_q;
  lut_word_t low_word_q;
  lut_word_t high_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= 1'b0;
      read_addr_q  <= '0;
      word_addr_q  <= '0;
      cmp_probe_q  <= 1'b0;
      cmp_low_q    <= 1'b0;
      cmp_high_q   <= 1'b0;
      have_prev_q  <= 1'b0;
      have_probe_q <= 1'b0;
      have_low_q   <= 1'b0;
      have_high_q  <= 1'b0;
      prev_word_q  <= '0;
      probe_word_q <= '0;
      low_word_q   <= '0;
      high_word_q  <= '0;
    end else begin
      read_q      <= read;
      read_addr_q <= addr;
      word_addr_q <= read_addr_q;
      if (start_i) begin
        cmp_probe_q <= 1'b0;
        cmp_low_q   <= 1'b0;
        cmp_high_q  <= 1'b0;
      end else if (u_dut.word_tag_q.valid) begin
        cmp_probe_q <= cmp_probe_q || word_addr_q == probe_i;
        cmp_low_q   <= cmp_low_q || word_addr_q == edge_i.k_lo;
        cmp_high_q  <= cmp_high_q || word_addr_q == edge_i.k_hi;
      end
      if (start_i) begin
        have_prev_q  <= 1'b0;
        have_probe_q <= 1'b0;
        have_low_q   <= 1'b0;
        have_high_q  <= 1'b0;
      end else if (read_q) begin
        if (read_addr_q + 1'b1 == probe_i) begin
          have_prev_q <= 1'b1;
          prev_word_q <= rdata_i;
        end
        if (read_addr_q == probe_i) begin
          have_probe_q <= 1'b1;
          probe_word_q <= rdata_i;
        end
        if (read_addr_q == edge_i.k_lo) begin
          have_low_q <= 1'b1;
          low_word_q <= rdata_i;
        end
        if (read_addr_q == edge_i.k_hi) begin
          have_high_q <= 1'b1;
          high_word_q <= rdata_i;
        end
      end
    end
  end

  // PROPERTIES
  logic probe_inside;

  assign probe_inside = probe_i > edge_i.k_lo && probe_i <= edge_i.k_hi;

  always_comb begin
    if (rst_ni && pass) begin
      SpanOrder_A: assert (edge_i.k_lo <= edge_i.k_hi);
      SpanRead_A: assert (have_low_q && have_high_q && (!probe_inside || have_prev_q && have_probe_q));
      WordOrder_A: assert (!probe_inside || prev_word_q <= probe_word_q);
      LowJoin_A: assert (WideW'(edge_i.l_lo) <= WideW'(low_word_q) + WideW'(edge_i.step));
      HighJoin_A: assert (WideW'(high_word_q) <= WideW'(edge_i.l_hi) + WideW'(edge_i.step));
    end
  end

  // INDUCTION SUPPORT
  // Reads run from k_lo up, the word stage is two cycles behind, and a condition seen broken in
  // the compare stage is held in fail_q.
  logic in_check;
  logic probe_bad;
  logic low_bad;
  logic high_bad;

  assign in_check  = u_dut.state_q != CheckIdle && !u_dut.order_bad_q;
  assign probe_bad = probe_inside && prev_word_q > probe_word_q;
  assign low_bad   = WideW'(edge_i.l_lo) > WideW'(low_word_q) + WideW'(edge_i.step);
  assign high_bad  = WideW'(high_word_q) > WideW'(edge_i.l_hi) + WideW'(edge_i.step);

  always_comb begin
    if (rst_ni) begin
      assert (u_dut.read_tag_q.valid == read_q);
      assert (!u_dut.state_q[1] || u_dut.state_q == CheckDrain);
      if (u_dut.state_q == CheckIdle) begin
        assert (!read_q && !u_dut.word_tag_q.valid && !u_dut.end_q);
      end
      if (u_dut.state_q != CheckIdle) begin
        assert (u_dut.order_bad_q == (edge_i.k_lo > edge_i.k_hi));
        assert (u_dut.low_bound_q == {1'b0, edge_i.l_lo} - (LutW + 1)'(edge_i.step));
        assert (u_dut.high_bound_q == {1'b0, edge_i.l_hi} + (LutW + 1)'(edge_i.step));
      end
      if (u_dut.state_q != CheckIdle && u_dut.order_bad_q) begin
        assert (!read_q && !u_dut.word_tag_q.valid);
      end
      if (in_check && u_dut.state_q == CheckRead) begin
        assert (u_dut.addr_q >= edge_i.k_lo && u_dut.addr_q <= edge_i.k_hi);
        assert (u_dut.first_q == (u_dut.addr_q == edge_i.k_lo));
        assert (!read_q || read_addr_q + 1'b1 == u_dut.addr_q);
        assert (!u_dut.word_tag_q.valid || word_addr_q + 1'b1 == read_addr_q);
        assert (read_q || u_dut.addr_q == edge_i.k_lo);
        assert (u_dut.word_tag_q.valid || !read_q || read_addr_q == edge_i.k_lo);
        assert (!u_dut.end_q);
      end
      if (in_check && u_dut.state_q == CheckDrain) begin
        assert ((read_q && read_addr_q == edge_i.k_hi && u_dut.word_tag_q.valid
                 && word_addr_q + 1'b1 == read_addr_q && !u_dut.end_q)
                || (read_q && read_addr_q == edge_i.k_hi && !u_dut.word_tag_q.valid
                    && read_addr_q == edge_i.k_lo && !u_dut.end_q)
                || (!read_q && u_dut.word_tag_q.valid && word_addr_q == edge_i.k_hi && !u_dut.end_q)
                || (!read_q && !u_dut.word_tag_q.valid && u_dut.end_q));
      end
      if (read_q) begin
        assert (u_dut.read_tag_q.first == (read_addr_q == edge_i.k_lo));
        assert (u_dut.read_tag_q.last == (read_addr_q == edge_i.k_hi));
      end
      if (u_dut.word_tag_q.valid) begin
        assert (u_dut.word_tag_q.first == (word_addr_q == edge_i.k_lo));
        assert (u_dut.word_tag_q.last == (word_addr_q == edge_i.k_hi));
        if (word_addr_q == probe_i) begin
          assert (have_probe_q && u_dut.word_q == probe_word_q);
          assert (!probe_inside || have_prev_q && u_dut.prev_q == prev_word_q);
        end
        if (word_addr_q == edge_i.k_lo) begin
          assert (have_low_q && u_dut.word_q == low_word_q);
        end
        if (word_addr_q == edge_i.k_hi) begin
          assert (have_high_q && u_dut.word_q == high_word_q);
        end
        if (word_addr_q + 1'b1 == probe_i) begin
          assert (have_prev_q && u_dut.word_q == prev_word_q);
        end
      end
      if (in_check) begin
        // Everything below the word in the compare stage, or below the next read, is captured.
        assert (!cmp_probe_q || have_probe_q && (!probe_inside || have_prev_q));
        assert (!cmp_low_q || have_low_q);
        assert (!cmp_high_q || have_high_q);
        assert (!(cmp_probe_q && probe_bad) || u_dut.fail_q);
        assert (!(cmp_low_q && low_bad) || u_dut.fail_q);
        assert (!(cmp_high_q && high_bad) || u_dut.fail_q);
        assert (!have_probe_q || have_prev_q || !probe_inside);
        if (u_dut.word_tag_q.valid) begin
          assert (cmp_low_q == (word_addr_q != edge_i.k_lo));
          assert (cmp_probe_q == (probe_i >= edge_i.k_lo && probe_i < word_addr_q));
          assert (!cmp_high_q);
        end else if (u_dut.end_q) begin
          assert (cmp_low_q && cmp_high_q);
          assert (cmp_probe_q == (probe_i >= edge_i.k_lo && probe_i <= edge_i.k_hi));
        end else begin
          assert (!cmp_low_q && !cmp_probe_q && !cmp_high_q);
        end
        if (have_probe_q && !(u_dut.word_tag_q.valid && word_addr_q == probe_i)) begin
          assert (cmp_probe_q || read_q && read_addr_q == probe_i);
        end
      end
    end
  end

endmodule
