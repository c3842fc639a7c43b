// Digital trigger engine, top level.
module ctdc_trig_top
  import ctdc_pkg::cyc_t;
  import ctdc_trig_pkg::*;
#(
    parameter int unsigned NumCh = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // ADC WORDS
    input logic              adc_valid_i,
    input cyc_t              adc_cycle_i,
    input word_t [NumCh-1:0] adc_word_i,

    // TRIGGER RECORDS
    output trig_rec_t trig_o,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o
);

  // BUILD CHECKS
  if (NumCh != 2 && NumCh != 4) begin : gen_bad_ch
    $error("NumCh must be 2 or 4");
  end

  // RESET
  logic rst_n;

  ctdc_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // INTERCONNECT
  cfg_t           cfg;
  logic           apply;
  logic           enable;
  logic           arm;
  logic           force_cmd;
  logic           gap;
  front_t         front;
  width_out_t     width;
  lanes_t         serial;
  winner_t        winner;
  accept_status_t status;
  trig_rec_t      trig;

  // FRONT
  ctdc_trig_front #(
      .NumCh(NumCh)
  ) u_front (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .adc_valid_i(adc_valid_i),
      .adc_cycle_i(adc_cycle_i),
      .adc_word_i (adc_word_i),
      .cfg_i      (cfg),
      .apply_i    (apply),
      .front_o    (front),
      .gap_o      (gap)
  );

  // QUALIFIERS
  ctdc_trig_width u_width (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .front_i(front),
      .cfg_i  (cfg),
      .width_o(width)
  );

  ctdc_trig_serial u_serial (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .front_i (front),
      .cfg_i   (cfg),
      .serial_o(serial)
  );

  // ACCEPTANCE
  ctdc_trig_accept u_accept (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .front_i (front),
      .width_i (width),
      .serial_i(serial),
      .cfg_i   (cfg),
      .enable_i(enable),
      .arm_i   (arm),
      .force_i (force_cmd),
      .winner_o(winner),
      .status_o(status)
  );

  // INTERPOLATION
  ctdc_trig_interp u_interp (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .winner_i(winner),
      .trig_o  (trig)
  );

  assign trig_o = trig;

  // REGISTERS
  ctdc_trig_regs #(
      .NumCh(NumCh)
  ) u_regs (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .prdata_o (prdata_o),
      .pready_o (pready_o),
      .pslverr_o(pslverr_o),
      .irq_o    (irq_o),
      .cfg_o    (cfg),
      .apply_o  (apply),
      .enable_o (enable),
      .arm_o    (arm),
      .force_o  (force_cmd),
      .status_i (status),
      .gap_i    (gap),
      .trig_i   (trig)
  );

endmodule
