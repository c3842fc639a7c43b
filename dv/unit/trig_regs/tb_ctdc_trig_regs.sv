// Unit testbench of the trigger engine registers against a model of the register map.
module tb_ctdc_trig_regs;
  import ctdc_pkg::*;
  import ctdc_trig_pkg::*;

  localparam int unsigned NumCh = 4;
  localparam int unsigned NumTransfers = 40000;
  localparam int unsigned MaxCycles = 40 * NumTransfers;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  cfg_t cfg;
  logic apply;
  logic enable;
  logic arm;
  logic force_cmd;
  accept_status_t status;
  logic gap;
  trig_rec_t trig;

  ctdc_trig_regs #(
      .NumCh(NumCh)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .paddr_i  (paddr),
      .pwdata_i (pwdata),
      .pstrb_i  (pstrb),
      .pprot_i  (pprot),
      .prdata_o (prdata),
      .pready_o (pready),
      .pslverr_o(pslverr),
      .irq_o    (irq),
      .cfg_o    (cfg),
      .apply_o  (apply),
      .enable_o (enable),
      .arm_o    (arm),
      .force_o  (force_cmd),
      .status_i (status),
      .gap_i    (gap),
      .trig_i   (trig)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Checks start at the first clock edge in reset, clear of the start-up values.
  logic checking = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) checking <= 1'b1;
  end

  // MODEL STATE
  // Staging words by word address 8 to 20 (MODE to MASK_HI)
  logic [31:0] stage[8:20];
  logic [31:0] stage_mask[8:20];
  logic [31:0] stage_reset[8:20];
  cfg_t m_cfg;
  logic m_enable;
  logic [3:0] m_irq_enable;
  logic [3:0] m_irq_status;
  logic m_irq;
  logic m_cfg_err;
  logic [31:0] m_trig_count;
  logic [31:0] m_forced_count;
  logic [31:0] m_gap_count;
  logic [71:0] m_last_ts;
  logic [31:0] m_last_info;
  logic [23:0] m_last_width;
  logic [71:0] m_snap_ts;
  logic [31:0] m_snap_info;
  logic [23:0] m_snap_width;
  logic m_apply;
  logic m_arm;
  logic m_force;
  logic m_in_flight;
  logic m_access;  // next edge ends an access cycle
  logic [11:0] m_addr;
  logic m_write;
  logic [31:0] m_wdata;
  logic [3:0] m_strb;

  // Expected response of the transfer in flight
  logic [31:0] exp_rdata;
  logic exp_slverr;
  int unsigned exp_ready;  // cycles from the setup phase
  logic exp_done;

  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned applied = 0;
  int unsigned refused_count = 0;
  int unsigned snap_meets = 0;
  int unsigned w1c_meets = 0;
  int unsigned rc_meets = 0;
  int unsigned saturated = 0;

  function automatic logic [31:0] sat_inc(logic [31:0] value, logic inc);
    return (inc && value != 32'hFFFF_FFFF) ? value + 1 : value;
  endfunction

  function automatic cfg_t active_of();
    cfg_t c;
    c.mode         = mode_e'(stage[8][1:0]);
    c.edge_slope   = slope_e'(stage[8][5:4]);
    c.polarity     = slope_e'(stage[8][7:6]);
    c.cond         = cond_e'(stage[8][9:8]);
    c.runt_width   = stage[8][10];
    c.arming       = arm_e'(stage[8][13:12]);
    c.clock_fall   = stage[8][14];
    c.primary      = stage[9][7:0];
    c.clock_src    = stage[9][15:8];
    c.level_a      = stage[10][15:0];
    c.level_b      = stage[11][15:0];
    c.level_c      = stage[12][15:0];
    c.width_lo     = stage[13][23:0];
    c.width_hi     = stage[14][23:0];
    c.holdoff      = stage[15] < 64 ? 32'd64 : stage[15];
    c.auto_timeout = stage[16];
    c.pattern      = {stage[18], stage[17]};
    c.mask         = {stage[20], stage[19]};
    return c;
  endfunction

  function automatic logic consistent();
    logic ok;
    ok = 1'b1;
    for (int unsigned l = 10; l <= 12; l++) begin
      if (stage[l][15:8] > stage[l][7:0]) ok = 1'b0;
    end
    if (stage[8][1:0] == 2 && int'(stage[10][7:0]) - int'(stage[10][15:8]) <= int'(stage[11][7:0]))
      ok = 1'b0;
    if (stage[13][23:0] > stage[14][23:0]) ok = 1'b0;
    if (stage[9][7:0] >= NumCh || stage[9][15:8] >= NumCh) ok = 1'b0;
    if (stage[8][5:4] == 3 || stage[8][7:6] == 3 || stage[8][13:12] == 3) ok = 1'b0;
    return ok;
  endfunction

  task automatic model_reset();
    for (int unsigned w = 8; w <= 20; w++) stage[w] = stage_reset[w];
    m_cfg = '0;
    m_enable = 1'b0;
    m_irq_enable = '0;
    m_irq_status = '0;
    m_irq = 1'b0;
    m_cfg_err = 1'b0;
    m_trig_count = '0;
    m_forced_count = '0;
    m_gap_count = '0;
    m_last_ts = '0;
    m_last_info = '0;
    m_last_width = '0;
    m_snap_ts = '0;
    m_snap_info = '0;
    m_snap_width = '0;
    m_apply = 1'b0;
    m_arm = 1'b0;
    m_force = 1'b0;
    m_in_flight = 1'b0;
    m_access = 1'b0;
    exp_done = 1'b0;
    m_cfg = active_of();
  endtask

  initial begin
    for (int unsigned w = 8; w <= 20; w++) begin
      stage_mask[w]  = 32'hFFFF_FFFF;
      stage_reset[w] = '0;
    end
    stage_mask[8]   = 32'h0000_77F3;
    stage_mask[9]   = 32'h0000_FFFF;
    stage_mask[10]  = 32'h0000_FFFF;
    stage_mask[11]  = 32'h0000_FFFF;
    stage_mask[12]  = 32'h0000_FFFF;
    stage_mask[13]  = 32'h00FF_FFFF;
    stage_mask[14]  = 32'h00FF_FFFF;
    stage_reset[10] = 32'h80;
    stage_reset[11] = 32'h40;
    stage_reset[12] = 32'h80;
    stage_reset[14] = 32'h00FF_FFFF;
    stage_reset[15] = 64;
    stage_reset[16] = 32'h0001_0000;
    model_reset();
  end

  // MODEL STEP
  // One step per edge, from the inputs of the cycle that the edge ends.
  logic [31:0] word_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      logic [31:0] strb_mask;
      logic [31:0] cmd;
      logic [31:0] merged;
      logic [9:0] word;
      logic [3:0] irq_set;
      logic clear_trig;
      logic clear_forced;
      logic clear_gap;
      logic clear_irq;
      logic is_ro;
      logic mapped;
      logic accept_apply;
      logic err;
      logic [31:0] rd;
      logic [3:0] irq_next;

      cycle++;
      m_irq = |(m_irq_status & m_irq_enable);
      strb_mask = {{8{m_strb[3]}}, {8{m_strb[2]}}, {8{m_strb[1]}}, {8{m_strb[0]}}};
      cmd = m_wdata & strb_mask;
      word = m_addr[11:2];
      clear_trig = 1'b0;
      clear_forced = 1'b0;
      clear_gap = 1'b0;
      clear_irq = 1'b0;
      accept_apply = 1'b0;
      m_apply = 1'b0;
      m_arm = 1'b0;
      m_force = 1'b0;
      irq_next = m_irq_status;

      irq_set = {1'b0, gap, status.single_taken, trig.valid};

      if (m_access) begin
        mapped = word inside {[0 : 20], 24, 25, 26, [28 : 32]};
        is_ro = word inside {0, 1, [28 : 32]};
        err = !mapped || (m_write && is_ro);
        if (m_write && word == 4 && cmd[0] && !consistent()) begin
          err = 1'b1;
          irq_set[3] = 1'b1;
          m_cfg_err = 1'b1;
          refused_count++;
        end

        rd = '0;
        case (word)
          0: rd = 32'h5447_0100;
          1: rd = {8'd0, 8'd14, 8'd8, 8'(NumCh)};
          2: rd = 32'(m_enable);
          5:
          rd = {
            23'd0,
            m_cfg_err,
            3'd0,
            status.force_pending,
            status.single_done,
            status.holdoff,
            status.armed,
            m_enable
          };
          6: rd = 32'(m_irq_status);
          7: rd = 32'(m_irq_enable);
          24: rd = m_trig_count;
          25: rd = m_forced_count;
          26: rd = m_gap_count;
          28: rd = m_last_ts[31:0];
          29: rd = m_snap_ts[63:32];
          30: rd = 32'(m_snap_ts[71:64]);
          31: rd = m_snap_info;
          32: rd = 32'(m_snap_width);
          default: if (word >= 8 && word <= 20) rd = stage[word];
        endcase

        exp_rdata  = (m_write || err) ? '0 : rd;
        exp_slverr = err;
        exp_ready  = 2;
        exp_done   = 1'b1;

        if (!m_write && word == 28) begin
          m_snap_ts = m_last_ts;
          m_snap_info = m_last_info;
          m_snap_width = m_last_width;
          if (trig.valid) snap_meets++;
        end

        if (m_write && !err) begin
          if (word >= 8 && word <= 20) begin
            merged = (stage[word] & ~strb_mask) | (m_wdata & strb_mask);
            stage[word] = merged & stage_mask[word];
          end
          case (word)
            2: m_enable = strb_mask[0] ? m_wdata[0] : m_enable;
            3: begin
              m_arm   = cmd[0];
              m_force = cmd[1];
            end
            4: if (cmd[0]) accept_apply = 1'b1;
            5: if (cmd[8]) m_cfg_err = 1'b0;
            6: begin
              clear_irq = 1'b1;
              irq_next  = m_irq_status & ~cmd[3:0];
            end
            7: m_irq_enable = ((32'(m_irq_enable) & ~strb_mask) | (m_wdata & strb_mask)) & 32'hF;
            24: clear_trig = 1'b1;
            25: clear_forced = 1'b1;
            26: clear_gap = 1'b1;
            default: ;
          endcase
          if ((clear_trig && trig.valid) || (clear_gap && gap)) rc_meets++;
          if (clear_irq && (cmd[3:0] & irq_set) != 0) w1c_meets++;
        end
        if (accept_apply) begin
          m_cfg = active_of();
          m_apply = 1'b1;
          exp_ready = ApplyReadyCycle;
          applied++;
        end
      end

      // Hardware events after the write of this cycle
      if (irq_set[3]) m_cfg_err = 1'b1;
      m_irq_status = irq_next | irq_set;
      if (!clear_trig && trig.valid && m_trig_count == '1) saturated++;
      if (!clear_gap && gap && m_gap_count == '1) saturated++;
      m_trig_count = sat_inc(clear_trig ? '0 : m_trig_count, trig.valid);
      m_forced_count = sat_inc(clear_forced ? '0 : m_forced_count, trig.valid && trig.forced);
      m_gap_count = sat_inc(clear_gap ? '0 : m_gap_count, gap);
      if (trig.valid) begin
        m_last_ts = trig.ts;
        m_last_info = {11'd0, 1'b1, trig.forced, trig.negative, trig.mode, trig.seq};
        m_last_width = trig.width;
      end

      // Next access: a setup phase, or an access phase with nothing in flight
      m_access = psel && (!penable || !m_in_flight);
      if (m_access) begin
        m_addr  = paddr;
        m_write = pwrite;
        m_wdata = pwdata;
        m_strb  = pstrb;
      end
    end
  end

  // OUTPUT CHECKS
  always @(negedge clk) begin
    if (checking && rst_n) begin
      if (cfg !== m_cfg) begin
        errors++;
        if (errors < 10) $display("cycle %0d: cfg_o %h, model %h", cycle, cfg, m_cfg);
      end
      if ({apply, arm, force_cmd, enable} !== {m_apply, m_arm, m_force, m_enable}) begin
        errors++;
        if (errors < 10) begin
          $display("cycle %0d: apply/arm/force/enable %b, model %b", cycle, {
                   apply, arm, force_cmd, enable}, {m_apply, m_arm, m_force, m_enable});
        end
      end
      if (irq !== m_irq) begin
        errors++;
        if (errors < 10) $display("cycle %0d: irq_o %b, model %b", cycle, irq, m_irq);
      end
    end else if (checking && {pready, pslverr, prdata, irq, apply, arm, force_cmd, enable} !== '0)
    begin
      errors++;
      $display("cycle %0d: output high in reset", cycle);
    end
  end

  always @(posedge clk) begin
    if (cycle > MaxCycles) begin
      $display("TEST FAILED: cycle watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // APB MASTER
  task automatic transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb);
    int unsigned waited;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    m_in_flight = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    m_in_flight = 1'b1;
    waited = 1;
    while (1) begin
      @(posedge clk);
      #0.5;
      waited++;
      if (pready) break;
      if (waited > 20) break;
    end
    if (!exp_done || waited != exp_ready || prdata !== exp_rdata || pslverr !== exp_slverr) begin
      errors++;
      if (errors < 10) begin
        $display(
            "cycle %0d: %s %h: ready after %0d (want %0d), data %h (want %h), err %b (want %b)",
            cycle, write ? "write" : "read", addr, waited, exp_ready, prdata, exp_rdata, pslverr,
            exp_slverr);
      end
    end
    exp_done = 1'b0;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    m_in_flight = 1'b0;
  endtask

  // STIMULUS
  // Hardware events change at every falling edge.
  logic [15:0] seq;

  always @(negedge clk) begin
    if (!rst_n) begin
      trig <= '0;
      gap <= 1'b0;
      status <= '0;
      seq <= '0;
    end else begin
      trig_rec_t next;
      next = '0;
      if ($urandom_range(3) == 0) begin
        next = trig_rec_t'({$urandom, $urandom, $urandom, $urandom});
        next.valid = 1'b1;
        next.seq = seq;
        seq <= seq + 1;
      end
      trig <= next;
      gap  <= $urandom_range(7) == 0;
      if ($urandom_range(15) == 0) status <= accept_status_t'($urandom);
    end
  end

  function automatic logic [11:0] random_addr();
    case ($urandom_range(
        9
    ))
      0: return 12'(4 * $urandom_range(40));
      1: return 12'($urandom);
      2: return 12'h010;
      3: return 12'h070;
      4: return 12'(12'h060 + 4 * $urandom_range(2));
      default: return 12'(4 * $urandom_range(32));
    endcase
  endfunction

  task automatic write_consistent_set();
    logic [ 7:0] t;
    logic [ 7:0] h;
    logic [23:0] lo;
    transfer(1'b1, 12'h020, $urandom & 32'h4FCF | ($urandom_range(1) << 12), 4'hF);
    transfer(1'b1, 12'h024, {16'd0, 8'($urandom_range(NumCh - 1)), 8'($urandom_range(NumCh - 1))},
             4'hF);
    for (int unsigned l = 0; l < 3; l++) begin
      t = 8'($urandom_range(255, 100));
      h = 8'($urandom_range(t - 100));
      transfer(1'b1, 12'(12'h028 + 4 * l), {16'd0, h, t}, 4'hF);
    end
    lo = 24'($urandom);
    transfer(1'b1, 12'h034, 32'(lo), 4'hF);
    transfer(1'b1, 12'h038, 32'(lo) + 32'($urandom_range(1000)), 4'hF);
    transfer(1'b1, 12'h03C, $urandom_range(1) ? $urandom_range(100) : $urandom, 4'hF);
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    // Two-state start-up values give no falling edge at time 0, so the reset is made to fall.
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Setup phase sampled in reset, answered as if it were in cycle 0
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = 12'h000;
    pstrb  = 4'h0;
    #0.2 rst_n = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b1;
    @(posedge clk);
    #0.5;
    m_in_flight = 1'b1;
    if (pready) begin
      errors++;
      $display("ready in cycle 1");
    end
    @(posedge clk);
    #0.5;
    if (!pready || prdata !== exp_rdata || prdata !== 32'h5447_0100 || pslverr) begin
      errors++;
      $display("transfer held over reset: ready %b data %h", pready, prdata);
    end
    exp_done = 1'b0;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    m_in_flight = 1'b0;

    for (int unsigned i = 0; i < NumTransfers; i++) begin
      case ($urandom_range(
          19
      ))
        0: begin
          write_consistent_set();
          transfer(1'b1, 12'h010, 32'd1, 4'hF);
        end
        1: transfer(1'b1, 12'h010, $urandom, 4'($urandom));
        2: transfer(1'b1, 12'h00C, $urandom, 4'($urandom));
        3: transfer(1'b0, 12'h074, 0, 0);
        default: transfer($urandom_range(1), random_addr(), $urandom, 4'($urandom));
      endcase
      repeat ($urandom_range(3)) @(negedge clk);

      // Counters are brought near the top now and then to reach saturation.
      if (i % 2000 == 1999) begin
        @(negedge clk);
        m_trig_count = 32'hFFFF_FFF0;
        m_forced_count = 32'hFFFF_FFFE;
        m_gap_count = 32'hFFFF_FFF8;
        force dut.u_stat.trig_count_q = 32'hFFFF_FFF0;
        force dut.u_stat.forced_count_q = 32'hFFFF_FFFE;
        force dut.u_stat.gap_count_q = 32'hFFFF_FFF8;
        #0.1;
        release dut.u_stat.trig_count_q;
        release dut.u_stat.forced_count_q;
        release dut.u_stat.gap_count_q;
      end
    end

    $display("applied %0d, refused %0d, snapshot meets record %0d, W1C meets set %0d, RC meets %0d",
             applied, refused_count, snap_meets, w1c_meets, rc_meets);
    $display("increments held at saturation %0d", saturated);
    if (errors == 0 && applied > 100 && refused_count > 100 && snap_meets > 0 && w1c_meets > 0
        && rc_meets > 0 && saturated > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
