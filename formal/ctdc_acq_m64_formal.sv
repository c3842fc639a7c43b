// Register status block against its copy with the DONE edge register reset to 1, fed by the ring.
module ctdc_acq_m64_formal
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumCounts = 10
) (
    input logic clk_i,
    input logic rst_ni,

    // RING
    input layout_t layout_i,
    input logic    enable_i,
    input logic    start_i,
    input logic    clear_i,
    input logic    close_i,
    input logic    read_start_i,
    input logic    read_free_i,

    // REGISTER ACCESS AND EVENTS
    input logic         [     IrqW-1:0] irq_clear_bits_i,
    input logic                         clear_irq_i,
    input logic                         clear_cfg_err_i,
    input logic         [NumCounts-1:0] clear_count_i,
    input logic                         refused_i,
    input logic         [     IrqW-1:0] irq_enable_i,
    input write_event_t                 write_event_i
);
  typedef struct packed {
    logic [IrqW-1:0]                  irq_status;
    logic                             irq;
    logic                             cfg_err;
    logic [NumCounts-1:0][CountW-1:0] count;
  } stat_out_t;

  seg_status_t seg_status;
  stat_out_t   dut_out;
  stat_out_t   mutant_out;

  // The status block sees the ring's done and full flags as in ctdc_acq_top, on the same reset.
  ctdc_acq_seg u_seg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .layout_i    (layout_i),
      .enable_i    (enable_i),
      .start_i     (start_i),
      .clear_i     (clear_i),
      .close_i     (close_i),
      .read_start_i(read_start_i),
      .read_free_i (read_free_i),
      .status_o    (seg_status)
  );

  ctdc_acq_regs_stat #(
      .NumCounts(NumCounts)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .irq_clear_bits_i(irq_clear_bits_i),
      .clear_irq_i     (clear_irq_i),
      .clear_cfg_err_i (clear_cfg_err_i),
      .clear_count_i   (clear_count_i),
      .refused_i       (refused_i),
      .irq_enable_i    (irq_enable_i),
      .write_event_i   (write_event_i),
      .done_i          (seg_status.done),
      .full_i          (seg_status.full),
      .read_free_i     (read_free_i),
      .irq_status_o    (dut_out.irq_status),
      .irq_o           (dut_out.irq),
      .cfg_err_o       (dut_out.cfg_err),
      .count_o         (dut_out.count)
  );

  ctdc_acq_regs_stat_m64 #(
      .NumCounts(NumCounts)
  ) u_mutant (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .irq_clear_bits_i(irq_clear_bits_i),
      .clear_irq_i     (clear_irq_i),
      .clear_cfg_err_i (clear_cfg_err_i),
      .clear_count_i   (clear_count_i),
      .refused_i       (refused_i),
      .irq_enable_i    (irq_enable_i),
      .write_event_i   (write_event_i),
      .done_i          (seg_status.done),
      .full_i          (seg_status.full),
      .read_free_i     (read_free_i),
      .irq_status_o    (mutant_out.irq_status),
      .irq_o           (mutant_out.irq),
      .cfg_err_o       (mutant_out.cfg_err),
      .count_o         (mutant_out.count)
  );

  // RESET
  // The run starts in reset, and reset may come again at any later step.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      FirstStepInReset_M: assume (!rst_ni);
    end
  end

  // PROPERTY
  always_comb begin
    SameOutput_A: assert (dut_out == mutant_out);
  end

  // INDUCTION SUPPORT
  // The two DONE edge registers differ only in the cycle after a reset, when the ring's done flag
  // is still 0.
  always_comb begin
    assert (u_dut.read_free_q == u_mutant.read_free_q);
    assert (u_dut.full_q == u_mutant.full_q);
    assert (u_dut.done_q == u_mutant.done_q || !seg_status.done);
  end

endmodule
