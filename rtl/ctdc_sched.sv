// Round-robin calibration scheduler of one engine.
module ctdc_sched
  import ctdc_pkg::*;
#(
    parameter int unsigned NumCh  = 8,
    parameter int unsigned NumEng = 2,
    parameter int unsigned Engine = 0
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   init_done_i,
    input  logic                   auto_swap_i,
    input  logic       [NumCh-1:0] cal_en_i,
    input  logic       [NumCh-1:0] hold_i,          // window or command on the channel this cycle
    input  logic       [NumCh-1:0] load_i,          // SHADOW_LOADED accepted
    input  logic       [NumCh-1:0] unload_i,        // window write to the shadow bank accepted
    input  logic       [NumCh-1:0] swap_cmd_i,      // SWAP accepted
    input  logic       [NumCh-1:0] cal_quiet_i,
    input  logic       [NumCh-1:0] shadow_valid_i,
    input  logic       [NumCh-1:0] check_busy_i,    // loaded-table check runs
    input  logic       [NumCh-1:0] check_fail_i,
    input  logic       [NumCh-1:0] gain_ready_i,
    input  logic       [NumCh-1:0] swap_i,
    input  logic                   hist_idle_i,
    input  logic                   hist_done_i,
    input  logic                   hist_abort_i,
    input  logic                   result_valid_i,
    input  logic                   result_pass_i,
    input  ch_t                    result_ch_i,
    output ch_t                    eng_ch_o,
    output logic                   eng_start_o,
    output logic       [NumCh-1:0] cal_start_o,
    output logic       [NumCh-1:0] swap_req_o,
    output cal_state_e [NumCh-1:0] cal_state_o
);

  `include "ctdc_assert.svh"

  localparam int unsigned EngCh = NumCh / NumEng;  // channels of this engine
  localparam int unsigned SlotW = EngCh > 1 ? $clog2(EngCh) : 1;

  typedef logic [SlotW-1:0] slot_t;

  if (EngCh * NumEng != NumCh || (EngCh & (EngCh - 1)) != 0) begin : gen_bad_split
    $error("NumCh must be a power-of-two multiple of NumEng");
  end

  cal_state_e state_d, state_q;
  slot_t slot_d, slot_q;  // selected or last visited slot
  logic visited_d, visited_q;  // a slot has been picked since reset
  logic recover_d, recover_q;  // banks clearing after an abort
  logic [EngCh-1:0] ready_d, ready_q;
  logic [EngCh-1:0] loading_d, loading_q;  // SHADOW_LOADED taken, check not yet ended
  logic [EngCh-1:0] load_q;  // first cycle of loading, before the check shows busy
  logic eng_start_d, eng_start_q;
  logic [EngCh-1:0] cal_start_d, cal_start_q;
  logic [EngCh-1:0] swap_req_d, swap_req_q;

  // SLOT VIEW
  // Slot j of this engine is channel Engine + j x NumEng.
  logic [EngCh-1:0] slot_cal_en;
  logic [EngCh-1:0] slot_hold;
  logic [EngCh-1:0] slot_load;
  logic [EngCh-1:0] slot_unload;
  logic [EngCh-1:0] slot_swap_cmd;
  logic [EngCh-1:0] slot_quiet;
  logic [EngCh-1:0] slot_table_ok;
  logic [EngCh-1:0] slot_swap;
  logic [EngCh-1:0] slot_shadow_valid;
  logic [EngCh-1:0] slot_checking;
  logic [EngCh-1:0] slot_check_fail;

  always_comb begin
    for (int unsigned j = 0; j < EngCh; j++) begin
      slot_cal_en[j]       = cal_en_i[Engine+j*NumEng];
      slot_hold[j]         = hold_i[Engine+j*NumEng];
      slot_load[j]         = load_i[Engine+j*NumEng];
      slot_unload[j]       = unload_i[Engine+j*NumEng];
      slot_swap_cmd[j]     = swap_cmd_i[Engine+j*NumEng];
      slot_quiet[j]        = cal_quiet_i[Engine+j*NumEng];
      slot_table_ok[j]     = shadow_valid_i[Engine+j*NumEng] && gain_ready_i[Engine+j*NumEng];
      slot_swap[j]         = swap_i[Engine+j*NumEng];
      slot_shadow_valid[j] = shadow_valid_i[Engine+j*NumEng];
      slot_checking[j]     = check_busy_i[Engine+j*NumEng];
      slot_check_fail[j]   = check_fail_i[Engine+j*NumEng];
    end
  end

  // PICK
  // Slots above the last visited one go first, then the search wraps to slot 0. The engine
  // shows slot 0 after reset, so the first search starts there rather than above it.
  logic [EngCh-1:0] eligible;
  logic [EngCh-1:0] eligible_above;
  logic pick_valid;
  slot_t pick_slot;

  always_comb begin
    for (int unsigned j = 0; j < EngCh; j++) begin
      eligible[j]       = slot_cal_en[j] && !ready_q[j] && !loading_q[j] && !slot_checking[j]
          && !slot_hold[j];
      eligible_above[j] = eligible[j] && (slot_t'(j) > slot_q || !visited_q);
    end

    pick_valid = |eligible;
    pick_slot  = '0;
    for (int j = EngCh - 1; j >= 0; j--) begin
      if (eligible[j]) begin
        pick_slot = slot_t'(j);
      end
    end
    for (int j = EngCh - 1; j >= 0; j--) begin
      if (eligible_above[j]) begin
        pick_slot = slot_t'(j);
      end
    end
  end

  // ENGINE STATE
  logic drained;
  logic table_ok;
  logic sel_swap;

  assign drained  = slot_quiet[slot_q] && hist_idle_i;
  assign table_ok = slot_table_ok[slot_q];
  assign sel_swap = slot_swap[slot_q];

  always_comb begin
    state_d     = state_q;
    slot_d      = slot_q;
    visited_d   = visited_q;
    recover_d   = recover_q;
    eng_start_d = 1'b0;
    cal_start_d = '0;
    swap_req_d  = slot_swap_cmd;

    case (state_q)
      CalIdle: begin
        if (recover_q) begin
          recover_d = !hist_idle_i;
        end else if (init_done_i && pick_valid) begin
          slot_d    = pick_slot;
          visited_d = 1'b1;
          state_d   = CalDrain;
        end
      end

      CalDrain: begin
        if (drained) begin
          eng_start_d         = 1'b1;
          cal_start_d[slot_q] = 1'b1;
          state_d             = CalCollect;
        end
      end

      CalCollect: begin
        if (hist_abort_i) begin
          recover_d = 1'b1;
          state_d   = CalIdle;
        end else if (hist_done_i) begin
          state_d = CalScan;
        end
      end

      CalScan: begin
        if (result_valid_i) begin
          state_d = result_pass_i ? CalSettle : CalIdle;
        end
      end

      // A passing table waits for its gain, then swaps or waits for software.
      CalSettle: begin
        if (sel_swap) begin
          state_d = CalIdle;
        end else if (table_ok && !auto_swap_i) begin
          state_d = CalIdle;
        end else if (table_ok && !swap_req_q[slot_q]) begin
          swap_req_d[slot_q] = 1'b1;
        end
      end

      default: state_d = CalIdle;
    endcase
  end

  // READY CHANNELS
  // A loaded table becomes Ready when its check has ended with the shadow valid. A failed check
  // leaves the channel Idle, so it is calibrated again.
  always_comb begin
    for (int unsigned j = 0; j < EngCh; j++) begin
      ready_d[j]   = ready_q[j];
      loading_d[j] = loading_q[j];
      if (loading_q[j] && !load_q[j] && !slot_checking[j] && slot_shadow_valid[j]) begin
        ready_d[j]   = 1'b1;
        loading_d[j] = 1'b0;
      end
      if (slot_check_fail[j]) begin
        loading_d[j] = 1'b0;
      end
      if (slot_swap[j] || slot_unload[j]) begin
        ready_d[j]   = 1'b0;
        loading_d[j] = 1'b0;
      end
      if (slot_load[j]) begin
        ready_d[j]   = 1'b0;
        loading_d[j] = 1'b1;
      end
    end
    if (state_q == CalSettle && !sel_swap && table_ok && !auto_swap_i) begin
      ready_d[slot_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= CalIdle;
      slot_q      <= '0;
      visited_q   <= 1'b0;
      recover_q   <= 1'b0;
      ready_q     <= '0;
      loading_q   <= '0;
      load_q      <= '0;
      eng_start_q <= 1'b0;
      cal_start_q <= '0;
      swap_req_q  <= '0;
    end else begin
      state_q     <= state_d;
      slot_q      <= slot_d;
      visited_q   <= visited_d;
      recover_q   <= recover_d;
      ready_q     <= ready_d;
      loading_q   <= loading_d;
      load_q      <= slot_load;
      eng_start_q <= eng_start_d;
      cal_start_q <= cal_start_d;
      swap_req_q  <= swap_req_d;
    end
  end

  // OUTPUTS
  assign eng_ch_o    = ch_t'(Engine + int'(slot_q) * NumEng);
  assign eng_start_o = eng_start_q;

  always_comb begin
    cal_start_o = '0;
    swap_req_o  = '0;
    for (int unsigned c = 0; c < NumCh; c++) begin
      cal_state_o[c] = CalIdle;
    end
    for (int unsigned j = 0; j < EngCh; j++) begin
      cal_start_o[Engine+j*NumEng] = cal_start_q[j];
      swap_req_o[Engine+j*NumEng]  = swap_req_q[j];
      if (ready_q[j]) begin
        cal_state_o[Engine+j*NumEng] = CalReady;
      end
      if (state_q != CalIdle && slot_q == slot_t'(j)) begin
        cal_state_o[Engine+j*NumEng] = state_q;
      end
    end
  end

  // ASSERTIONS
  for (genvar c = 0; c < NumCh; c++) begin : gen_foreign
    if (c % NumEng != Engine) begin : gen_check
      `CTDC_ASSERT(ForeignQuiet_A, !cal_start_o[c] && !swap_req_o[c])
    end else begin : gen_own
      `CTDC_ASSERT(SwapHonoured_A, swap_req_o[c] && shadow_valid_i[c] |-> swap_i[c])
    end
  end

  `CTDC_ASSERT(StateLegal_A, state_q inside {CalIdle, CalDrain, CalCollect, CalScan, CalSettle})
  `CTDC_ASSERT(StartFromDrain_A, eng_start_q |-> $past(state_q == CalDrain)
                                 && state_q == CalCollect)
  `CTDC_ASSERT(StartPair_A, eng_start_q == (cal_start_q != '0))
  `CTDC_ASSERT(StartOneHot_A, $onehot0(cal_start_q))
  `CTDC_ASSERT(StartOwnChannel_A, eng_start_q |-> cal_start_q[slot_q])
  `CTDC_ASSERT(StartDrained_A, eng_start_q |-> $past(drained))
  `CTDC_ASSERT(ChannelHeld_A, state_q != CalIdle |=> $stable(slot_q))
  `CTDC_ASSERT(ReadyNotBusy_A, state_q != CalIdle |-> !ready_q[slot_q])
  `CTDC_ASSERT(NotLoading_A, state_q != CalIdle |-> !loading_q[slot_q] && !slot_checking[slot_q])
  `CTDC_ASSERT(ResultChannel_A, result_valid_i |-> result_ch_i == eng_ch_o)
  `CTDC_ASSERT(ResultInScan_A, result_valid_i |-> state_q == CalScan)
  `CTDC_ASSERT(HistBusyAfterAbort_A, hist_abort_i |=> !hist_idle_i)
  `CTDC_ASSERT_KNOWN(OutputsKnown_A, {state_q, slot_q, eng_start_q, cal_start_q, swap_req_q})
  `CTDC_COVER(AutoSwap_C, state_q == CalSettle && swap_req_q[slot_q])
  `CTDC_COVER(Abort_C, state_q == CalCollect && hist_abort_i)
  `CTDC_COVER(LoadedReady_C, (loading_q & ready_d) != '0)

endmodule
