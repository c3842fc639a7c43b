// Delay line against its checker, following one presented word picked freely, without pauses.
module ctdc_acq_delay_formal
  import ctdc_pkg::cyc_t;
  import ctdc_trig_pkg::word_t;
  import ctdc_acq_pkg::*;
#(
    parameter int unsigned NumCh = 1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     adc_valid_i,
    input cyc_t                     adc_cycle_i,
    input word_t        [NumCh-1:0] adc_word_i,
    input delay_t                   delay_i,
    input logic                     delay_load_i,
    input logic                     pick_i
);
  stream_info_t             info;
  word_t        [NumCh-1:0] word;

  ctdc_acq_delay #(
      .NumCh(NumCh)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .adc_valid_i (adc_valid_i),
      .adc_cycle_i (adc_cycle_i),
      .adc_word_i  (adc_word_i),
      .delay_i     (delay_i),
      .delay_load_i(delay_load_i),
      .paused_i    (1'b0),
      .info_o      (info),
      .word_o      (word)
  );

  ctdc_acq_delay_checks #(
      .NumCh(NumCh),
      .Every(1'b0)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .adc_valid_i (adc_valid_i),
      .adc_cycle_i (adc_cycle_i),
      .adc_word_i  (adc_word_i),
      .delay_i     (delay_i),
      .delay_load_i(delay_load_i),
      .paused_i    (1'b0),
      .info_o      (info),
      .word_o      (word),
      .pick_i      (pick_i)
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
  // DELAY changes only in the cycle after its load pulse.
  delay_t delay_q;
  logic   load_q;

  always_ff @(posedge clk_i) begin
    delay_q <= delay_i;
    load_q  <= delay_load_i && rst_ni;
  end

  always_comb begin
    if (rst_ni) begin
      assume (delay_i == delay_q || load_q);
    end
  end

  // INDUCTION SUPPORT
  // The picked word's entry, the input stage and the priming count, against the checker's
  // run start. Without a load since reset, write_entry_q counts the cycles since reset.
  typedef logic [DelayW-1:0] entry_t;
  typedef logic [7:0] since_t;

  logic   loaded_q;
  entry_t entry_q;
  logic   prior_valid_q;  // word presented two cycles ago, before a load pulse
  cyc_t   prior_cycle_q;
  logic   tracking;
  since_t age;
  since_t since;
  since_t primed_age;

  assign tracking   = u_check.gen_picked.tracking_q;
  assign age        = u_check.gen_picked.age_q;
  assign since      = u_check.since_q;
  assign primed_age = loaded_q ? since - since_t'(1) : since;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q      <= 1'b0;
      entry_q       <= '0;
      prior_valid_q <= 1'b0;
      prior_cycle_q <= '0;
    end else begin
      loaded_q      <= loaded_q || delay_load_i;
      prior_valid_q <= u_check.prev_valid_q && !delay_load_i;
      prior_cycle_q <= u_check.prev_cycle_q;
      if (!tracking && pick_i) begin
        entry_q <= u_dut.write_entry_q + entry_t'(1);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Input stage
      assert (u_dut.in_valid_q == u_check.prev_valid_q);
      assert (!u_dut.in_valid_q || u_dut.in_cycle_q == u_check.prev_cycle_q);
      assert (u_dut.prev_valid_q == prior_valid_q);
      assert (!prior_valid_q || u_dut.next_cycle_q == prior_cycle_q + cyc_t'(1));

      // Priming
      assert (!loaded_q || since != '0);
      assert (32'(u_dut.age_q) == (32'(primed_age) > DelayEntries ? DelayEntries : 32'(primed_age)));
      assert (u_dut.primed_q == (32'(u_dut.age_q) >= 32'(delay_i) + 1));
      if (!loaded_q) begin
        assert (since == '1 || u_dut.write_entry_q == entry_t'(since));
        assert (since != '0 || !u_check.prev_valid_q);
        assert (since == '0 || since > since_t'(DelayEntries) || u_dut.u_side.mem_q[0][DelaySideW-1-:2] == '0);
        assert (since != since_t'(1) || delay_i != '0 || !(u_dut.stage_info_q.valid || u_dut.stage_info_q.cont));
      end

      // Picked word
      if (tracking) begin
        assert (age != '0 && age <= u_check.due && age <= since);
        assert (!u_check.gen_picked.picked_q.cont || u_check.gen_picked.picked_q.valid);
        assert (u_dut.write_entry_q == entry_q + entry_t'(age - since_t'(1)));
        if (age == since_t'(1)) begin
          assert (u_dut.in_valid_q == u_check.gen_picked.picked_q.valid);
          assert (u_dut.in_cycle_q == u_check.gen_picked.picked_q.cycle);
          assert (u_dut.in_info.cont == u_check.gen_picked.picked_q.cont);
          assert (!u_dut.in_valid_q || u_dut.in_word_q == u_check.gen_picked.picked_q.word);
        end else begin
          assert (u_dut.u_side.mem_q[entry_q] == {u_check.gen_picked.picked_q.valid,
                                                   u_check.gen_picked.picked_q.cont,
                                                   u_check.gen_picked.picked_q.cycle});
        end
      end
    end
  end

  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    for (genvar b = 0; b < 2; b++) begin : gen_bank
      always_comb begin
        if (rst_ni && tracking && age != since_t'(1) && u_check.gen_picked.picked_q.valid
            && 32'(entry_q[0]) == b) begin
          assert (u_dut.gen_ch[c].gen_bank[b].u_bank.mem_q[entry_q[DelayW-1:1]]
                  == u_check.gen_picked.picked_q.word[c]);
        end
      end
    end
  end
endmodule
