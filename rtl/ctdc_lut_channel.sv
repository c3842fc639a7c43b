// Table banks, edge registers, lookup pipeline and swap of one channel.
module ctdc_lut_channel
  import ctdc_pkg::*;
  import ctdc_lut_pkg::*;
#(
    parameter int unsigned Channel   = 0,
    parameter lut_edge_t   Bank0Edge = '0  // edge registers of bank 0 after reset
) (
    input  logic            clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic            fill_i,
    input  code_t           fill_addr_i,
    input  lut_word_t       fill_data_i,
    input  lookup_req_t     lookup_i,
    input  gain_t           gain_i,
    output interval_lane_t  lane_o,
    input  logic            eng_we_i,
    input  code_t           eng_addr_i,
    input  lut_word_t       eng_data_i,
    input  logic            cal_load_i,
    input  logic            cal_pass_i,
    input  lut_edge_t       cal_bounds_i,
    input  logic            cal_start_i,
    input  logic            swap_req_i,
    output logic            swap_o,
    input  logic            shadow_loaded_i,
    output logic            active_bank_o,
    output ver_t            version_o,
    output logic            shadow_valid_o,
    output logic            check_busy_o,
    output logic            check_fail_o,
    // The parent decodes valid and ch into win_sel_i.
    // verilator lint_off UNUSEDSIGNAL
    input  lut_window_req_t win_req_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            win_sel_i,
    output logic            win_issue_o,
    output lut_word_t       win_rdata_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned ProductW = CodeW + StepW;
  localparam int unsigned SumW = ProductW + 2;  // carry and sign

  // BANK STATE
  logic                     bank_q;
  logic                     shadow_bank;
  ver_t                     version_q;
  logic                     shadow_valid_q;
  logic                     shadow_valid_d;
  lut_edge_t [NumBanks-1:0] edge_q;
  lut_edge_t [NumBanks-1:0] edge_d;

  logic                     lookup_read;
  logic                     win_busy;
  logic                     win_write;
  lut_word_t [NumBanks-1:0] ram_rdata;
  logic                     check_read;
  code_t                    check_addr;
  logic                     check_pass;

  assign shadow_bank = ~bank_q;
  assign lookup_read = lookup_i.valid & ~lookup_i.ovf;

  // WINDOW ACCESS
  // A table access waits while its bank is taken by the fill, a lookup or an engine write.
  assign win_busy = fill_i
      | (lookup_read & (win_req_i.bank == bank_q))
      | (eng_we_i & (win_req_i.bank == shadow_bank));
  assign win_issue_o = win_sel_i & (win_req_i.is_edge | ~win_busy);
  assign win_write = win_issue_o & win_req_i.write;

  // RAM BANKS
  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    localparam logic Bank = logic'(b);

    logic      use_fill;
    logic      use_lookup;
    logic      use_eng;
    logic      use_win;
    logic      use_check;
    logic      ram_req;
    logic      ram_we;
    code_t     ram_addr;
    lut_word_t ram_wdata;

    assign use_fill   = fill_i & (Bank == 1'b0);
    assign use_lookup = lookup_read & (bank_q == Bank);
    assign use_eng    = eng_we_i & (shadow_bank == Bank);
    assign use_win    = win_issue_o & ~win_req_i.is_edge & (win_req_i.bank == Bank);
    assign use_check  = check_read & (shadow_bank == Bank);

    always_comb begin
      ram_req   = use_fill | use_lookup | use_eng | use_win | use_check;
      ram_we    = 1'b0;
      ram_addr  = win_req_i.index;
      ram_wdata = win_req_i.wdata;
      if (use_fill) begin
        ram_we    = 1'b1;
        ram_addr  = fill_addr_i;
        ram_wdata = fill_data_i;
      end else if (use_lookup) begin
        ram_addr = lookup_i.code;
      end else if (use_eng) begin
        ram_we    = 1'b1;
        ram_addr  = eng_addr_i;
        ram_wdata = eng_data_i;
      end else if (use_win) begin
        ram_we = win_req_i.write;
      end else if (use_check) begin
        ram_addr = check_addr;
      end
    end

    ctdc_ram_sp #(
        .Depth(NumBins),
        .Width(LutW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata[b])
    );

    `CTDC_ASSERT(OneAccessPerCycle_A, $onehot0({use_fill, use_lookup, use_eng, use_win, use_check}))
  end

  // SWAP AND SHADOW VALIDITY
  assign swap_o = swap_req_i & shadow_valid_q;

  always_comb begin
    shadow_valid_d = shadow_valid_q;
    if ((cal_load_i & cal_pass_i) | check_pass) begin
      shadow_valid_d = 1'b1;
    end
    if (cal_start_i | swap_o | win_write | shadow_loaded_i) begin
      shadow_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q         <= 1'b0;
      version_q      <= '0;
      shadow_valid_q <= 1'b0;
    end else begin
      bank_q         <= bank_q ^ swap_o;
      version_q      <= version_q + ver_t'(swap_o);
      shadow_valid_q <= shadow_valid_d;
    end
  end

  assign active_bank_o  = bank_q;
  assign version_o      = version_q;
  assign shadow_valid_o = shadow_valid_q;

  // EDGE REGISTERS
  always_comb begin
    edge_d = edge_q;
    if (cal_load_i) begin
      edge_d[shadow_bank] = cal_bounds_i;
    end
    if (win_write & win_req_i.is_edge) begin
      case (win_req_i.edge_sel)
        EdgeKLo:  edge_d[win_req_i.bank].k_lo = code_t'(win_req_i.wdata);
        EdgeKHi:  edge_d[win_req_i.bank].k_hi = code_t'(win_req_i.wdata);
        EdgeLLo:  edge_d[win_req_i.bank].l_lo = win_req_i.wdata;
        EdgeLHi:  edge_d[win_req_i.bank].l_hi = win_req_i.wdata;
        EdgeStep: edge_d[win_req_i.bank].step = step_t'(win_req_i.wdata);
        default:  ;
      endcase
    end
  end

  // Bank 1 holds no table after reset, so its edges start with an empty span.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_q[0] <= Bank0Edge;
      edge_q[1] <= EmptyEdge;
    end else begin
      edge_q <= edge_d;
    end
  end

  // CHECK OF A LOADED TABLE
  // The check has the shadow RAM to itself, because the sequencer refuses window accesses to that
  // bank and does not calibrate the channel while it runs. No swap can happen either, because the
  // command clears the shadow validity.
  ctdc_lut_check u_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(shadow_loaded_i),
      .edge_i (edge_q[shadow_bank]),
      .read_o (check_read),
      .addr_o (check_addr),
      .rdata_i(ram_rdata[shadow_bank]),
      .busy_o (check_busy_o),
      .pass_o (check_pass),
      .fail_o (check_fail_o)
  );

  // WINDOW READ DATA
  // The request is held until its ack, so its fields still select the data a cycle after issue.
  lut_edge_t win_edge;
  lut_word_t win_edge_word;

  assign win_edge = edge_q[win_req_i.bank];

  always_comb begin
    case (win_req_i.edge_sel)
      EdgeKLo:  win_edge_word = LutW'(win_edge.k_lo);
      EdgeKHi:  win_edge_word = LutW'(win_edge.k_hi);
      EdgeLLo:  win_edge_word = win_edge.l_lo;
      EdgeLHi:  win_edge_word = win_edge.l_hi;
      EdgeStep: win_edge_word = LutW'(win_edge.step);
      default:  win_edge_word = '0;
    endcase
  end

  assign win_rdata_o = win_req_i.is_edge ? win_edge_word : ram_rdata[win_req_i.bank];

  // ADDRESS STAGE
  lut_edge_t active_edge;
  logic      below;
  logic      above;
  code_t     distance;

  assign active_edge = edge_q[bank_q];
  assign below       = lookup_i.code < active_edge.k_lo;
  assign above       = lookup_i.code > active_edge.k_hi;

  // Inside the span the distance is zero, so the product adds nothing.
  always_comb begin
    distance = '0;
    if (below) begin
      distance = active_edge.k_lo - lookup_i.code;
    end else if (above) begin
      distance = lookup_i.code - active_edge.k_hi;
    end
  end

  // READ STAGE
  logic      read_valid_q;
  logic      read_ovf_q;
  logic      read_bank_q;
  ver_t      read_version_q;
  gain_t     read_gain_q;
  logic      read_below_q;
  logic      read_outside_q;
  code_t     read_distance_q;
  step_t     read_step_q;
  lut_word_t read_edge_word_q;  // L_lo below the span, else L_hi

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= lookup_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_i.valid) begin
      read_ovf_q       <= lookup_i.ovf;
      read_bank_q      <= bank_q;
      read_version_q   <= version_q;
      read_gain_q      <= gain_i;
      read_below_q     <= below;
      read_outside_q   <= below | above;
      read_distance_q  <= distance;
      read_step_q      <= active_edge.step;
      read_edge_word_q <= below ? active_edge.l_lo : active_edge.l_hi;
    end
  end

  // MULTIPLY STAGE
  logic                     mul_valid_q;
  logic                     mul_ovf_q;
  ver_t                     mul_version_q;
  gain_t                    mul_gain_q;
  logic                     mul_below_q;
  lut_word_t                mul_base_q;
  logic      [ProductW-1:0] mul_product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      mul_ovf_q     <= read_ovf_q;
      mul_version_q <= read_version_q;
      mul_gain_q    <= read_gain_q;
      mul_below_q   <= read_below_q;
      mul_base_q    <= read_outside_q ? read_edge_word_q : ram_rdata[read_bank_q];
      mul_product_q <= ProductW'(read_distance_q) * ProductW'(read_step_q);
    end
  end

  // SELECT STAGE
  logic           [SumW-1:0] base_ext;
  logic           [SumW-1:0] product_ext;
  logic           [SumW-1:0] sum;
  interval_t                 x;
  interval_lane_t            lane_q;

  assign base_ext    = SumW'({1'b1, mul_base_q});
  assign product_ext = SumW'(mul_product_q);
  assign sum         = mul_below_q ? base_ext - product_ext : base_ext + product_ext;

  // Below the span the sum can go negative, above it can pass 2^26 - 1.
  always_comb begin
    if (mul_ovf_q | sum[SumW-1]) begin
      x = '0;
    end else if (|sum[SumW-2:XW]) begin
      x = '1;
    end else begin
      x = sum[XW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
    end else begin
      lane_q.valid <= mul_valid_q;
      if (mul_valid_q) begin
        lane_q.ovf  <= mul_ovf_q;
        lane_q.ch   <= ch_t'(Channel);
        lane_q.ver  <= mul_version_q;
        lane_q.gain <= mul_gain_q;
        lane_q.x    <= x;
      end
    end
  end

  assign lane_o = lane_q;

  // ASSERTIONS
  logic win_active_read;

  assign win_active_read = win_sel_i & ~win_req_i.is_edge & ~win_req_i.write
      & (win_req_i.bank == bank_q);

  `CTDC_ASSERT_KNOWN(LaneValidKnown_A, lane_o.valid)
  `CTDC_ASSERT_KNOWN(SwapKnown_A, swap_o)
  `CTDC_ASSERT_KNOWN(WinIssueKnown_A, win_issue_o)

  `CTDC_ASSERT(LaneFollowsLookup_A, lookup_i.valid |-> ##3 lane_o.valid)
  `CTDC_ASSERT(LaneHasLookup_A, lane_o.valid |-> $past(lookup_i.valid, 3))
  `CTDC_ASSERT(LaneVersion_A, lane_o.valid |-> lane_o.ver == $past(version_q, 3))
  `CTDC_ASSERT(VersionOnSwap_A, swap_o |=> version_q == $past(version_q) + 1'b1)
  `CTDC_ASSERT(VersionOnlyOnSwap_A, !swap_o |=> $stable(version_q) && $stable(bank_q))

  `CTDC_ASSERT(NothingDuringFill_A,
               fill_i |-> !lookup_i.valid && !eng_we_i && !cal_load_i && !win_sel_i)

  // The engine writes the shadow bank only between cal_start_i and its result, when the
  // shadow is invalid, so a swap can never land in the middle of a table.
  `CTDC_ASSERT(EngineWriteInvalidShadow_A, eng_we_i |-> !shadow_valid_q)
  `CTDC_ASSERT(WindowWriteShadow_A, win_write |-> win_req_i.bank == shadow_bank && !swap_o)
  `CTDC_ASSERT(EdgeLoadNotOnSwap_A, cal_load_i |-> !swap_o)

  // From the command to the end of its check the shadow bank belongs to the check.
  logic check_owns_shadow;

  assign check_owns_shadow = shadow_loaded_i | check_busy_o;

  `CTDC_ASSERT(CheckAfterFill_A, shadow_loaded_i |-> !fill_i)
  `CTDC_ASSERT(CheckNoEngine_A, check_owns_shadow |-> !eng_we_i && !cal_load_i && !cal_start_i)
  `CTDC_ASSERT(CheckNoSwap_A, check_owns_shadow |-> !swap_o)
  `CTDC_ASSERT(CheckNoShadowWindow_A,
               check_owns_shadow && win_sel_i |-> win_req_i.bank == bank_q)
  `CTDC_ASSERT(CheckShadowInvalid_A, check_busy_o |-> !shadow_valid_q)

  `CTDC_COVER(SwapWithLookup_C, swap_o && lookup_i.valid)
  `CTDC_COVER(SwapWithLookupInFlight_C, swap_o && read_valid_q)
  `CTDC_COVER(ActiveReadHeldByLookup_C, win_active_read && !win_issue_o)
  `CTDC_COVER(ActiveReadDuringCheck_C, win_active_read && win_issue_o && check_busy_o)
  `CTDC_COVER(LookupBelow_C, lookup_read && below)
  `CTDC_COVER(LookupAbove_C, lookup_read && above)
  `CTDC_COVER(ClampLow_C, mul_valid_q && !mul_ovf_q && mul_below_q && sum[SumW-1])
  `CTDC_COVER(ClampHigh_C, mul_valid_q && !mul_ovf_q && !mul_below_q && |sum[SumW-2:XW])

endmodule
