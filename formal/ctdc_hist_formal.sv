// Hit accounting of the histogram engine, for one bin chosen freely and for the whole collection.
module ctdc_hist_formal
  import ctdc_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 start_i,
    input logic [       MW-1:0] m_i,
    input logic [BinShiftW-1:0] bin_shift_i,
    input logic [ TimeoutW-1:0] timeout_i,
    input logic                 win_tick_i,
    input cal_hit_t             hit_i,
    input code_t                probe_i
);
  localparam int unsigned NumBanks = 2;

  typedef logic [HitCntW-1:0] hits_t;
  typedef logic [HistW-1:0] count_t;

  logic           clear_done;
  logic           idle;
  logic           collect;
  logic           hit;
  logic           done;
  logic           sat;
  logic           abort;
  logic           excess;
  logic [MW-1:0]  m;
  hist_bin_t      bin;

  ctdc_hist u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_done_o(clear_done),
      .idle_o      (idle),
      .start_i     (start_i),
      .m_i         (m_i),
      .bin_shift_i (bin_shift_i),
      .timeout_i   (timeout_i),
      .win_tick_i  (win_tick_i),
      .hit_i       (hit_i),
      .collect_o   (collect),
      .hit_o       (hit),
      .done_o      (done),
      .sat_o       (sat),
      .abort_o     (abort),
      .excess_o    (excess),
      .m_o         (m),
      .bin_o       (bin)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // ENGINE CONTRACT
  always_comb begin
    if (rst_ni && start_i) begin
      assume (idle);
      assume (m_i >= MW'(MMin) && m_i <= MW'(MMax));
    end
  end

  // The probe bin is any bin, held for the whole trace.
  code_t probe_q;

  always_ff @(posedge clk_i) begin
    probe_q <= probe_i;
  end

  always_comb begin
    if (started_q) begin
      assume (probe_i == probe_q);
    end
  end

  // HIT COUNTS
  // A hit is accepted when it arrives while the engine is collecting.
  logic                 accept;
  logic                 ran_q;  // a collection has started since reset
  hits_t                counted_q;  // hit_o pulses since start
  hits_t [NumBanks-1:0] probe_hits_q;  // accepted hits on the probe bin, by bank
  logic                 parity_q;
  logic   [HitCntW:0]   probe_total;

  assign accept      = hit_i.valid && collect;
  assign probe_total = (HitCntW + 1)'(probe_hits_q[0]) + (HitCntW + 1)'(probe_hits_q[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ran_q        <= 1'b0;
      counted_q    <= '0;
      probe_hits_q <= '0;
      parity_q     <= 1'b0;
    end else begin
      parity_q <= !parity_q;
      if (start_i) begin
        ran_q        <= 1'b1;
        counted_q    <= '0;
        probe_hits_q <= '0;
      end else begin
        counted_q <= counted_q + hits_t'(hit);
        if (accept && hit_i.code == probe_q) begin
          probe_hits_q[parity_q] <= probe_hits_q[parity_q] + 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      HitsBounded_A: assert (!ran_q || counted_q <= hits_t'(1) << m);
      if (done && !sat) begin
        TotalAtDone_A: assert (counted_q == hits_t'(1) << m);
      end
      if (bin.valid && bin.bin == probe_q) begin
        ProbeReadout_A: assert ((HitCntW + 1)'(bin.count) == probe_total);
      end
    end
  end

  // INDUCTION SUPPORT
  typedef enum logic [2:0] {
    HistClear   = 3'd0,
    HistIdle    = 3'd1,
    HistCollect = 3'd2,
    HistFinish  = 3'd3,
    HistDrain   = 3'd4,
    HistScan    = 3'd5,
    HistPurge   = 3'd6
  } hist_state_e;

  hist_state_e state;
  logic        counting;  // hits still on their way into the banks
  logic        pipe_empty;
  code_t       scan_bin;

  assign state      = hist_state_e'(u_dut.state_q);
  assign counting   = state inside {HistCollect, HistFinish, HistDrain, HistPurge};
  assign pipe_empty = !u_dut.read_q.valid && !u_dut.count_q.valid && !u_dut.write_q.valid;
  assign scan_bin   = u_dut.scan_q[CodeW:1];

  always_comb begin
    if (rst_ni) begin
      assert (state inside {HistClear, HistIdle, HistCollect, HistFinish, HistDrain, HistScan,
                            HistPurge});
      assert (u_dut.parity_q == parity_q);
      assert (counting || pipe_empty);
      assert (!u_dut.read_q.valid || u_dut.read_q.bank != parity_q);
      assert (!u_dut.count_q.valid || u_dut.count_q.bank == parity_q);
      assert (!u_dut.write_q.valid || u_dut.write_q.bank != parity_q);
      assert (state == HistClear || u_dut.clear_q == '0);
      assert (state == HistScan || u_dut.scan_q == '0);

      // Limits taken at start
      if (ran_q) begin
        assert (m >= MW'(MMin) && m <= MW'(MMax));
        assert (u_dut.last_hit_q == (hits_t'(1) << m) - 1'b1);
      end else begin
        assert (state inside {HistClear, HistIdle});
      end

      // Hit totals
      if (state inside {HistCollect, HistFinish, HistDrain, HistPurge}) begin
        assert (counted_q + hits_t'(hit) == u_dut.hits_q);
        assert (u_dut.hits_q <= u_dut.last_hit_q + 1'b1);
        assert (probe_total <= (HitCntW + 1)'(u_dut.hits_q));
      end
      if (state inside {HistScan}) begin
        assert (probe_total <= (HitCntW + 1)'(u_dut.last_hit_q) + 1'b1);
      end
      if (state == HistFinish) begin
        assert (u_dut.hits_q == u_dut.last_hit_q + 1'b1);
      end
      if (state == HistCollect) begin
        assert (!u_dut.finish_q);
        assert (!sat);
        assert (u_dut.hits_q <= u_dut.last_hit_q);
      end
      if (done) begin
        assert (state == HistDrain);
        assert (!hit || sat);
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    count_t stored;
    count_t flight;
    logic   read_probe;
    logic   count_probe;
    logic   write_probe;

    assign stored      = u_dut.gen_bank[b].u_bank.mem_q[probe_q];
    assign read_probe  = u_dut.read_q.valid && u_dut.read_q.bank == b[0] && u_dut.read_q.bin == probe_q;
    assign count_probe = u_dut.count_q.valid && u_dut.count_q.bank == b[0]
        && u_dut.count_q.bin == probe_q;
    assign write_probe = u_dut.write_q.valid && u_dut.write_q.bank == b[0]
        && u_dut.write_q.bin == probe_q;
    assign flight      = count_t'(read_probe) + count_t'(count_probe) + count_t'(write_probe);

    always_comb begin
      if (rst_ni) begin
        if (counting && ran_q) begin
          assert (stored + flight == count_t'(probe_hits_q[b]));
          assert (stored <= count_t'(probe_hits_q[b]));
        end
        if (write_probe) begin
          assert (u_dut.write_q.count == stored + 1'b1);
        end
        if (count_probe) begin
          assert (u_dut.count_q.count == stored);
        end
        if (read_probe) begin
          assert (u_dut.ram_rdata[b] == stored);
        end
        if (state == HistIdle) begin
          assert (stored == '0);
        end
        if (state == HistClear && probe_q < u_dut.clear_q) begin
          assert (stored == '0);
        end
        if (state == HistScan) begin
          if (probe_q >= scan_bin) begin
            assert (stored == count_t'(probe_hits_q[b]));
          end else begin
            assert (stored == '0);
          end
          if (u_dut.scan_q[0] && probe_q == scan_bin) begin
            assert (u_dut.ram_rdata[b] == count_t'(probe_hits_q[b]));
          end
        end
        if (u_dut.scan_data_q.valid && u_dut.scan_data_q.bin == probe_q) begin
          if (b == 0) begin
            assert (u_dut.scan_data_q.count0 == count_t'(probe_hits_q[b]));
          end else begin
            assert (u_dut.scan_data_q.count1 == count_t'(probe_hits_q[b]));
          end
        end
      end
    end
  end

endmodule
