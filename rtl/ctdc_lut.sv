// Double-buffered calibration tables, lookup with extrapolation, and swap.
module ctdc_lut
  import ctdc_pkg::*;
#(
    parameter int unsigned NumCh  = 8,
    parameter int unsigned NumEng = 2
) (
    input  logic                         clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic                         init_done_o,
    input  lookup_req_t     [ NumCh-1:0] lookup_i,
    input  gain_t           [ NumCh-1:0] gain_i,
    output interval_lane_t  [ NumCh-1:0] lane_o,
    input  ch_t             [NumEng-1:0] eng_ch_i,
    input  lut_write_t      [NumEng-1:0] eng_wr_i,
    input  cal_result_t     [NumEng-1:0] cal_result_i,
    input  logic            [ NumCh-1:0] cal_start_i,
    input  logic            [ NumCh-1:0] swap_req_i,
    output logic            [ NumCh-1:0] swap_o,
    input  logic            [ NumCh-1:0] shadow_loaded_i,
    output logic            [ NumCh-1:0] active_bank_o,
    output ver_t            [ NumCh-1:0] version_o,
    output logic            [ NumCh-1:0] shadow_valid_o,
    output logic            [ NumCh-1:0] check_busy_o,
    output logic            [ NumCh-1:0] check_fail_o,
    input  lut_window_req_t              win_req_i,
    output logic                         win_ack_o,
    output lut_word_t                    win_rdata_o
);
  `include "ctdc_assert.svh"

  // NOMINAL TABLE
  localparam int unsigned FillW = 27;  // signed k x NomStep + NomBias over every code
  localparam lut_word_t LutMax = '1;

  function automatic lut_word_t nominal_word(int unsigned code);
    longint value;
    value = longint'(code) * longint'(NomStep) + longint'(NomBias);
    if (value < 0) begin
      return '0;
    end
    if (value > longint'(LutMax)) begin
      return LutMax;
    end
    return lut_word_t'(value);
  endfunction

  localparam lut_edge_t NomEdge = '{
      k_lo: code_t'(NomKLo),
      k_hi: code_t'(NomKHi),
      l_lo: nominal_word(NomKLo),
      l_hi: nominal_word(NomKHi),
      step: step_t'(NomStep)
  };

  localparam longint FillFirst = longint'(NomBias);
  localparam longint FillLast = longint'(NumBins) * longint'(NomStep) + FillFirst;
  localparam longint FillLimit = longint'(1) <<< (FillW - 1);

  if (FillLast >= FillLimit || FillFirst < -FillLimit) begin : gen_bad_fill_width
    $error("nominal fill value does not fit FillW");
  end

  // NOMINAL FILL
  // Bank 0 of every channel takes the same word in the same cycle, one code per cycle.
  logic                  init_done_q;
  code_t                 fill_addr_q;
  logic      [FillW-1:0] fill_value_q;  // two's complement
  lut_word_t             fill_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q  <= 1'b0;
      fill_addr_q  <= '0;
      fill_value_q <= FillW'(NomBias);
    end else if (!init_done_q) begin
      init_done_q  <= fill_addr_q == code_t'(NumBins - 1);
      fill_addr_q  <= fill_addr_q + 1'b1;
      fill_value_q <= fill_value_q + FillW'(NomStep);
    end
  end

  always_comb begin
    if (fill_value_q[FillW-1]) begin
      fill_data = '0;
    end else if (|fill_value_q[FillW-2:LutW]) begin
      fill_data = LutMax;
    end else begin
      fill_data = fill_value_q[LutW-1:0];
    end
  end

  assign init_done_o = init_done_q;

  // WINDOW SEQUENCE
  // One access at a time, acknowledged two cycles after issue with registered read data.
  logic                  win_idle;
  logic                  win_wait_q;
  logic                  win_ack_q;
  lut_word_t             win_rdata_d;
  lut_word_t             win_rdata_q;
  logic      [NumCh-1:0] win_sel;
  logic      [NumCh-1:0] win_issue;
  lut_word_t [NumCh-1:0] win_word;

  assign win_idle = ~win_wait_q & ~win_ack_q;

  always_comb begin
    win_rdata_d = '0;
    for (int unsigned c = 0; c < NumCh; c++) begin
      if (win_req_i.ch == ch_t'(c)) begin
        win_rdata_d = win_word[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_wait_q  <= 1'b0;
      win_ack_q   <= 1'b0;
      win_rdata_q <= '0;
    end else begin
      win_wait_q <= |win_issue;
      win_ack_q  <= win_wait_q;
      if (win_wait_q & ~win_req_i.write) begin
        win_rdata_q <= win_rdata_d;
      end
    end
  end

  assign win_ack_o   = win_ack_q;
  assign win_rdata_o = win_rdata_q;

  // CHANNELS
  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    localparam int unsigned Eng = c % NumEng;

    logic eng_we;
    logic cal_load;

    assign eng_we     = eng_wr_i[Eng].valid & (eng_wr_i[Eng].ch == ch_t'(c));
    assign cal_load   = cal_result_i[Eng].valid & (cal_result_i[Eng].ch == ch_t'(c));
    assign win_sel[c] = win_idle & win_req_i.valid & (win_req_i.ch == ch_t'(c));

    ctdc_lut_channel #(
        .Channel  (c),
        .Bank0Edge(NomEdge)
    ) u_channel (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .fill_i         (~init_done_q),
        .fill_addr_i    (fill_addr_q),
        .fill_data_i    (fill_data),
        .lookup_i       (lookup_i[c]),
        .gain_i         (gain_i[c]),
        .lane_o         (lane_o[c]),
        .eng_we_i       (eng_we),
        .eng_addr_i     (eng_wr_i[Eng].addr),
        .eng_data_i     (eng_wr_i[Eng].data),
        .cal_load_i     (cal_load),
        .cal_pass_i     (cal_result_i[Eng].pass),
        .cal_bounds_i   (cal_result_i[Eng].bounds),
        .cal_start_i    (cal_start_i[c]),
        .swap_req_i     (swap_req_i[c]),
        .swap_o         (swap_o[c]),
        .shadow_loaded_i(shadow_loaded_i[c]),
        .active_bank_o  (active_bank_o[c]),
        .version_o      (version_o[c]),
        .shadow_valid_o (shadow_valid_o[c]),
        .check_busy_o   (check_busy_o[c]),
        .check_fail_o   (check_fail_o[c]),
        .win_req_i      (win_req_i),
        .win_sel_i      (win_sel[c]),
        .win_issue_o    (win_issue[c]),
        .win_rdata_o    (win_word[c])
    );
  end

  // ASSERTIONS
  `CTDC_ASSERT_KNOWN(InitDoneKnown_A, init_done_o)
  `CTDC_ASSERT_KNOWN(WinAckKnown_A, win_ack_o)

  `CTDC_ASSERT(InitDoneStays_A, init_done_q |=> init_done_q)
  `CTDC_ASSERT(WindowAfterInit_A, win_req_i.valid |-> init_done_q)
  `CTDC_ASSERT(CheckAfterInit_A, |shadow_loaded_i |-> init_done_q)
  `CTDC_ASSERT(WindowHeldUntilAck_A, win_req_i.valid && !win_ack_o |=> $stable(win_req_i))
  `CTDC_ASSERT(AckHasRequest_A, win_ack_o |-> win_req_i.valid)
  `CTDC_ASSERT(WindowChannelExists_A, win_req_i.valid |-> 32'(win_req_i.ch) < NumCh)
  `CTDC_ASSERT(WindowEdgeSelect_A,
               win_req_i.valid && win_req_i.is_edge |-> win_req_i.edge_sel <= EdgeStep)
  `CTDC_ASSERT(OneWindowIssue_A, $onehot0(win_issue))

  for (genvar e = 0; e < NumEng; e++) begin : gen_eng_check
    `CTDC_ASSERT(
        EngineWriteOwnChannel,
        eng_wr_i[e].valid |-> eng_wr_i[e].ch == eng_ch_i[e] && 32'(eng_wr_i[e].ch) % NumEng == e)
    `CTDC_ASSERT(ResultOwnChannel_A,
                 cal_result_i[e].valid |->
                 cal_result_i[e].ch == eng_ch_i[e] && 32'(cal_result_i[e].ch) % NumEng == e)
  end

  `CTDC_COVER(WindowWriteAck_C, win_ack_o && win_req_i.write)
  `CTDC_COVER(WindowReadAck_C, win_ack_o && !win_req_i.write)

endmodule
