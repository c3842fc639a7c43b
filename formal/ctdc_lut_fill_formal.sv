// Nominal table of the fill after reset: addresses in order, words nondecreasing, edges on the table.
module ctdc_lut_fill_formal
  import ctdc_pkg::*;
#(
    parameter int unsigned NumCh  = 1,
    parameter int unsigned NumEng = 1
) (
    input logic clk_i,
    input logic rst_ni
);
  localparam int unsigned FillW = 27;

  logic                         init_done;
  interval_lane_t [NumCh-1:0]   lane;
  logic           [NumCh-1:0]   swap;
  logic           [NumCh-1:0]   active_bank;
  ver_t           [NumCh-1:0]   version;
  logic           [NumCh-1:0]   shadow_valid;
  logic           [NumCh-1:0]   check_busy;
  logic           [NumCh-1:0]   check_fail;
  logic                         win_ack;
  lut_word_t                    win_rdata;

  // Nothing but the fill runs, as the block holds every other access until it ends.
  ctdc_lut #(
      .NumCh (NumCh),
      .NumEng(NumEng)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (init_done),
      .lookup_i       ('0),
      .gain_i         ('0),
      .lane_o         (lane),
      .eng_ch_i       ('0),
      .eng_wr_i       ('0),
      .cal_result_i   ('0),
      .cal_start_i    ('0),
      .swap_req_i     ('0),
      .swap_o         (swap),
      .shadow_loaded_i('0),
      .active_bank_o  (active_bank),
      .version_o      (version),
      .shadow_valid_o (shadow_valid),
      .check_busy_o   (check_busy),
      .check_fail_o   (check_fail),
      .win_req_i      ('0),
      .win_ack_o      (win_ack),
      .win_rdata_o    (win_rdata)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // FILL STREAM
  logic      fill;
  code_t     fill_addr;
  lut_word_t fill_data;
  lut_edge_t bank0_edge;
  logic      written_q;
  code_t     prev_addr_q;
  lut_word_t prev_data_q;

  assign fill       = !u_dut.init_done_q;
  assign fill_addr  = u_dut.fill_addr_q;
  assign fill_data  = u_dut.fill_data;
  assign bank0_edge = u_dut.gen_ch[0].u_channel.edge_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q   <= 1'b0;
      prev_addr_q <= '0;
      prev_data_q <= '0;
    end else if (fill) begin
      written_q   <= 1'b1;
      prev_addr_q <= fill_addr;
      prev_data_q <= fill_data;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      FirstAddress_A: assert (written_q || fill_addr == '0);
      if (fill && written_q) begin
        AddressOrder_A: assert (fill_addr == prev_addr_q + 1'b1);
        WordOrder_A: assert (fill_data >= prev_data_q);
      end
      if (fill && fill_addr == bank0_edge.k_lo) begin
        LowEdgeWord_A: assert (fill_data == bank0_edge.l_lo);
      end
      if (fill && fill_addr == bank0_edge.k_hi) begin
        HighEdgeWord_A: assert (fill_data == bank0_edge.l_hi);
      end
      EdgeSpan_A: assert (bank0_edge.k_lo <= bank0_edge.k_hi);
      FillEnds_A: assert (fill || prev_addr_q == '1);
    end
  end

  // INDUCTION SUPPORT
  logic signed [FillW-1:0] value;
  logic signed [FillW-1:0] value_expected;

  assign value          = signed'(u_dut.fill_value_q);
  assign value_expected = FillW'(NomBias) + signed'(FillW'(fill_addr) * FillW'(NomStep));

  always_comb begin
    if (rst_ni) begin
      assert (bank0_edge == u_dut.NomEdge);
      if (fill) begin
        assert (value == value_expected);
        if (written_q) begin
          assert (prev_data_q == u_dut.nominal_word(32'(prev_addr_q)));
        end
      end
    end
  end

endmodule
