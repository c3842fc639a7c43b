// LUT and V_ref window of the register file.
module ctdc_regs_win
  import ctdc_pkg::*;
  import ctdc_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ACCESS
    input logic      access_i,       // first access cycle of a transfer
    input logic      write_i,
    input apb_word_t wdata_i,
    input apb_strb_t strb_i,
    input reg_e      sel_i,
    input logic      go_i,           // LUT_DATA or EDGE access accepted, other than EDGE_VREF
    input logic      index_wr_i,     // LUT_INDEX write accepted
    input logic      vref_wr_i,      // EDGE_VREF write accepted
    input vref_t     merged_i,       // write data merged into the old value, low bits
    input ch_t       lut_sel_ch_i,
    input logic      lut_sel_bank_i,

    // RESPONSE
    output logic      done_o,      // window access done, answer in the next cycle
    output apb_word_t rdata_o,     // read data with done_o, zero for a write
    output logic      busy_o,
    output code_t     lut_index_o,

    // LUT AND DRIFT
    output lut_window_req_t win_req_o,
    input  logic            win_ack_i,
    input  lut_word_t       win_rdata_i,
    output vref_write_t     vref_wr_o
);

  `include "ctdc_assert.svh"

  // FIELDS
  logic field_whole;
  apb_word_t wmask;
  apb_word_t field_mask;
  apb_strb_t field_strb;
  edge_sel_e edge_sel;

  always_comb begin
    for (int unsigned b = 0; b < ApbStrbW; b++) begin
      wmask[8*b+:8] = {8{strb_i[b]}};
    end
  end

  always_comb begin
    field_mask = apb_word_t'({LutW{1'b1}});
    field_strb = ApbStrbW'(4'b0111);
    edge_sel   = EdgeKLo;
    case (sel_i)
      RegEdgeKlo: begin
        field_mask = apb_word_t'({CodeW{1'b1}});
        field_strb = ApbStrbW'(4'b0011);
      end
      RegEdgeKhi: begin
        field_mask = apb_word_t'({CodeW{1'b1}});
        field_strb = ApbStrbW'(4'b0011);
        edge_sel   = EdgeKHi;
      end
      RegEdgeLlo: edge_sel = EdgeLLo;
      RegEdgeLhi: edge_sel = EdgeLHi;
      RegEdgeStep: begin
        field_mask = apb_word_t'({StepW{1'b1}});
        field_strb = ApbStrbW'(4'b0011);
        edge_sel   = EdgeStep;
      end
      default: ;
    endcase
  end

  assign field_whole = (strb_i & field_strb) == field_strb;

  // LUT WINDOW
  // A write that leaves part of the field unstrobed is done as a read and a merged write.
  win_state_e win_state_d, win_state_q;
  lut_window_req_t win_req_d, win_req_q;
  logic win_rmw_d, win_rmw_q;
  logic win_write_d, win_write_q;
  apb_word_t win_wdata_d, win_wdata_q;
  apb_word_t win_wmask_d, win_wmask_q;
  apb_word_t win_field_d, win_field_q;  // mask of the register field
  code_t lut_index_d, lut_index_q;
  apb_word_t win_read;
  lut_word_t win_merged;

  assign win_read = apb_word_t'(win_rdata_i) & win_field_q;
  assign win_merged = lut_word_t'(((win_read & ~win_wmask_q) | (win_wdata_q & win_wmask_q))
                                 & win_field_q);

  always_comb begin
    win_state_d = win_state_q;
    win_req_d   = win_req_q;
    win_rmw_d   = win_rmw_q;
    win_write_d = win_write_q;
    win_wdata_d = win_wdata_q;
    win_wmask_d = win_wmask_q;
    win_field_d = win_field_q;
    lut_index_d = lut_index_q;

    if (index_wr_i) begin
      lut_index_d = merged_i[CodeW-1:0];
    end

    case (win_state_q)
      WinIdle: begin
        if (go_i) begin
          win_req_d.valid    = 1'b1;
          win_req_d.write    = write_i && field_whole;
          win_req_d.is_edge  = sel_i != RegLutData;
          win_req_d.edge_sel = edge_sel;
          win_req_d.ch       = lut_sel_ch_i;
          win_req_d.bank     = lut_sel_bank_i;
          win_req_d.index    = lut_index_q;
          win_req_d.wdata    = lut_word_t'(wdata_i & field_mask);
          win_rmw_d          = write_i && !field_whole;
          win_write_d        = write_i;
          win_wdata_d        = wdata_i;
          win_wmask_d        = wmask;
          win_field_d        = field_mask;
          win_state_d        = WinAccess;
        end
      end

      WinAccess: begin
        if (win_ack_i) begin
          win_req_d.valid = 1'b0;
          if (win_rmw_q) begin
            win_req_d.write = 1'b1;
            win_req_d.wdata = win_merged;
            win_rmw_d       = 1'b0;
            win_state_d     = WinMerge;
          end else begin
            win_state_d = WinIdle;
            if (!win_req_q.is_edge) begin
              lut_index_d = lut_index_q + CodeW'(1);
            end
          end
        end
      end

      WinMerge: begin
        win_req_d.valid = 1'b1;
        win_state_d     = WinAccess;
      end

      default: win_state_d = WinIdle;
    endcase
  end

  // V_REF WINDOW
  vref_write_t vref_wr_d, vref_wr_q;

  always_comb begin
    vref_wr_d = '0;
    if (vref_wr_i) begin
      vref_wr_d.valid = 1'b1;
      vref_wr_d.ch    = lut_sel_ch_i;
      vref_wr_d.bank  = lut_sel_bank_i;
      vref_wr_d.wdata = merged_i[VrefW-1:0];
    end
  end

  // FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_state_q <= WinIdle;
      win_req_q   <= '0;
      win_rmw_q   <= 1'b0;
      win_write_q <= 1'b0;
      win_wdata_q <= '0;
      win_wmask_q <= '0;
      win_field_q <= '0;
      lut_index_q <= '0;
      vref_wr_q   <= '0;
    end else begin
      win_state_q <= win_state_d;
      win_req_q   <= win_req_d;
      win_rmw_q   <= win_rmw_d;
      win_write_q <= win_write_d;
      win_wdata_q <= win_wdata_d;
      win_wmask_q <= win_wmask_d;
      win_field_q <= win_field_d;
      lut_index_q <= lut_index_d;
      vref_wr_q   <= vref_wr_d;
    end
  end

  // OUTPUTS
  assign done_o      = win_state_q == WinAccess && win_ack_i && !win_rmw_q;
  assign rdata_o     = win_write_q ? '0 : win_read;
  assign busy_o      = win_state_q != WinIdle;
  assign lut_index_o = lut_index_q;
  assign win_req_o   = win_req_q;
  assign vref_wr_o   = vref_wr_q;

  // ASSERTIONS
  `CTDC_ASSERT(NoAccessInWindow_A, access_i |-> win_state_q == WinIdle)
  `CTDC_ASSERT(GoWithAccess_A, go_i |-> access_i)
  `CTDC_ASSERT(WinHeld_A, win_req_q.valid && !win_ack_i |=> win_req_q.valid && $stable(win_req_q))
  `CTDC_ASSERT(WinAckExpected_A, win_ack_i |-> win_req_q.valid)
  `CTDC_ASSERT_KNOWN(WinKnown_A, win_req_q.valid)
  `CTDC_COVER(WindowRmw_C, win_state_q == WinMerge)

endmodule
