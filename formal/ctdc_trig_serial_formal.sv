// Serial qualifier against its checker, in three steps joined at cut points.
module ctdc_trig_serial_formal
  import ctdc_trig_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input front_t front_i,
    input cfg_t   cfg_i
);
  lanes_t serial;

  ctdc_trig_serial u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .front_i (front_i),
      .cfg_i   (cfg_i),
      .serial_o(serial)
  );

  ctdc_trig_serial_checks u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .front_i    (front_i),
      .cfg_i      (cfg_i),
      .clock      (u_dut.clock),
      .below      (u_dut.below),
      .total      (u_dut.total),
      .slot_bit_q (u_dut.slot_bit_q),
      .slot_lane_q(u_dut.slot_lane_q),
      .slots_q    (u_dut.slots_q),
      .history_q  (u_dut.history_q),
      .bits_q     (u_dut.bits_q),
      .match_d    (u_dut.match_d),
      .serial_o   (serial)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // SLOT CUT
  // The history task cuts the slot register, so the slots are a free sequence of at most MaxBits
  // bits a word. The other tasks prove that bound below, and the compaction task what the slots
  // hold.
`ifdef CTDC_SERIAL_HISTORY
  always_comb begin
    SlotCount_M: assume (u_dut.slots_q <= SlotW'(MaxBits));
  end
`endif

  // INDUCTION SUPPORT
  always_comb begin
    if (rst_ni) begin
      assert (u_dut.clock_fall_q == u_check.clock_fall_q);
      assert (u_dut.restart3_q == u_check.restart_q);
`ifndef CTDC_SERIAL_HISTORY
      assert (u_dut.slots_q <= SlotW'(MaxBits));
`endif
    end
  end

`ifdef CTDC_SERIAL_HISTORY
  lanes_t mapped;

  always_comb begin
    mapped = '0;
    for (int unsigned j = 0; j < MaxBits; j++) begin
      if (u_dut.match_q[j]) mapped[u_dut.match_lane_q[j]] = 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (u_dut.pattern_q == u_check.pattern_q);
      assert (u_dut.mask_q == u_check.mask_q);
      assert (u_dut.need_q == u_check.need);
      assert (u_check.model_bits_q <= BitCntW'(PatW));
      assert (u_check.lanes4_q == mapped);
    end
  end
`endif

endmodule
